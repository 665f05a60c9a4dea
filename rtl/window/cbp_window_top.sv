// Sliding-window front end top level. Units are joined by the cbp_window_*_if interfaces; the
// ports are flat.
module cbp_window_top
  import cbp_window_pkg::*;
(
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

    // Rounds from the readout controller
    input  logic                  s_rnd_tvalid,
    output logic                  s_rnd_tready,
    input  logic [    AXIS_W-1:0] s_rnd_tdata,
    input  logic                  s_rnd_tlast,
    input  logic [RND_USER_W-1:0] s_rnd_tuser,

    // Syndrome packets to the decoder
    output logic                  m_syn_tvalid,
    input  logic                  m_syn_tready,
    output logic [    AXIS_W-1:0] m_syn_tdata,
    output logic                  m_syn_tlast,
    output logic [SYN_USER_W-1:0] m_syn_tuser,

    // Corrections from the decoder
    input  logic                  s_cor_tvalid,
    output logic                  s_cor_tready,
    input  logic [    AXIS_W-1:0] s_cor_tdata,
    input  logic                  s_cor_tlast,
    input  logic [COR_USER_W-1:0] s_cor_tuser,

    // Commit packets to the tracker
    output logic                     m_commit_tvalid,
    input  logic                     m_commit_tready,
    output logic [       AXIS_W-1:0] m_commit_tdata,
    output logic                     m_commit_tlast,
    output logic [COMMIT_USER_W-1:0] m_commit_tuser
);

  cbp_window_cfg_if cfg_bus ();
  cbp_window_progress_if progress_bus ();
  cbp_window_row_if write_bus ();
  cbp_window_row_if read_bus ();
  cbp_window_row_if update_bus ();
  cbp_window_flight_if flight_bus ();
  cbp_window_table_if table_bus ();
  cbp_window_packet_if packet_bus ();

  // Registers and commit tables
  cbp_window_csr u_csr (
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
      .cfg(cfg_bus.csr),
      .table_port(table_bus.csr)
  );

  // Round intake
  cbp_window_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .s_rnd_tvalid(s_rnd_tvalid),
      .s_rnd_tready(s_rnd_tready),
      .s_rnd_tdata(s_rnd_tdata),
      .s_rnd_tlast(s_rnd_tlast),
      .s_rnd_tuser(s_rnd_tuser),
      .cfg(cfg_bus.intake),
      .progress(progress_bus.intake),
      .write_port(write_bus.user)
  );

  // Detector ring
  cbp_window_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.ring),
      .progress(progress_bus.ring),
      .write_port(write_bus.ring),
      .read_port(read_bus.ring),
      .update_port(update_bus.ring)
  );

  // Window emitter
  cbp_window_emit u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .m_syn_tvalid(m_syn_tvalid),
      .m_syn_tready(m_syn_tready),
      .m_syn_tdata(m_syn_tdata),
      .m_syn_tlast(m_syn_tlast),
      .m_syn_tuser(m_syn_tuser),
      .cfg(cfg_bus.emit),
      .progress(progress_bus.emit),
      .read_port(read_bus.user),
      .flight(flight_bus.emit)
  );

  // Commit engine
  cbp_window_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .s_cor_tvalid(s_cor_tvalid),
      .s_cor_tready(s_cor_tready),
      .s_cor_tdata(s_cor_tdata),
      .s_cor_tlast(s_cor_tlast),
      .s_cor_tuser(s_cor_tuser),
      .cfg(cfg_bus.commit),
      .progress(progress_bus.commit),
      .table_port(table_bus.commit),
      .update_port(update_bus.user),
      .flight(flight_bus.commit),
      .packet(packet_bus.commit)
  );

  // Commit egress
  cbp_window_egress u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_commit_tvalid(m_commit_tvalid),
      .m_commit_tready(m_commit_tready),
      .m_commit_tdata(m_commit_tdata),
      .m_commit_tlast(m_commit_tlast),
      .m_commit_tuser(m_commit_tuser),
      .cfg(cfg_bus.egress),
      .packet(packet_bus.egress)
  );

endmodule
