// Exclusive ownership of a table bank between the loader and the syndromes bound to it
module cbp_formal_bank
  import cbp_pkg::*;
  import cbp_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              s_cfg_tvalid,
    input logic [AXIS_W-1:0] s_cfg_tdata,
    input logic              s_cfg_tlast,

    input logic                  s_syn_tvalid,
    input logic [    AXIS_W-1:0] s_syn_tdata,
    input logic                  s_syn_tlast,
    input logic [SYN_USER_W-1:0] s_syn_tuser,
    input logic                  m_cor_tready,

    input cbp_settings_t settings,
    input logic          swap_req,

    input logic [ MB_MAX-1:0] check_row_ready,
    input logic               check_valid,
    input logic [ ITER_W-1:0] check_iter,
    input logic [EPOCH_W-1:0] check_epoch,
    input logic [UNSAT_W-1:0] check_unsat,

    input logic        [   SLOTS-1:0][ZMAX-1:0]             post_hd,
    input logic        [   SLOTS-1:0][ZMAX-1:0][POST_W-1:0] post_post,
    input logic                                             post_w_valid,
    input logic        [  ITER_W-1:0]                       post_w_iter,
    input logic        [ EPOCH_W-1:0]                       post_w_epoch,
    input logic signed [WEIGHT_W-1:0]                       post_w_value
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;

  cbp_csr_if csr_bus ();
  cbp_load_if load_bus ();
  cbp_tbl_if tbl_bus ();
  cbp_prior_if prior_bus ();
  cbp_syn_if syn_bus ();
  cbp_cmd_if cmd_bus ();
  cbp_check_if check_bus ();
  cbp_sel_if sel_bus ();
  cbp_post_if post_bus ();
  cbp_result_if result_bus ();

  logic                  s_cfg_tready;
  logic                  s_syn_tready;
  logic                  m_cor_tvalid;
  logic [    AXIS_W-1:0] m_cor_tdata;
  logic                  m_cor_tlast;
  logic [COR_USER_W-1:0] m_cor_tuser;

  assign csr_bus.settings = settings;
  assign csr_bus.swap_req = swap_req;
  assign check_bus.row_ready = check_row_ready;
  assign check_bus.valid = check_valid;
  assign check_bus.iter = check_iter;
  assign check_bus.epoch = check_epoch;
  assign check_bus.unsat = check_unsat;
  assign post_bus.hd = post_hd;
  assign post_bus.post = post_post;
  assign post_bus.w_valid = post_w_valid;
  assign post_bus.w_iter = post_w_iter;
  assign post_bus.w_epoch = post_w_epoch;
  assign post_bus.w_value = post_w_value;

  // Prior reads are the variable-node array's, left idle here
  assign prior_bus.rd_bank = 1'b0;
  assign prior_bus.rd_slot = 1'b0;
  assign prior_bus.rd_valid = '0;
  assign prior_bus.rd_word = '0;
  assign prior_bus.rd_leg = '0;

  cbp_cfg_loader #(
      .RELAY(1'b1)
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
      .RELAY(1'b1)
  ) u_bank_mgr (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load_bus.mgr),
      .csr  (csr_bus.mgr),
      .tbl  (tbl_bus.mgr),
      .prior(prior_bus.mgr)
  );

  cbp_formal_core u_core (
      .clk(clk),
      .rst_n(rst_n),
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
      .csr_bus(csr_bus),
      .tbl_bus(tbl_bus),
      .syn_bus(syn_bus),
      .cmd_bus(cmd_bus),
      .check_bus(check_bus),
      .sel_bus(sel_bus),
      .post_bus(post_bus),
      .result_bus(result_bus)
  );

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (legal_settings(settings));
  end

  // Bank of every syndrome from its last beat to its handoff, oldest first
  logic               syn_end;
  logic               handoff;
  logic               bank_of_q  [DEPTH];
  logic [  PTR_W-1:0] head_q;
  logic [  PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [        1:0] referenced;

  assign syn_end = s_syn_tvalid && s_syn_tready && s_syn_tlast;
  assign handoff = result_bus.valid && result_bus.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (syn_end) begin
        bank_of_q[tail_q] <= tbl_bus.active_bank;
        tail_q <= tail_q + 1'b1;
      end
      if (handoff) head_q <= head_q + 1'b1;
      count_q <= count_q + COUNT_W'(syn_end) - COUNT_W'(handoff);
    end
  end

  // Entries from the head, modulo the queue depth
  always_comb begin
    logic [PTR_W-1:0] offset;
    referenced = '0;
    for (int i = 0; i < DEPTH; i++) begin
      offset = PTR_W'(i) - head_q;
      if (COUNT_W'(offset) < count_q) referenced[bank_of_q[i]] = 1'b1;
    end
  end

  // Loads, from the first accepted beat until the slot's code is final
  logic cfg_accept;
  logic in_image_q;
  logic finishing_q;
  logic load_active;
  logic load_first;
  logic active_prev_q;
  logic load_prev_q;
  // Table writes and their banks
  // A RAM write belongs to the bank in the top bit of its address, because the prior and
  // strength RAMs hold both banks. A slot commit belongs to the load bank.
  logic [3:0] write_en;
  logic [3:0] write_bank;
  logic write_any;
  logic write_bound;
  logic write_active;

  assign cfg_accept  = s_cfg_tvalid && s_cfg_tready;
  assign load_first  = cfg_accept && !in_image_q && !finishing_q;
  assign load_active = in_image_q || finishing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_image_q <= 1'b0;
      finishing_q <= 1'b0;
      active_prev_q <= 1'b0;
      load_prev_q <= 1'b0;
    end else begin
      if (cfg_accept) begin
        in_image_q <= !s_cfg_tlast;
        if (s_cfg_tlast) finishing_q <= 1'b1;
      end
      if (load_bus.commit) finishing_q <= 1'b0;
      active_prev_q <= tbl_bus.active_bank;
      load_prev_q   <= load_active || load_first;
    end
  end

  assign write_en = {load_bus.prior_we, load_bus.str_we, load_bus.sched_we, load_bus.commit};
  assign write_bank = {
    load_bus.prior_addr[TBL_PRIOR_ADDR_W-1],
    load_bus.str_addr[TBL_STR_ADDR_W-1],
    load_bus.sched_addr[TBL_SCHED_ADDR_W-1],
    load_bus.load_bank
  };
  assign write_any = |write_en;

  always_comb begin
    write_bound  = 1'b0;
    write_active = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (write_en[i] && referenced[write_bank[i]]) write_bound = 1'b1;
      if (write_en[i] && write_bank[i] == tbl_bus.active_bank) write_active = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count_q <= COUNT_W'(DEPTH - 1));
      // No table write into a bank that a syndrome is bound to, and no first beat while one is
      assert (!write_bound);
      if (load_first) assert (!referenced[!tbl_bus.active_bank]);
      // Loads go to the inactive bank, and the active bank stays put during a load
      assert (!write_active);
      // Every write address carries the load bank
      if (write_any) assert ((write_en & (write_bank ^ {4{load_bus.load_bank}})) == '0);
      if (started_q && load_prev_q) assert (tbl_bus.active_bank == active_prev_q);
    end
  end

  // Helper invariants for the induction
  logic       decode_holds;
  logic       ingress_holds;
  logic [1:0] loader_state;
  logic [2:0] ctrl_state;
  logic       loading;

  assign decode_holds = u_core.u_relay_sel.busy_q;
  assign ingress_holds = u_core.u_ingress.full_q;
  assign loader_state = u_cfg_loader.state;
  assign loading = u_cfg_loader.loading;
  assign ctrl_state = u_core.u_iter_ctrl.state_q;

  always_comb begin
    if (rst_n && started_q) begin
      // Bound syndromes sit in the selector and controller, then in the ingress
      assert (count_q == COUNT_W'(decode_holds) + COUNT_W'(ingress_holds));
      assert (tail_q == head_q + PTR_W'(count_q));
      assert (u_core.u_iter_ctrl.busy_q == decode_holds);
      // Controller states 0 idle, 1 direct, 2 run, 3 cut before the opening pass, 4 done
      assert (ctrl_state <= 3'd4);
      assert ((ctrl_state != 3'd0) == decode_holds);
      if (u_core.u_relay_sel.result_valid_q || u_core.u_relay_sel.counting_q) begin
        assert (decode_holds);
      end
      if (ctrl_state == 3'd2 || ctrl_state == 3'd3) begin
        assert (!u_core.u_relay_sel.result_valid_q && !u_core.u_relay_sel.counting_q);
      end
      if (ctrl_state == 3'd1) assert (u_core.u_relay_sel.result_valid_q);
      if (ctrl_state == 3'd4) begin
        assert (u_core.u_relay_sel.result_valid_q || u_core.u_relay_sel.counting_q);
      end
      if (u_core.u_relay_sel.counting_q) begin
        assert (u_core.u_relay_sel.since_stop_q <= 4'(D_FIN - L_CHK - 1));
        assert (!u_core.u_relay_sel.result_valid_q);
      end
      if (decode_holds) assert (bank_of_q[head_q] == u_core.u_iter_ctrl.ctx_q.bank);
      if (ingress_holds) begin
        assert (bank_of_q[head_q+PTR_W'(decode_holds)] == u_core.u_ingress.job_q.bank);
      end
      // Loader states 0 idle, 1 receiving, 2 finishing
      assert (loader_state <= 2'd2);
      assert (in_image_q == (loader_state == 2'd1));
      assert (finishing_q == (loader_state == 2'd2));
      assert (loading == load_active);
      if (finishing_q) assert (u_cfg_loader.finish_step <= 2'd2);
      if (loading) begin
        assert (load_bus.load_bank != tbl_bus.active_bank);
        assert (!referenced[load_bus.load_bank]);
      end
      if (u_cfg_loader.beat_valid || u_cfg_loader.prior_ready || u_cfg_loader.str_ready
          || u_cfg_loader.builder_busy) begin
        assert (loading);
      end
    end
  end

endmodule
