// calamander-bp decoder top level. Units are joined by the cbp_*_if interfaces; the ports are flat.
module cbp_top
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1,
    parameter bit POSTERIOR_EXPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite register port
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     irq,

    // Configuration stream
    input  logic              s_cfg_tvalid,
    output logic              s_cfg_tready,
    input  logic [AXIS_W-1:0] s_cfg_tdata,
    input  logic              s_cfg_tlast,

    // Syndrome stream
    input  logic                  s_syn_tvalid,
    output logic                  s_syn_tready,
    input  logic [    AXIS_W-1:0] s_syn_tdata,
    input  logic                  s_syn_tlast,
    input  logic [SYN_USER_W-1:0] s_syn_tuser,

    // Correction stream
    output logic                  m_cor_tvalid,
    input  logic                  m_cor_tready,
    output logic [    AXIS_W-1:0] m_cor_tdata,
    output logic                  m_cor_tlast,
    output logic [COR_USER_W-1:0] m_cor_tuser,

    // Posterior export stream
    output logic                  m_post_tvalid,
    input  logic                  m_post_tready,
    output logic [    AXIS_W-1:0] m_post_tdata,
    output logic                  m_post_tlast,
    output logic [EXP_USER_W-1:0] m_post_tuser
);

  cbp_csr_if csr_bus ();
  cbp_load_if load_bus ();
  cbp_tbl_if tbl_bus ();
  cbp_prior_if prior_bus ();
  cbp_syn_if syn_bus ();
  cbp_cmd_if cmd_bus ();
  cbp_var_if var_bus ();
  cbp_v2c_if v2c_bus ();
  cbp_c2v_if c2v_bus ();
  cbp_sum_if sum_bus ();
  cbp_check_if check_bus ();
  cbp_post_if post_bus ();
  cbp_sel_if sel_bus ();
  cbp_result_if result_bus ();
  cbp_export_if export_bus ();
  cbp_trace_if trace_bus ();

  // Registers and tables
  cbp_csr #(
      .RELAY(RELAY),
      .POSTERIOR_EXPORT(POSTERIOR_EXPORT)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .csr(csr_bus.csr)
  );

  cbp_cfg_loader #(
      .RELAY(RELAY)
  ) u_cfg_loader (
      .clk(clk),
      .rst_n(rst_n),
      .s_cfg_tvalid(s_cfg_tvalid),
      .s_cfg_tready(s_cfg_tready),
      .s_cfg_tdata(s_cfg_tdata),
      .s_cfg_tlast(s_cfg_tlast),
      .load(load_bus.ldr)
  );

  cbp_bank_mgr #(
      .RELAY(RELAY)
  ) u_bank_mgr (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load_bus.mgr),
      .csr  (csr_bus.mgr),
      .tbl  (tbl_bus.mgr),
      .prior(prior_bus.mgr)
  );

  // Syndrome path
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
      .RELAY(RELAY)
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

  // Decode datapath
  cbp_msg_store u_msg_store (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .var_in(var_bus.msg),
      .v2c(v2c_bus.msg),
      .c2v(c2v_bus.msg),
      .sum(sum_bus.msg)
  );

  cbp_cn_array u_cn_array (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (cmd_bus.unit),
      .syn  (syn_bus.cn),
      .v2c  (v2c_bus.cn),
      .c2v  (c2v_bus.cn),
      .check(check_bus.cn)
  );

  cbp_vn_array #(
      .RELAY(RELAY)
  ) u_vn_array (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .prior(prior_bus.vn),
      .var_out(var_bus.vn),
      .sum(sum_bus.vn),
      .post(post_bus.vn),
      .trace(trace_bus.vn)
  );

  // Results
  cbp_relay_sel #(
      .POSTERIOR_EXPORT(POSTERIOR_EXPORT)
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
      .POSTERIOR_EXPORT(POSTERIOR_EXPORT)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_cor_tvalid(m_cor_tvalid),
      .m_cor_tready(m_cor_tready),
      .m_cor_tdata(m_cor_tdata),
      .m_cor_tlast(m_cor_tlast),
      .m_cor_tuser(m_cor_tuser),
      .m_post_tvalid(m_post_tvalid),
      .m_post_tready(m_post_tready),
      .m_post_tdata(m_post_tdata),
      .m_post_tlast(m_post_tlast),
      .m_post_tuser(m_post_tuser),
      .result(result_bus.egr),
      .exp(export_bus.egr),
      .csr(csr_bus.egr)
  );

endmodule
