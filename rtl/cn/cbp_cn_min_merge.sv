// Merges two partial min-sum reductions (min1, min2, column of min1)
module cbp_cn_min_merge
  import cbp_pkg::*;
(
    input  logic [MAG_W-1:0] a_min1,
    input  logic [MAG_W-1:0] a_min2,
    input  logic [COL_W-1:0] a_idx,
    input  logic [MAG_W-1:0] b_min1,
    input  logic [MAG_W-1:0] b_min2,
    input  logic [COL_W-1:0] b_idx,
    output logic [MAG_W-1:0] min1,
    output logic [MAG_W-1:0] min2,
    output logic [COL_W-1:0] idx
);

  logic             b_wins;
  logic [MAG_W-1:0] a_wins_min2;
  logic [MAG_W-1:0] b_wins_min2;

  // Both second minima are formed in parallel with the winner compare
  assign b_wins = b_min1 < a_min1;
  assign a_wins_min2 = (b_min1 < a_min2) ? b_min1 : a_min2;
  assign b_wins_min2 = (b_min2 < a_min1) ? b_min2 : a_min1;

  assign min1 = b_wins ? b_min1 : a_min1;
  assign min2 = b_wins ? b_wins_min2 : a_wins_min2;
  assign idx = b_wins ? b_idx : a_idx;

endmodule
