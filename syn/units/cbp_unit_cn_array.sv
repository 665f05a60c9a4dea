// Check-node array with registered flat ports, for unit synthesis
module cbp_unit_cn_array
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
    ) + MB_MAX * ZMAX + 1 + $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * (MSG_W + 1),
    localparam int unsigned OUT_W = $bits(
        cbp_cmd_t
    ) + SLOTS * ZMAX * MSG_W + MB_MAX + 1 + ITER_W + EPOCH_W + UNSAT_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] unit_in,
    output logic [OUT_W-1:0] unit_out
);

  cbp_cmd_if cmd_bus ();
  cbp_syn_if syn_bus ();
  cbp_v2c_if v2c_bus ();
  cbp_c2v_if c2v_bus ();
  cbp_check_if check_bus ();

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_d;

  always_ff @(posedge clk) begin
    in_q <= unit_in;
    unit_out <= out_d;
  end

  assign {cmd_bus.cmd, cmd_bus.sweep, cmd_bus.epoch, cmd_bus.ctx, cmd_bus.colmap,
          syn_bus.syndrome, syn_bus.take, v2c_bus.cmd, v2c_bus.v2c, v2c_bus.hd} = in_q;
  assign out_d = {
    c2v_bus.cmd,
    c2v_bus.c2v,
    check_bus.row_ready,
    check_bus.valid,
    check_bus.iter,
    check_bus.epoch,
    check_bus.unsat
  };

  cbp_cn_array u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (cmd_bus.unit),
      .syn  (syn_bus.cn),
      .v2c  (v2c_bus.cn),
      .c2v  (c2v_bus.cn),
      .check(check_bus.cn)
  );

endmodule
