// Posterior update of one column bank over 64 lanes, in two pipeline stages.
// Stage A adds the last c2v into the column sum, saturates the posterior M and forms M - prior.
// Stage B runs the memory blend and the new total, and its results are written by the bank at
// the end of the cycle. Sweeps use the same path with the source M in place of the finalize.
module cbp_vn_update
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1
) (
    input logic clk,

    // Stage A
    input  logic                         a_load,
    input  logic                         a_sweep,
    input  logic [ZMAX-1:0][ POST_W-1:0] a_post_src,
    input  logic [ZMAX-1:0][ POST_W-1:0] a_mu,
    input  logic [ZMAX-1:0][ POST_W-1:0] a_sigma,
    input  logic [ZMAX-1:0][  MSG_W-1:0] a_c2v,
    input  logic [ZMAX-1:0][PRIOR_W-1:0] a_prior,
    input  logic [ZMAX-1:0][  STR_W-1:0] a_strength,
    output logic [ZMAX-1:0][ POST_W-1:0] a_sigma_next,

    // Stage B
    input  logic                         b_mu_only,
    output logic [ZMAX-1:0][ POST_W-1:0] b_post,
    output logic [ZMAX-1:0][PRIOR_W-1:0] b_prior,
    output logic [ZMAX-1:0][ POST_W-1:0] b_mu,
    output logic [ZMAX-1:0][ POST_W-1:0] b_total
);

  localparam int unsigned TOTAL_W = POST_W + 2;
  localparam int unsigned DIFF_W = POST_W + 1;
  localparam int unsigned GAMMA_W = STR_W + 1;
  localparam int unsigned PROD_W = GAMMA_W + DIFF_W;
  localparam int unsigned FRAC_W = 4;
  localparam logic [GAMMA_W-1:0] GAMMA_OFFSET = GAMMA_W'(4);
  localparam logic signed [TOTAL_W-1:0] TOTAL_MAX = TOTAL_W'(POST_MAX);

  // Stage A
  logic [ZMAX-1:0][POST_W-1:0] a_post;
  logic [ZMAX-1:0][DIFF_W-1:0] a_diff;

  always_comb begin
    for (int j = 0; j < ZMAX; j++) begin
      logic signed [TOTAL_W-1:0] c2v;
      logic signed [TOTAL_W-1:0] sigma;
      logic signed [TOTAL_W-1:0] mu;
      logic signed [TOTAL_W-1:0] prior;
      logic signed [TOTAL_W-1:0] post_src;
      logic signed [TOTAL_W-1:0] total;
      logic signed [ DIFF_W-1:0] total_minus_prior;

      c2v = TOTAL_W'($signed(a_c2v[j]));
      sigma = TOTAL_W'($signed(a_sigma[j]));
      mu = TOTAL_W'($signed(a_mu[j]));
      prior = TOTAL_W'($signed(a_prior[j]));
      post_src = TOTAL_W'($signed(a_post_src[j]));

      total = mu + sigma + c2v;

      // The difference to the prior is taken from the unsaturated sum in parallel, and the
      // clipped cases pick a constant minus the prior, to keep the saturation off the path.
      total_minus_prior = DIFF_W'(mu + sigma + c2v - prior);

      a_sigma_next[j] = POST_W'(sigma + c2v);
      if (a_sweep) begin
        a_post[j] = a_post_src[j];
        a_diff[j] = DIFF_W'(post_src - prior);
      end else if (total > TOTAL_MAX) begin
        a_post[j] = POST_W'(POST_MAX);
        a_diff[j] = DIFF_W'(TOTAL_MAX - prior);
      end else if (total < -TOTAL_MAX) begin
        a_post[j] = POST_W'(-POST_MAX);
        a_diff[j] = DIFF_W'(-TOTAL_MAX - prior);
      end else begin
        a_post[j] = total[POST_W-1:0];
        a_diff[j] = total_minus_prior;
      end
    end
  end

  // Stage A registers
  logic [ZMAX-1:0][ POST_W-1:0] post_q;
  logic [ZMAX-1:0][PRIOR_W-1:0] prior_q;

  always_ff @(posedge clk) begin
    if (a_load) begin
      post_q  <= a_post;
      prior_q <= a_prior;
    end
  end

  assign b_post  = post_q;
  assign b_prior = prior_q;

  if (RELAY) begin : g_blend
    logic [ZMAX-1:0][DIFF_W-1:0] diff_q;
    logic [ZMAX-1:0][POST_W-1:0] sigma_q;
    logic [ZMAX-1:0][ STR_W-1:0] strength_q;

    always_ff @(posedge clk) begin
      if (a_load) begin
        diff_q     <= a_diff;
        sigma_q    <= a_sweep ? '0 : a_sigma_next;
        strength_q <= a_strength;
      end
    end

    // Stage B
    always_comb begin
      for (int j = 0; j < ZMAX; j++) begin
        logic signed [GAMMA_W-1:0] gamma;
        logic signed [PROD_W-1:0] product;
        logic signed [PROD_W-1:0] prior_scaled;
        logic signed [PROD_W-1:0] sigma_scaled;
        logic signed [PROD_W-1:0] mu_sum;
        logic signed [PROD_W-1:0] total_sum;
        logic signed [PROD_W-FRAC_W-1:0] mu_raw;
        logic signed [PROD_W-FRAC_W-1:0] total_raw;
        logic signed [PROD_W-FRAC_W-1:0] sigma_wide;
        logic [POST_W-1:0] mu_new;
        logic [POST_W-1:0] total_high;
        logic [POST_W-1:0] total_low;

        gamma = $signed({1'b0, strength_q[j]} - GAMMA_OFFSET);
        product = PROD_W'(gamma) * PROD_W'($signed(diff_q[j]));
        prior_scaled = PROD_W'($signed(prior_q[j])) <<< FRAC_W;
        sigma_scaled = PROD_W'($signed(sigma_q[j])) <<< FRAC_W;

        // Adding multiples of 16 before the shift leaves the rounding unchanged, so the total
        // comes out of the same adder tree as the blend instead of a second add after it.
        mu_sum = product + prior_scaled;
        total_sum = product + prior_scaled + sigma_scaled;
        mu_raw = (PROD_W - FRAC_W)'(mu_sum >>> FRAC_W);
        total_raw = (PROD_W - FRAC_W)'(total_sum >>> FRAC_W);

        mu_new = sat_post(SAT_IN_W'(mu_raw));
        sigma_wide = (PROD_W - FRAC_W)'($signed(sigma_q[j]));
        total_high = sat_post(SAT_IN_W'(sigma_wide + (PROD_W - FRAC_W)'(POST_MAX)));
        total_low = sat_post(SAT_IN_W'(sigma_wide - (PROD_W - FRAC_W)'(POST_MAX)));

        b_mu[j] = mu_new;
        if (b_mu_only) begin
          b_total[j] = mu_new;
        end else if (mu_raw > (PROD_W - FRAC_W)'(POST_MAX)) begin
          b_total[j] = total_high;
        end else if (mu_raw < -(PROD_W - FRAC_W)'(POST_MAX)) begin
          b_total[j] = total_low;
        end else begin
          b_total[j] = sat_post(SAT_IN_W'(total_raw));
        end
      end
    end
  end else begin : g_plain
    // Without the blend the blended prior is the prior and the total is the posterior
    assign b_mu = '0;
    assign b_total = post_q;

    logic unused_blend;
    assign unused_blend = ^{a_diff, a_strength, b_mu_only};
  end

endmodule
