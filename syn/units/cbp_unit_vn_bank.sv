// One variable-node bank with registered flat ports, for unit synthesis
module cbp_unit_vn_bank
  import cbp_pkg::*;
#(
    localparam int unsigned LANES_W = ZMAX * POST_W,
    localparam int unsigned SHARE_W = PRIOR_W + $clog2(ZMAX),
    localparam int unsigned IN_W = ZMAX + 2 * (2 + WORD_W) + 6 + WORD_W
        + 1 + ZMAX * (MSG_W + PRIOR_W + STR_W) + 4 + WORD_W + 1,
    localparam int unsigned OUT_W = 3 * LANES_W + 2 * ZMAX + SHARE_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] unit_in,
    output logic [OUT_W-1:0] unit_out
);

  logic [IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_d;

  logic [ZMAX-1:0] next_lane_mask;
  logic var_rd_valid;
  logic [WORD_W-1:0] var_rd_word;
  logic var_rd_parity;
  logic [ZMAX-1:0][POST_W-1:0] var_total;
  logic [ZMAX-1:0] var_hd;
  logic post_rd_valid;
  logic [WORD_W-1:0] post_rd_word;
  logic post_rd_parity;
  logic [ZMAX-1:0][POST_W-1:0] post_value;
  logic [ZMAX-1:0] post_hd;
  logic next_sum;
  logic next_fin;
  logic next_sweep;
  logic next_init;
  logic next_src_parity;
  logic next_present;
  logic [WORD_W-1:0] next_word;
  logic a_live;
  logic [ZMAX-1:0][MSG_W-1:0] a_c2v;
  logic [ZMAX-1:0][PRIOR_W-1:0] a_prior;
  logic [ZMAX-1:0][STR_W-1:0] a_strength;
  logic b_fin_write;
  logic b_sweep_write;
  logic b_mu_only;
  logic b_parity;
  logic [WORD_W-1:0] b_word;
  logic b_share;
  logic [ZMAX-1:0][POST_W-1:0] b_post;
  logic signed [SHARE_W-1:0] share;

  always_ff @(posedge clk) begin
    in_q <= unit_in;
    unit_out <= out_d;
  end

  assign {next_lane_mask, var_rd_valid, var_rd_word, var_rd_parity, post_rd_valid, post_rd_word,
          post_rd_parity, next_sum, next_fin, next_sweep, next_init, next_src_parity, next_present,
          next_word, a_live, a_c2v, a_prior, a_strength, b_fin_write, b_sweep_write, b_mu_only, b_parity, b_word,
          b_share} = in_q;
  assign out_d = {var_total, var_hd, post_value, post_hd, b_post, share};

  cbp_vn_bank #(
      .RELAY(1'b1)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .var_rd_valid(var_rd_valid),
      .var_rd_word(var_rd_word),
      .var_rd_parity(var_rd_parity),
      .var_total(var_total),
      .var_hd(var_hd),
      .post_rd_valid(post_rd_valid),
      .post_rd_word(post_rd_word),
      .post_rd_parity(post_rd_parity),
      .post_value(post_value),
      .post_hd(post_hd),
      .next_lane_mask(next_lane_mask),
      .next_sum(next_sum),
      .next_fin(next_fin),
      .next_sweep(next_sweep),
      .next_init(next_init),
      .next_src_parity(next_src_parity),
      .next_present(next_present),
      .next_word(next_word),
      .a_live(a_live),
      .a_c2v(a_c2v),
      .a_prior(a_prior),
      .a_strength(a_strength),
      .b_fin_write(b_fin_write),
      .b_sweep_write(b_sweep_write),
      .b_mu_only(b_mu_only),
      .b_parity(b_parity),
      .b_word(b_word),
      .b_share(b_share),
      .b_post(b_post),
      .share(share)
  );

endmodule
