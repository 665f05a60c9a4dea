// Control units of the decoder joined as in cbp_top, with the datapath buses left to the proof
module cbp_formal_core (
    input logic clk,
    input logic rst_n,

    input  logic                           s_syn_tvalid,
    output logic                           s_syn_tready,
    input  logic [    cbp_pkg::AXIS_W-1:0] s_syn_tdata,
    input  logic                           s_syn_tlast,
    input  logic [cbp_pkg::SYN_USER_W-1:0] s_syn_tuser,

    output logic                           m_cor_tvalid,
    input  logic                           m_cor_tready,
    output logic [    cbp_pkg::AXIS_W-1:0] m_cor_tdata,
    output logic                           m_cor_tlast,
    output logic [cbp_pkg::COR_USER_W-1:0] m_cor_tuser,

    cbp_csr_if    csr_bus,
    cbp_tbl_if    tbl_bus,
    cbp_syn_if    syn_bus,
    cbp_cmd_if    cmd_bus,
    cbp_check_if  check_bus,
    cbp_sel_if    sel_bus,
    cbp_post_if   post_bus,
    cbp_result_if result_bus
);

  cbp_export_if export_bus ();
  cbp_trace_if trace_bus ();

  logic                           post_tvalid;
  logic                           post_tready;
  logic [    cbp_pkg::AXIS_W-1:0] post_tdata;
  logic                           post_tlast;
  logic [cbp_pkg::EXP_USER_W-1:0] post_tuser;

  assign post_tready = 1'b1;

  cbp_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata(s_syn_tdata),
      .s_syn_tlast(s_syn_tlast),
      .s_syn_tuser(s_syn_tuser),
      .csr(csr_bus.ing),
      .tbl(tbl_bus.ing),
      .syn(syn_bus.ing)
  );

  cbp_iter_ctrl #(
      .RELAY(1'b1)
  ) u_iter_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .syn  (syn_bus.ctrl),
      .tbl  (tbl_bus.ctrl),
      .cmd  (cmd_bus.ctrl),
      .check(check_bus.ctrl),
      .sel  (sel_bus.ctrl),
      .csr  (csr_bus.ctrl),
      .trace(trace_bus.ctrl)
  );

  cbp_relay_sel #(
      .POSTERIOR_EXPORT(1'b1)
  ) u_relay_sel (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .sel(sel_bus.sel),
      .post(post_bus.sel),
      .result(result_bus.sel),
      .exp(export_bus.sel)
  );

  cbp_egress #(
      .POSTERIOR_EXPORT(1'b1)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_cor_tvalid(m_cor_tvalid),
      .m_cor_tready(m_cor_tready),
      .m_cor_tdata(m_cor_tdata),
      .m_cor_tlast(m_cor_tlast),
      .m_cor_tuser(m_cor_tuser),
      .m_post_tvalid(post_tvalid),
      .m_post_tready(post_tready),
      .m_post_tdata(post_tdata),
      .m_post_tlast(post_tlast),
      .m_post_tuser(post_tuser),
      .result(result_bus.egr),
      .exp(export_bus.egr),
      .csr(csr_bus.egr)
  );

endmodule
