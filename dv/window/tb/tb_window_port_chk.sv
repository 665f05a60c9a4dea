// Protocol assertions on every port of cbp_window_top
module tb_window_port_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [              2:0] s_axil_awprot,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [              2:0] s_axil_arprot,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     irq,

    input logic                  s_rnd_tvalid,
    input logic                  s_rnd_tready,
    input logic [    AXIS_W-1:0] s_rnd_tdata,
    input logic                  s_rnd_tlast,
    input logic [RND_USER_W-1:0] s_rnd_tuser,

    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic [    AXIS_W-1:0] m_syn_tdata,
    input logic                  m_syn_tlast,
    input logic [SYN_USER_W-1:0] m_syn_tuser,

    // The decoder model drives s_cor, only its ready is checked here
    // verilator lint_off UNUSEDSIGNAL
    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic [    AXIS_W-1:0] s_cor_tdata,
    input logic                  s_cor_tlast,
    input logic [COR_USER_W-1:0] s_cor_tuser,
    // verilator lint_on UNUSEDSIGNAL

    input logic                     m_commit_tvalid,
    input logic                     m_commit_tready,
    input logic [       AXIS_W-1:0] m_commit_tdata,
    input logic                     m_commit_tlast,
    input logic [COMMIT_USER_W-1:0] m_commit_tuser
);

  localparam int unsigned OUTSTANDING_W = 4;

  // Streams hold still until accepted
  a_rnd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_rnd_tvalid && !s_rnd_tready |=> s_rnd_tvalid && $stable(
      {s_rnd_tdata, s_rnd_tlast, s_rnd_tuser}
  ))
  else tb_pkg::fail("round stream changed before it was accepted");

  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_syn_tvalid && !m_syn_tready |=> m_syn_tvalid && $stable(
      {m_syn_tdata, m_syn_tlast, m_syn_tuser}
  ))
  else tb_pkg::fail($sformatf("cycle %0d: m_syn changed before it was accepted", tb_pkg::cycle));

  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_commit_tvalid && !m_commit_tready |=> m_commit_tvalid && $stable(
      {m_commit_tdata, m_commit_tlast, m_commit_tuser}
  ))
  else tb_pkg::fail($sformatf("cycle %0d: m_commit changed before it was accepted", tb_pkg::cycle));

  // The decoder's latency bound holds only while its output is taken
  a_cor_ready :
  assert property (@(posedge clk) rst_n |-> s_cor_tready)
  else tb_pkg::fail($sformatf("cycle %0d: s_cor_tready low outside reset", tb_pkg::cycle));

  // Known values
  a_syn_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_syn_tvalid
  ) && (!m_syn_tvalid || !$isunknown(
      {m_syn_tdata, m_syn_tlast, m_syn_tuser}
  )))
  else tb_pkg::fail("m_syn carries X");

  a_commit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_commit_tvalid
  ) && (!m_commit_tvalid || !$isunknown(
      {m_commit_tdata, m_commit_tlast, m_commit_tuser}
  )))
  else tb_pkg::fail("m_commit carries X");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_rnd_tready, s_cor_tready, s_axil_awready, s_axil_wready, s_axil_arready, irq}
  ))
  else tb_pkg::fail("a ready output or irq is X");

  // AXI4-Lite channels
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      {s_axil_awaddr, s_axil_awprot}
  ))
  else tb_pkg::fail("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else tb_pkg::fail("W changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      {s_axil_araddr, s_axil_arprot}
  ))
  else tb_pkg::fail("AR changed before it was accepted");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else tb_pkg::fail("B changed before it was accepted");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else tb_pkg::fail("R changed before it was accepted");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_bvalid, s_axil_rvalid}
  ) && (!s_axil_bvalid || !$isunknown(
      s_axil_bresp
  )) && (!s_axil_rvalid || !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  )))
  else tb_pkg::fail("a B or R response carries X");

  // Responses only for accepted requests
  logic [OUTSTANDING_W-1:0] aw_count;
  logic [OUTSTANDING_W-1:0] w_count;
  logic [OUTSTANDING_W-1:0] b_count;
  logic [OUTSTANDING_W-1:0] ar_count;
  logic [OUTSTANDING_W-1:0] r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      aw_count <= aw_count + OUTSTANDING_W'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + OUTSTANDING_W'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + OUTSTANDING_W'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + OUTSTANDING_W'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + OUTSTANDING_W'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> aw_count != b_count && w_count != b_count)
  else tb_pkg::fail("B response without an accepted write");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count != r_count)
  else tb_pkg::fail("R response without an accepted read");

  // Reset: no ready, no valid and no irq while rst_n is low
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                 s_axil_rvalid || s_rnd_tready || m_syn_tvalid || s_cor_tready ||
                 m_commit_tvalid || irq))
  else
    tb_pkg::fail($sformatf(
                 "cycle %0d in reset: awready %b wready %b bvalid %b arready %b rvalid %b rnd_tready %b syn_tvalid %b cor_tready %b commit_tvalid %b irq %b",
                 tb_pkg::cycle,
                 s_axil_awready,
                 s_axil_wready,
                 s_axil_bvalid,
                 s_axil_arready,
                 s_axil_rvalid,
                 s_rnd_tready,
                 m_syn_tvalid,
                 s_cor_tready,
                 m_commit_tvalid,
                 irq
                 ));

  // Reset clears ENABLE, so no round can start in the first cycle after it
  a_no_round_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !(s_rnd_tvalid && s_rnd_tready))
  else tb_pkg::fail($sformatf("cycle %0d: round beat accepted right after reset", tb_pkg::cycle));

  // Handshakes in the first cycle after a reset, for the host's access command
  logic rst_n_before;

  always_ff @(posedge clk) rst_n_before <= rst_n;

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n && rst_n_before === 1'b0) begin
      tb_pkg::first_cycle = tb_pkg::cycle;
      tb_pkg::first_cycle_moves = '0;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_AW] = s_axil_awvalid && s_axil_awready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_W] = s_axil_wvalid && s_axil_wready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_AR] = s_axil_arvalid && s_axil_arready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_COR_READY] = s_cor_tready;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
