// Top-level testbench of cbp_top, run on one case folder given by +case=<folder>
module tb_top #(
    parameter bit RELAY = 1'b1,
    parameter bit POSTERIOR_EXPORT = 1'b1
);
  import cbp_pkg::*;

  localparam int unsigned DRAIN_CYCLES = 200;

  logic                     clk;
  logic                     rst_n;

  logic                     s_axil_awvalid;
  logic                     s_axil_awready;
  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [              2:0] s_axil_awprot;
  logic                     s_axil_wvalid;
  logic                     s_axil_wready;
  logic [  AXIL_DATA_W-1:0] s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  logic                     s_axil_bvalid;
  logic                     s_axil_bready;
  logic [              1:0] s_axil_bresp;
  logic                     s_axil_arvalid;
  logic                     s_axil_arready;
  logic [  AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [              2:0] s_axil_arprot;
  logic                     s_axil_rvalid;
  logic                     s_axil_rready;
  logic [  AXIL_DATA_W-1:0] s_axil_rdata;
  logic [              1:0] s_axil_rresp;
  logic                     irq;

  logic                     s_cfg_tvalid;
  logic                     s_cfg_tready;
  logic [       AXIS_W-1:0] s_cfg_tdata;
  logic                     s_cfg_tlast;

  logic                     s_syn_tvalid;
  logic                     s_syn_tready;
  logic [       AXIS_W-1:0] s_syn_tdata;
  logic                     s_syn_tlast;
  logic [   SYN_USER_W-1:0] s_syn_tuser;

  logic                     m_cor_tvalid;
  logic                     m_cor_tready;
  logic [       AXIS_W-1:0] m_cor_tdata;
  logic                     m_cor_tlast;
  logic [   COR_USER_W-1:0] m_cor_tuser;

  logic                     m_post_tvalid;
  logic                     m_post_tready;
  logic [       AXIS_W-1:0] m_post_tdata;
  logic                     m_post_tlast;
  logic [   EXP_USER_W-1:0] m_post_tuser;

  tb_clock_reset u_clock_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbp_top #(
      .RELAY(RELAY),
      .POSTERIOR_EXPORT(POSTERIOR_EXPORT)
  ) dut (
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
      .s_cfg_tvalid(s_cfg_tvalid),
      .s_cfg_tready(s_cfg_tready),
      .s_cfg_tdata(s_cfg_tdata),
      .s_cfg_tlast(s_cfg_tlast),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata(s_syn_tdata),
      .s_syn_tlast(s_syn_tlast),
      .s_syn_tuser(s_syn_tuser),
      .m_cor_tvalid(m_cor_tvalid),
      .m_cor_tready(m_cor_tready),
      .m_cor_tdata(m_cor_tdata),
      .m_cor_tlast(m_cor_tlast),
      .m_cor_tuser(m_cor_tuser),
      .m_post_tvalid(m_post_tvalid),
      .m_post_tready(m_post_tready),
      .m_post_tdata(m_post_tdata),
      .m_post_tlast(m_post_tlast),
      .m_post_tuser(m_post_tuser)
  );

  tb_host u_host (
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
      .s_cfg_tvalid(s_cfg_tvalid),
      .s_cfg_tready(s_cfg_tready),
      .s_cfg_tdata(s_cfg_tdata),
      .s_cfg_tlast(s_cfg_tlast)
  );

  tb_readout u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata(s_syn_tdata),
      .s_syn_tlast(s_syn_tlast),
      .s_syn_tuser(s_syn_tuser),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready)
  );

  tb_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .m_cor_tvalid(m_cor_tvalid),
      .m_cor_tready(m_cor_tready),
      .m_cor_tdata(m_cor_tdata),
      .m_cor_tlast(m_cor_tlast),
      .m_cor_tuser(m_cor_tuser)
  );

  tb_export_sink u_export_sink (
      .clk(clk),
      .rst_n(rst_n),
      .m_post_tvalid(m_post_tvalid),
      .m_post_tready(m_post_tready),
      .m_post_tdata(m_post_tdata),
      .m_post_tlast(m_post_tlast),
      .m_post_tuser(m_post_tuser)
  );

  tb_trace_mon u_trace_mon (
      .clk(clk),
      .rst_n(rst_n),
      .fin_valid(dut.trace_bus.fin_valid),
      .fin_col(dut.trace_bus.fin_col),
      .fin_iter(dut.trace_bus.fin_iter),
      .fin_hd(dut.trace_bus.fin_hd),
      .dec_start(dut.trace_bus.dec_start),
      .dec_seq(dut.trace_bus.dec_seq),
      .pass_start(dut.trace_bus.pass_start),
      .pass_kind(dut.trace_bus.pass_kind),
      .pass_iter(dut.trace_bus.pass_iter),
      .dec_stop(dut.trace_bus.dec_stop)
  );

  tb_port_chk u_port_chk (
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
      .s_cfg_tvalid(s_cfg_tvalid),
      .s_cfg_tready(s_cfg_tready),
      .s_cfg_tdata(s_cfg_tdata),
      .s_cfg_tlast(s_cfg_tlast),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata(s_syn_tdata),
      .s_syn_tlast(s_syn_tlast),
      .s_syn_tuser(s_syn_tuser),
      .m_cor_tvalid(m_cor_tvalid),
      .m_cor_tready(m_cor_tready),
      .m_cor_tdata(m_cor_tdata),
      .m_cor_tlast(m_cor_tlast),
      .m_cor_tuser(m_cor_tuser),
      .m_post_tvalid(m_post_tvalid),
      .m_post_tready(m_post_tready),
      .m_post_tdata(m_post_tdata),
      .m_post_tlast(m_post_tlast),
      .m_post_tuser(m_post_tuser)
  );

  // Result line and exit status
  task automatic finish_test(input string reason);
    if (reason != "") tb_pkg::fail(reason);
    if (tb_pkg::checks == 0) tb_pkg::fail("nothing was checked");
    $display("%s: longest latency %0d cycles", tb_pkg::case_name, tb_pkg::max_latency);
    if (tb_pkg::converged_latency.size() > 0) begin
      tb_pkg::converged_latency.sort();
      $display("%s: median converged latency %0.1f cycles over %0d corrections%s",
               tb_pkg::case_name, tb_pkg::median(tb_pkg::converged_latency),
               tb_pkg::converged_latency.size(), (tb_pkg::tc != null && tb_pkg::tc.median_max > 0)
               ? $sformatf(", limit %0d", tb_pkg::tc.median_max) : "");
    end

    // Median latency target
    if (tb_pkg::tc != null && tb_pkg::tc.median_max > 0) begin
      if (tb_pkg::converged_latency.size() == 0) begin
        tb_pkg::fail("no converged correction, so the median latency cannot be checked");
      end else begin
        tb_pkg::check(tb_pkg::median(tb_pkg::converged_latency) <= real'(tb_pkg::tc.median_max),
                      $sformatf("median converged latency %0.1f cycles, above the limit of %0d",
                                tb_pkg::median(tb_pkg::converged_latency),
                                tb_pkg::tc.median_max));
      end
    end

    if (tb_pkg::errors == 0 && tb_pkg::tc.ok) begin
      $display("%s: PASS %0d checks", tb_pkg::case_name, tb_pkg::checks);
      $finish;
    end else begin
      $display("%s: FAIL %0d errors in %0d checks, first: %s", tb_pkg::case_name, tb_pkg::errors,
               tb_pkg::checks, tb_pkg::first_error);
      $fatal(1, "test failed");
    end
  endtask

  // Case folder
  initial begin
    string folder;
    if (!$value$plusargs("case=%s", folder)) begin
      $display("tb_top: FAIL no +case=<folder> given");
      $fatal(1, "no case");
    end
    tb_pkg::tc = new(folder);
    tb_pkg::case_name = tb_pkg::tc.name;
    tb_pkg::tc.read_all();
    if (!tb_pkg::tc.ok) finish_test("case folder incomplete");
  end

  // Watchdog
  always @(posedge clk) begin
    if (tb_pkg::tc != null && tb_pkg::cycle >= tb_pkg::tc.max_cycles) begin
      finish_test($sformatf(
                  "watchdog: %0d cycles, %0d of %0d corrections, %0d of %0d exports",
                  tb_pkg::cycle,
                  tb_pkg::corrections_received,
                  tb_pkg::tc.expected.size(),
                  tb_pkg::exports_received,
                  tb_pkg::tc.exports.size()
                  ));
    end
  end

  // End of test: the script has run and every expected output has arrived, then a drain
  // period catches anything extra
  initial begin
    wait (tb_pkg::host_done);
    while (tb_pkg::corrections_received < tb_pkg::tc.expected.size() || !tb_pkg::exports_complete())
    @(negedge clk);
    repeat (DRAIN_CYCLES) @(negedge clk);

    tb_pkg::check(tb_pkg::corrections_received == tb_pkg::tc.expected.size(), $sformatf(
                  "%0d corrections received, %0d expected",
                  tb_pkg::corrections_received,
                  tb_pkg::tc.expected.size()
                  ));
    tb_pkg::check_exports();
    tb_pkg::check(tb_pkg::syndrome_log.size() == 0, $sformatf(
                  "%0d accepted syndromes got no correction", tb_pkg::syndrome_log.size()));
    tb_pkg::check(tb_pkg::traffic_start >= 0 || tb_pkg::tc.syndromes.size() == 0,
                  "host.txt never started the traffic");
    finish_test("");
  end

endmodule
