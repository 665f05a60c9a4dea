// Variable-node array with registered flat ports, for unit synthesis
module cbp_unit_vn_array
  import cbp_pkg::*;
#(
    localparam int unsigned CMD_IN_W = $bits(
        cbp_cmd_t
    ) + $bits(
        cbp_sweep_t
    ) + EPOCH_W + $bits(
        cbp_ctx_t
    ) + $bits(
        cbp_colmap_t
    ),
    localparam int unsigned IN_W = CMD_IN_W + SLOTS * ZMAX * (PRIOR_W + STR_W) + $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * MSG_W + 1 + WORD_W + 1,
    localparam int unsigned OUT_W = 2 + SLOTS * (1 + WORD_W + LEG_W) + $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * (POST_W + 1) + SLOTS * ZMAX * (POST_W + 1) + 1 + ITER_W + EPOCH_W + WEIGHT_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] unit_in,
    output logic [OUT_W-1:0] unit_out
);

  cbp_cmd_if cmd_bus ();
  cbp_prior_if prior_bus ();
  cbp_var_if var_bus ();
  cbp_sum_if sum_bus ();
  cbp_post_if post_bus ();
  cbp_trace_if trace_bus ();

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_d;

  always_ff @(posedge clk) begin
    in_q <= unit_in;
    unit_out <= out_d;
  end

  assign {cmd_bus.cmd, cmd_bus.sweep, cmd_bus.epoch, cmd_bus.ctx, cmd_bus.colmap,
          prior_bus.prior, prior_bus.strength, sum_bus.cmd, sum_bus.c2v,
          post_bus.rd_valid, post_bus.rd_word, post_bus.rd_parity} = in_q;
  assign out_d = {
    prior_bus.rd_bank,
    prior_bus.rd_slot,
    prior_bus.rd_valid,
    prior_bus.rd_word,
    prior_bus.rd_leg,
    var_bus.cmd,
    var_bus.total,
    var_bus.hd,
    post_bus.hd,
    post_bus.post,
    post_bus.w_valid,
    post_bus.w_iter,
    post_bus.w_epoch,
    post_bus.w_value
  };

  cbp_vn_array #(
      .RELAY(1'b1)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .prior(prior_bus.vn),
      .var_out(var_bus.vn),
      .sum(sum_bus.vn),
      .post(post_bus.vn),
      .trace(trace_bus.vn)
  );

endmodule
