// Deadline bookkeeping of the controller: remaining cycles of the decode and of a queued syndrome.
// Both are kept as registered differences to the cut-off that drop by one per cycle, so a step
// decision only compares a register with a constant. A decision counts a queued syndrome only
// from the second cycle after its last beat, so a decision of this cycle reads the registered
// difference, and a decision for the next cycle takes a newly queued syndrome's age as 2.
module cbp_deadline
  import cbp_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [     15:0] start_budget,
    input  logic [AGE_W-1:0] start_age,
    input  logic             queue_needs,
    input  logic [     15:0] queue_budget,
    input  logic [     15:0] queue_share,
    input  logic [AGE_W-1:0] queue_age,
    // Steps that start in the next cycle
    output logic             next_open_ok,
    output logic             next_iter_ok,
    // Steps decided in this cycle
    output logic             now_iter_ok
);

  localparam int unsigned REM_W = 20;
  localparam int unsigned DIFF_W = 18;

  typedef logic signed [REM_W-1:0] rem_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  localparam rem_t OPEN_NEXT = rem_t'(OPEN_WORST + 2);
  localparam rem_t ITER_NEXT = rem_t'(ITER_WORST + 2);
  localparam rem_t ITER_NOW = rem_t'(ITER_WORST + 1);
  localparam diff_t FRESH_OPEN_NEXT = diff_t'(OPEN_WORST + RESERVE + 2);
  localparam diff_t FRESH_ITER_NEXT = diff_t'(ITER_WORST + RESERVE + 2);

  logic  [     15:0] cutoff_q;
  logic  [AGE_W-1:0] age_q;
  rem_t              own_rem_q;
  rem_t              queue_rem_q;
  logic              queue_seen_q;
  diff_t             queue_diff;
  logic              own_next_open_ok;
  logic              own_next_iter_ok;
  logic              own_now_iter_ok;
  logic              queue_next_open_ok;
  logic              queue_next_iter_ok;
  logic              queue_now_iter_ok;

  // Decode age and cut-off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cutoff_q <= '0;
      age_q <= '0;
      own_rem_q <= '0;
    end else begin
      if (start) begin
        cutoff_q <= (start_budget >= 16'(RESERVE)) ? start_budget - 16'(RESERVE) : '0;
        age_q <= age_inc(start_age);
      end else begin
        age_q <= age_inc(age_q);
      end
      own_rem_q <= rem_t'({1'b0, cutoff_q}) - rem_t'({1'b0, age_q});
    end
  end

  // own_rem_q is the cut-off less the age of the previous cycle
  assign own_next_open_ok = own_rem_q >= OPEN_NEXT;
  assign own_next_iter_ok = own_rem_q >= ITER_NEXT;
  assign own_now_iter_ok  = own_rem_q >= ITER_NOW;

  // Queued syndrome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_rem_q  <= '0;
      queue_seen_q <= 1'b0;
    end else begin
      queue_seen_q <= queue_needs;
      queue_rem_q <= rem_t'({1'b0, queue_budget}) - rem_t'(RESERVE) - rem_t'({1'b0, queue_share})
          - rem_t'({1'b0, queue_age});
    end
  end

  assign queue_diff = diff_t'({1'b0, queue_budget}) - diff_t'({1'b0, queue_share});

  always_comb begin
    queue_next_open_ok = 1'b1;
    queue_next_iter_ok = 1'b1;
    queue_now_iter_ok  = 1'b1;
    if (queue_needs) begin
      if (queue_seen_q) begin
        queue_next_open_ok = queue_rem_q >= OPEN_NEXT;
        queue_next_iter_ok = queue_rem_q >= ITER_NEXT;
        queue_now_iter_ok  = queue_rem_q >= ITER_NOW;
      end else begin
        queue_next_open_ok = queue_diff >= FRESH_OPEN_NEXT;
        queue_next_iter_ok = queue_diff >= FRESH_ITER_NEXT;
      end
    end
  end

  assign next_open_ok = own_next_open_ok && queue_next_open_ok;
  assign next_iter_ok = own_next_iter_ok && queue_next_iter_ok;
  assign now_iter_ok  = own_now_iter_ok && queue_now_iter_ok;

endmodule
