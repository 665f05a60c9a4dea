// Min-sum reduction of four slots of one lane; slots not taken count as magnitude 31
module cbp_cn_quad_tree
  import cbp_pkg::*;
(
    input  logic [      3:0]            take,
    input  logic [      3:0][MAG_W-1:0] mag,
    input  logic [      3:0][COL_W-1:0] col,
    output logic [MAG_W-1:0]            min1,
    output logic [MAG_W-1:0]            min2,
    output logic [COL_W-1:0]            idx
);

  localparam int unsigned LEAVES = 4;
  localparam int unsigned PAIRS = LEAVES / 2;
  localparam logic [MAG_W-1:0] MAG_NEUTRAL = MAG_W'(MSG_MAX);

  logic [LEAVES-1:0][MAG_W-1:0] leaf;
  logic [ PAIRS-1:0][MAG_W-1:0] pair_min1;
  logic [ PAIRS-1:0][MAG_W-1:0] pair_min2;
  logic [ PAIRS-1:0][COL_W-1:0] pair_idx;

  for (genvar n = 0; n < LEAVES; n++) begin : g_leaf
    assign leaf[n] = take[n] ? mag[n] : MAG_NEUTRAL;
  end

  // Leaf pairs
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    cbp_cn_min_merge u_merge (
        .a_min1(leaf[2*p]),
        .a_min2(MAG_NEUTRAL),
        .a_idx(col[2*p]),
        .b_min1(leaf[2*p+1]),
        .b_min2(MAG_NEUTRAL),
        .b_idx(col[2*p+1]),
        .min1(pair_min1[p]),
        .min2(pair_min2[p]),
        .idx(pair_idx[p])
    );
  end

  // Pair of pairs
  cbp_cn_min_merge u_merge_top (
      .a_min1(pair_min1[0]),
      .a_min2(pair_min2[0]),
      .a_idx(pair_idx[0]),
      .b_min1(pair_min1[1]),
      .b_min2(pair_min2[1]),
      .b_idx(pair_idx[1]),
      .min1(min1),
      .min2(min2),
      .idx(idx)
  );

endmodule
