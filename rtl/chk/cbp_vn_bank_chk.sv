// Assertions on one column bank of the variable-node array, bound into cbp_vn_bank
module cbp_vn_bank_chk
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                          a_sum,
    input logic                                                          a_sweep,
    input logic                                                          b_fin_write,
    input logic                                                          b_sweep_write,
    input logic [      ZMAX-1:0][    POST_W-1:0]                         b_mu,
    input logic [      ZMAX-1:0][    POST_W-1:0]                         b_total,
    input logic [BANK_WORDS-1:0][      ZMAX-1:0][POST_W-1:0]             sigma_mem,
    input logic [           1:0][BANK_WORDS-1:0][  ZMAX-1:0][POST_W-1:0] post_mem,
    input logic [BANK_WORDS-1:0][      ZMAX-1:0][POST_W-1:0]             mu_mem,
    input logic [BANK_WORDS-1:0][      ZMAX-1:0][POST_W-1:0]             total_mem
);

  // The most negative code lies outside the symmetric saturation
  localparam logic [POST_W-1:0] POST_OUT = {1'b1, {(POST_W - 1) {1'b0}}};
  localparam logic signed [POST_W-1:0] SIGMA_MAX = POST_W'(COL_WEIGHT_MAX * MSG_MAX);

  logic written;
  logic started;

  assign written = b_fin_write || b_sweep_write;

  // State before the first sweep is undefined. A sweep writes its three words in consecutive
  // cycles, so the checks start once the last word of the first sweep has been written.
  logic [BANK_WORDS:0] sweep_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_pipe <= '0;
      started <= 1'b0;
    end else begin
      sweep_pipe <= {sweep_pipe[BANK_WORDS-1:0], a_sweep && (sweep_pipe == '0) && !started};
      if (sweep_pipe[BANK_WORDS]) begin
        started <= 1'b1;
      end
    end
  end

  function automatic logic post_out(input logic [ZMAX-1:0][POST_W-1:0] lanes);
    for (int j = 0; j < ZMAX; j++) begin
      if (lanes[j] == POST_OUT) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic sigma_out(input logic [BANK_WORDS-1:0][ZMAX-1:0][POST_W-1:0] sums);
    for (int w = 0; w < BANK_WORDS; w++) begin
      for (int j = 0; j < ZMAX; j++) begin
        if ($signed(sums[w][j]) > SIGMA_MAX || $signed(sums[w][j]) < -SIGMA_MAX) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Writes stay within the saturation bounds
  a_mu_range :
  assert property (@(posedge clk) disable iff (!rst_n) written |-> !post_out(b_mu))
  else $error("blended prior outside +-%0d", POST_MAX);

  a_total_range :
  assert property (@(posedge clk) disable iff (!rst_n) written |-> !post_out(b_total))
  else $error("total outside +-%0d", POST_MAX);

  a_sigma_range :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> !sigma_out(sigma_mem))
  else $error("column sum beyond +-%0d", SIGMA_MAX);

  // Nothing changes without a live sum, finalize or sweep
  a_sigma_kept :
  assert property (@(posedge clk) disable iff (!rst_n) started && !a_sum && !a_sweep |=> $stable(
      sigma_mem
  ))
  else $error("column sums changed without a sum or sweep");

  a_state_kept :
  assert property (@(posedge clk) disable iff (!rst_n) started && !written |=> $stable(
      post_mem
  ) && $stable(
      mu_mem
  ) && $stable(
      total_mem
  ))
  else $error("posterior state changed without a finalize or sweep");

  // Antecedents
  a_mu_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) written);
  a_total_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) written);
  a_sigma_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) started);
  a_sigma_kept_armed :
  cover property (@(posedge clk) disable iff (!rst_n) started && !a_sum && !a_sweep);
  a_state_kept_armed :
  cover property (@(posedge clk) disable iff (!rst_n) started && !written);

endmodule
