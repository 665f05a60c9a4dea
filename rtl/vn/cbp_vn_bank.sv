// Variable state of one column bank: up to three columns of 64 lanes in flops.
// Column sums accumulate in stage A, and finalizes and sweeps write M, the blended prior and the
// total at the end of stage B. The stage-A controls arrive a cycle early and are registered
// here, so each bank drives its lanes from its own flops. Check-node reads and posterior reads
// have their own registered ports, and the bank's share of the weight comes out two cycles after
// stage B.
module cbp_vn_bank
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1,
    localparam int unsigned GROUP = (ZMAX < 8) ? ZMAX : 8,
    localparam int unsigned GROUP_SHARE_W = PRIOR_W + $clog2(GROUP),
    localparam int unsigned BANK_SHARE_W = PRIOR_W + $clog2(ZMAX)
) (
    input logic clk,
    input logic rst_n,

    // Check-node read
    input  logic                          var_rd_valid,
    input  logic [WORD_W-1:0]             var_rd_word,
    input  logic                          var_rd_parity,
    output logic [  ZMAX-1:0][POST_W-1:0] var_total,
    output logic [  ZMAX-1:0]             var_hd,

    // Posterior read
    input  logic                          post_rd_valid,
    input  logic [WORD_W-1:0]             post_rd_word,
    input  logic                          post_rd_parity,
    output logic [  ZMAX-1:0][POST_W-1:0] post_value,
    output logic [  ZMAX-1:0]             post_hd,

    // Stage A control, one cycle ahead
    input logic [  ZMAX-1:0] next_lane_mask,
    input logic              next_sum,
    input logic              next_fin,
    input logic              next_sweep,
    input logic              next_init,
    input logic              next_src_parity,
    input logic              next_present,
    input logic [WORD_W-1:0] next_word,

    // Stage A
    input logic                         a_live,
    input logic [ZMAX-1:0][  MSG_W-1:0] a_c2v,
    input logic [ZMAX-1:0][PRIOR_W-1:0] a_prior,
    input logic [ZMAX-1:0][  STR_W-1:0] a_strength,

    // Stage B
    input  logic                          b_fin_write,
    input  logic                          b_sweep_write,
    input  logic                          b_mu_only,
    input  logic                          b_parity,
    input  logic [WORD_W-1:0]             b_word,
    input  logic                          b_share,
    output logic [  ZMAX-1:0][POST_W-1:0] b_post,

    // Weight share
    output logic signed [BANK_SHARE_W-1:0] share
);

  localparam int unsigned GROUPS = ZMAX / GROUP;

  typedef logic [ZMAX-1:0][POST_W-1:0] lanes_t;

  // State
  lanes_t [BANK_WORDS-1:0] sigma_mem;
  lanes_t [1:0][BANK_WORDS-1:0] post_mem;
  lanes_t [BANK_WORDS-1:0] mu_mem;
  lanes_t [BANK_WORDS-1:0] total_mem;

  function automatic lanes_t pick(input lanes_t [BANK_WORDS-1:0] words,
                                  input logic [WORD_W-1:0] word);
    lanes_t value;
    value = '0;
    for (int w = 0; w < BANK_WORDS; w++) begin
      if (word == WORD_W'(w)) value = words[w];
    end
    return value;
  endfunction

  // Stage A control
  logic [ZMAX-1:0] lane_mask;
  logic a_sum_q;
  logic a_fin_q;
  logic a_sum;
  logic a_fin;
  logic a_sweep;
  logic a_init;
  logic a_src_parity;
  logic a_present;
  logic [WORD_W-1:0] a_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_mask <= '0;
      a_sum_q <= 1'b0;
      a_fin_q <= 1'b0;
      a_sweep <= 1'b0;
      a_init <= 1'b0;
      a_src_parity <= 1'b0;
      a_present <= 1'b0;
      a_word <= '0;
    end else begin
      lane_mask <= next_lane_mask;
      a_sum_q <= next_sum;
      a_fin_q <= next_fin;
      a_sweep <= next_sweep;
      a_init <= next_init;
      a_src_parity <= next_src_parity;
      a_present <= next_present;
      a_word <= next_word;
    end
  end

  assign a_sum = a_live && a_sum_q;
  assign a_fin = a_live && a_fin_q;

  // Stage A operands
  logic [ZMAX-1:0][PRIOR_W-1:0] prior_lanes;
  logic [ZMAX-1:0][MSG_W-1:0] c2v_lanes;
  lanes_t post_src;
  lanes_t mu_lanes;
  lanes_t sigma_lanes;
  lanes_t sigma_next;

  always_comb begin
    for (int j = 0; j < ZMAX; j++) begin
      prior_lanes[j] = (lane_mask[j] && a_present) ? a_prior[j] : '0;
      c2v_lanes[j]   = lane_mask[j] ? a_c2v[j] : '0;
    end
  end

  always_comb begin
    sigma_lanes = pick(sigma_mem, a_word);
    if (a_init) begin
      post_src = '0;
      for (int j = 0; j < ZMAX; j++) begin
        post_src[j] = POST_W'($signed(prior_lanes[j]));
      end
    end else begin
      post_src = pick(post_mem[a_src_parity], a_word);
    end
  end

  if (RELAY) begin : g_mu_read
    assign mu_lanes = pick(mu_mem, a_word);
  end else begin : g_mu_prior
    always_comb begin
      for (int j = 0; j < ZMAX; j++) begin
        mu_lanes[j] = POST_W'($signed(prior_lanes[j]));
      end
    end
  end

  // Arithmetic
  logic [ZMAX-1:0][PRIOR_W-1:0] b_prior;
  lanes_t b_mu;
  lanes_t b_total;

  cbp_vn_update #(
      .RELAY(RELAY)
  ) u_update (
      .clk(clk),
      .a_load(a_fin || a_sweep),
      .a_sweep(a_sweep),
      .a_post_src(post_src),
      .a_mu(mu_lanes),
      .a_sigma(sigma_lanes),
      .a_c2v(c2v_lanes),
      .a_prior(prior_lanes),
      .a_strength(a_strength),
      .a_sigma_next(sigma_next),
      .b_mu_only(b_mu_only),
      .b_post(b_post),
      .b_prior(b_prior),
      .b_mu(b_mu),
      .b_total(b_total)
  );

  // Column sums
  always_ff @(posedge clk) begin
    if (a_sweep) begin
      sigma_mem[a_word] <= '0;
    end else if (a_sum) begin
      sigma_mem[a_word] <= a_fin ? '0 : sigma_next;
    end
  end

  // Posterior copies
  always_ff @(posedge clk) begin
    if (b_sweep_write) begin
      post_mem[0][b_word] <= b_post;
      post_mem[1][b_word] <= b_post;
    end else if (b_fin_write) begin
      post_mem[b_parity][b_word] <= b_post;
    end
  end

  // Blended prior and total
  lanes_t total_rd;

  if (RELAY) begin : g_blend_state
    always_ff @(posedge clk) begin
      if (b_sweep_write || b_fin_write) begin
        mu_mem[b_word] <= b_mu;
        total_mem[b_word] <= b_total;
      end
    end

    assign total_rd = pick(total_mem, var_rd_word);
  end else begin : g_plain_state
    // The total equals the posterior of the last finalize, which is the copy the check-node
    // pass reads its hard decisions from.
    assign total_rd = pick(post_mem[var_rd_parity], var_rd_word);
    assign mu_mem = '0;
    assign total_mem = '0;

    logic unused_blend;
    assign unused_blend = ^{b_mu, b_total, mu_mem, total_mem};
  end

  // Check-node read
  lanes_t hd_rd;

  assign hd_rd = pick(post_mem[var_rd_parity], var_rd_word);

  always_ff @(posedge clk) begin
    for (int j = 0; j < ZMAX; j++) begin
      var_total[j] <= var_rd_valid ? total_rd[j] : '0;
      var_hd[j] <= var_rd_valid && hd_rd[j][POST_W-1];
    end
  end

  // Posterior read
  lanes_t post_rd;

  assign post_rd = pick(post_mem[post_rd_parity], post_rd_word);

  always_ff @(posedge clk) begin
    if (post_rd_valid) begin
      post_value <= post_rd;
      for (int j = 0; j < ZMAX; j++) begin
        post_hd[j] <= post_rd[j][POST_W-1];
      end
    end
  end

  // Weight share
  logic signed [GROUPS-1:0][GROUP_SHARE_W-1:0] group_share_q;
  logic signed [GROUPS-1:0][GROUP_SHARE_W-1:0] group_share;
  logic signed [BANK_SHARE_W-1:0] bank_share;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_share[group] = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        group_share[group] += b_post[group*GROUP+lane][POST_W-1] ?
            GROUP_SHARE_W'($signed(b_prior[group*GROUP+lane])) : '0;
      end
    end
    bank_share = '0;
    for (int group = 0; group < GROUPS; group++) begin
      bank_share += BANK_SHARE_W'($signed(group_share_q[group]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_share_q <= '0;
      share <= '0;
    end else begin
      group_share_q <= b_share ? group_share : '0;
      share <= bank_share;
    end
  end

endmodule
