// Message store with registered flat ports, for unit synthesis
module cbp_unit_msg_store
  import cbp_pkg::*;
#(
    localparam int unsigned IN_W = $bits(
        cbp_cmd_t
    ) + $bits(
        cbp_sweep_t
    ) + EPOCH_W + $bits(
        cbp_ctx_t
    ) + $bits(
        cbp_colmap_t
    ) + $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * (POST_W + 1) + $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * MSG_W,
    localparam int unsigned OUT_W = 2 * $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * (MSG_W + 1) + SLOTS * ZMAX * MSG_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] unit_in,
    output logic [OUT_W-1:0] unit_out
);

  cbp_cmd_if cmd_bus ();
  cbp_var_if var_bus ();
  cbp_v2c_if v2c_bus ();
  cbp_c2v_if c2v_bus ();
  cbp_sum_if sum_bus ();

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_d;

  always_ff @(posedge clk) begin
    in_q <= unit_in;
    unit_out <= out_d;
  end

  assign {cmd_bus.cmd, cmd_bus.sweep, cmd_bus.epoch, cmd_bus.ctx, cmd_bus.colmap, var_bus.cmd,
          var_bus.total, var_bus.hd, c2v_bus.cmd, c2v_bus.c2v} = in_q;
  assign out_d = {v2c_bus.cmd, v2c_bus.v2c, v2c_bus.hd, sum_bus.cmd, sum_bus.c2v};

  cbp_msg_store u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .var_in(var_bus.msg),
      .v2c(v2c_bus.msg),
      .c2v(c2v_bus.msg),
      .sum(sum_bus.msg)
  );

endmodule
