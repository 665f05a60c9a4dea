// Prefetch queue of ordering beat descriptors for the controller.
// Beats are requested in cyclic order 0..BEATS-1, because both passes walk the same ordering, so the
// queue simply keeps running across pass boundaries. A flush restarts the walk at beat 0 and drops
// requests still in flight.
module cbp_sched_fetch
  import cbp_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic                   flush,
    input  logic      [BEAT_W-1:0] beats,
    input  logic                   pop,
    output cbp_beat_t              head,
    output logic                   sched_req,
    output logic      [BEAT_W-1:0] sched_beat_idx,
    input  cbp_beat_t              sched_beat
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  cbp_beat_t              entries     [DEPTH];
  logic      [ PTR_W-1:0] wr_ptr_q;
  logic      [ PTR_W-1:0] rd_ptr_q;
  logic      [ CNT_W-1:0] count_q;
  logic      [BEAT_W-1:0] next_idx_q;
  logic                   inflight1_q;
  logic                   inflight2_q;
  logic      [ CNT_W-1:0] committed;
  logic                   push;
  logic                   pop_ok;

  // Requests in flight count against the free space
  assign committed = count_q + CNT_W'(inflight1_q) + CNT_W'(inflight2_q);
  assign sched_req = enable && !flush && (committed < CNT_W'(DEPTH));
  assign sched_beat_idx = next_idx_q;
  assign push = inflight2_q;
  assign pop_ok = pop && (count_q != '0);

  assign head = entries[rd_ptr_q];

  // Pointers and in-flight requests
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      next_idx_q <= '0;
      inflight1_q <= 1'b0;
      inflight2_q <= 1'b0;
    end else begin
      inflight1_q <= sched_req;
      inflight2_q <= inflight1_q;
      if (sched_req) begin
        next_idx_q <= (next_idx_q + 1'b1 >= beats) ? '0 : next_idx_q + 1'b1;
      end
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop_ok);
    end
  end

  // Descriptor storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[wr_ptr_q] <= sched_beat;
    end
  end

endmodule
