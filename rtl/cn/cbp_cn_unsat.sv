// Unsatisfied-check count of a check-node pass. Rows finished by a piece are counted two
// cycles after their merge and summed per pass, and rows without blocks add their syndrome
// weight when the pass ends.
module cbp_cn_unsat
  import cbp_pkg::*;
#(
    parameter int unsigned TAGS = 2
) (
    input logic clk,
    input logic rst_n,

    // Merge stage of the piece, cycle k + 4
    input logic                         piece_live,
    input logic                         piece_pass_last,
    input logic [ ITER_W-1:0]           piece_iter,
    input logic [EPOCH_W-1:0]           piece_epoch,
    input logic [   TAGS-1:0]           row_done,
    input logic [   TAGS-1:0][ZMAX-1:0] hd_parity,

    // Decode in flight
    input logic [EPOCH_W-1:0]           epoch,
    input logic [   ZMAX-1:0]           lane_mask,
    input logic [ MB_MAX-1:0][ZMAX-1:0] syndrome,
    input logic [  ROW_W-1:0]           mb,
    input logic [ MB_MAX-1:0]           row_used,

    output logic               check_valid,
    output logic [UNSAT_W-1:0] check_unsat,
    output logic [ ITER_W-1:0] check_iter,
    output logic [EPOCH_W-1:0] check_epoch
);

  localparam int unsigned LANE_COUNT_W = $clog2(ZMAX) + 1;

  logic [   TAGS-1:0][        ZMAX-1:0] done_vector_q;
  logic                                 live_q2;
  logic                                 pass_last_q2;
  logic [ ITER_W-1:0]                   iter_q2;
  logic [EPOCH_W-1:0]                   epoch_q2;

  logic [   TAGS-1:0][LANE_COUNT_W-1:0] done_count;
  logic [   TAGS-1:0][LANE_COUNT_W-1:0] done_count_q;
  logic                                 live_q3;
  logic                                 pass_last_q3;
  logic [ ITER_W-1:0]                   iter_q3;
  logic [EPOCH_W-1:0]                   epoch_q3;

  logic [UNSAT_W-1:0]                   piece_total;
  logic [UNSAT_W-1:0]                   pass_total_q;
  logic [EPOCH_W-1:0]                   epoch_seen_q;

  logic [ MB_MAX-1:0][LANE_COUNT_W-1:0] empty_count;
  logic [ MB_MAX-1:0][LANE_COUNT_W-1:0] empty_count_q;
  logic [UNSAT_W-1:0]                   empty_total;
  logic [UNSAT_W-1:0]                   empty_total_q;

  // Finished rows, cycle k + 5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q2      <= 1'b0;
      pass_last_q2 <= 1'b0;
    end else begin
      live_q2      <= piece_live;
      pass_last_q2 <= piece_pass_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < TAGS; tag++) begin
      done_vector_q[tag] <= row_done[tag] ? (hd_parity[tag] & lane_mask) : '0;
    end
    iter_q2  <= piece_iter;
    epoch_q2 <= piece_epoch;
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_count
    cbp_cn_popcount #(
        .WIDTH(ZMAX)
    ) u_popcount (
        .bits (done_vector_q[tag]),
        .count(done_count[tag])
    );
  end

  // Row counts, cycle k + 6
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q3      <= 1'b0;
      pass_last_q3 <= 1'b0;
    end else begin
      live_q3      <= live_q2;
      pass_last_q3 <= pass_last_q2;
    end
  end

  always_ff @(posedge clk) begin
    done_count_q <= done_count;
    iter_q3      <= iter_q2;
    epoch_q3     <= epoch_q2;
  end

  // Pass total and check result, cycle k + 7
  always_comb begin
    piece_total = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      piece_total = piece_total + UNSAT_W'(done_count_q[tag]);
    end
  end

  // A new epoch drops whatever a dropped pass left in the running total.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_total_q <= '0;
      epoch_seen_q <= '0;
      check_valid  <= 1'b0;
      check_unsat  <= '0;
      check_iter   <= '0;
      check_epoch  <= '0;
    end else begin
      epoch_seen_q <= epoch;
      check_valid  <= 1'b0;
      if (epoch != epoch_seen_q) begin
        pass_total_q <= '0;
      end else if (live_q3) begin
        if (pass_last_q3) begin
          pass_total_q <= '0;
          check_valid  <= 1'b1;
          check_unsat  <= pass_total_q + piece_total + empty_total_q;
          check_iter   <= iter_q3;
          check_epoch  <= epoch_q3;
        end else begin
          pass_total_q <= pass_total_q + piece_total;
        end
      end
    end
  end

  // Syndrome weight of rows below MB without blocks, recomputed every cycle
  for (genvar row = 0; row < MB_MAX; row++) begin : g_empty
    cbp_cn_popcount #(
        .WIDTH(ZMAX)
    ) u_popcount (
        .bits (syndrome[row] & lane_mask),
        .count(empty_count[row])
    );
  end

  always_comb begin
    empty_total = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      empty_total = empty_total + UNSAT_W'(empty_count_q[row]);
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < MB_MAX; row++) begin
      empty_count_q[row] <= ((ROW_W'(row) < mb) && !row_used[row]) ? empty_count[row] : '0;
    end
    empty_total_q <= empty_total;
  end

endmodule
