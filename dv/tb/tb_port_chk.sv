// Protocol assertions on every port of cbp_top, bound into the top level
module tb_port_chk
  import cbp_pkg::*;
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

    input logic              s_cfg_tvalid,
    input logic              s_cfg_tready,
    input logic [AXIS_W-1:0] s_cfg_tdata,
    input logic              s_cfg_tlast,

    input logic                  s_syn_tvalid,
    input logic                  s_syn_tready,
    input logic [    AXIS_W-1:0] s_syn_tdata,
    input logic                  s_syn_tlast,
    input logic [SYN_USER_W-1:0] s_syn_tuser,

    input logic                  m_cor_tvalid,
    input logic                  m_cor_tready,
    input logic [    AXIS_W-1:0] m_cor_tdata,
    input logic                  m_cor_tlast,
    input logic [COR_USER_W-1:0] m_cor_tuser,

    input logic                  m_post_tvalid,
    input logic                  m_post_tready,
    input logic [    AXIS_W-1:0] m_post_tdata,
    input logic                  m_post_tlast,
    input logic [EXP_USER_W-1:0] m_post_tuser
);

  localparam int unsigned OUTSTANDING_W = 4;

  // Stream stability, both directions
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_cfg_tvalid && !s_cfg_tready |=> s_cfg_tvalid && $stable(
      {s_cfg_tdata, s_cfg_tlast}
  ))
  else tb_pkg::fail("configuration stream changed before it was accepted");

  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_syn_tvalid && !s_syn_tready |=> s_syn_tvalid && $stable(
      {s_syn_tdata, s_syn_tlast, s_syn_tuser}
  ))
  else tb_pkg::fail("syndrome stream changed before it was accepted");

  a_cor_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cor_tvalid && !m_cor_tready |=> m_cor_tvalid && $stable(
      {m_cor_tdata, m_cor_tlast, m_cor_tuser}
  ))
  else tb_pkg::fail("correction stream changed before it was accepted");

  a_post_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_post_tvalid && !m_post_tready |=> m_post_tvalid && $stable(
      {m_post_tdata, m_post_tlast, m_post_tuser}
  ))
  else tb_pkg::fail("export stream changed before it was accepted");

  // Known values on the outputs
  a_cor_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_cor_tvalid
  ) && (!m_cor_tvalid || !$isunknown(
      {m_cor_tdata, m_cor_tlast, m_cor_tuser}
  )))
  else tb_pkg::fail("correction stream carries X");

  a_post_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_post_tvalid
  ) && (!m_post_tvalid || !$isunknown(
      {m_post_tdata, m_post_tlast, m_post_tuser}
  )))
  else tb_pkg::fail("export stream carries X");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_cfg_tready, s_syn_tready, s_axil_awready, s_axil_wready, s_axil_arready, irq}
  ))
  else tb_pkg::fail("a ready output or irq is X");

  // AXI4-Lite channel stability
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

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      s_axil_bvalid
  ) && (!s_axil_bvalid || !$isunknown(
      s_axil_bresp
  )))
  else tb_pkg::fail("B carries X");

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      s_axil_rvalid
  ) && (!s_axil_rvalid || !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  )))
  else tb_pkg::fail("R carries X");

  // Responses only for requests that were accepted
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

  // Reset: nothing is offered or accepted while rst_n is low, every input port is ready in
  // the first cycle after it
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                 s_axil_rvalid || s_cfg_tready || s_syn_tready || m_cor_tvalid || m_post_tvalid))
  else
    tb_pkg::fail($sformatf(
                 "cycle %0d in reset: awready %b wready %b bvalid %b arready %b rvalid %b cfg_tready %b syn_tready %b cor_tvalid %b post_tvalid %b",
                 tb_pkg::cycle,
                 s_axil_awready,
                 s_axil_wready,
                 s_axil_bvalid,
                 s_axil_arready,
                 s_axil_rvalid,
                 s_cfg_tready,
                 s_syn_tready,
                 m_cor_tvalid,
                 m_post_tvalid
                 ));

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> s_axil_awready && s_axil_wready && s_axil_arready && s_syn_tready && s_cfg_tready)
  else tb_pkg::fail("an input port is not ready in the first cycle after reset");

  // No handshake on any port while rst_n is low, spelled out per port so that a failure names it
  a_no_aw_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axil_awvalid && s_axil_awready))
  else tb_pkg::fail("AW transfer while rst_n is low");

  a_no_w_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axil_wvalid && s_axil_wready))
  else tb_pkg::fail("W transfer while rst_n is low");

  a_no_ar_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axil_arvalid && s_axil_arready))
  else tb_pkg::fail("AR transfer while rst_n is low");

  a_no_cfg_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_cfg_tvalid && s_cfg_tready))
  else tb_pkg::fail("configuration beat accepted while rst_n is low");

  a_no_syn_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_syn_tvalid && s_syn_tready))
  else tb_pkg::fail("syndrome beat accepted while rst_n is low");

  a_no_cor_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(m_cor_tvalid && m_cor_tready))
  else tb_pkg::fail("correction beat sent while rst_n is low");

  a_no_post_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(m_post_tvalid && m_post_tready))
  else tb_pkg::fail("export beat sent while rst_n is low");

  // Record of the first cycle after every reset, read by the host's access command
  logic rst_n_before;

  always_ff @(posedge clk) rst_n_before <= rst_n;

  // ERROR and IRQ_ENABLE are 0 once a reset edge has passed, so irq is low from the second
  // cycle of a reset to the first cycle after it. The first edge of the power-on reset is left
  // out because rst_n_before starts random.
  a_irq_low_after_reset_edge :
  assert property (@(posedge clk) tb_pkg::cycle > 0 && rst_n_before === 1'b0 |-> !irq)
  else tb_pkg::fail($sformatf("cycle %0d: irq high after a reset edge", tb_pkg::cycle));

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (tb_pkg::irq_check_due) begin
      tb_pkg::check(irq === tb_pkg::irq_expected, $sformatf(
                    "cycle %0d: irq %b, expected %b", tb_pkg::cycle, irq, tb_pkg::irq_expected));
      tb_pkg::irq_check_due = 0;
    end
    if (rst_n && rst_n_before === 1'b0) begin
      tb_pkg::first_cycle = tb_pkg::cycle;
      tb_pkg::first_cycle_moves = '0;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_AW] = s_axil_awvalid && s_axil_awready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_W] = s_axil_wvalid && s_axil_wready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_AR] = s_axil_arvalid && s_axil_arready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_CFG] = s_cfg_tvalid && s_cfg_tready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_SYN] = s_syn_tvalid && s_syn_tready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_COR_READY] = m_cor_tready;
      tb_pkg::first_cycle_moves[tb_pkg::FIRST_POST_READY] = m_post_tready;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
