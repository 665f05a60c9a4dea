// Order and completeness of corrections, with the datapath and the tables left free
module cbp_formal_order
  import cbp_pkg::*;
  import cbp_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  s_syn_tvalid,
    input logic [    AXIS_W-1:0] s_syn_tdata,
    input logic                  s_syn_tlast,
    input logic [SYN_USER_W-1:0] s_syn_tuser,
    input logic                  m_cor_tready,

    input cbp_settings_t            settings,
    input logic                     active_bank,
    input logic          [1:0][1:0] slot_valid,
    input cbp_code_t     [1:0][1:0] code,
    input cbp_colmap_t   [1:0][1:0] colmap,
    input cbp_beat_t                sched_beat,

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
  localparam int unsigned BEAT_COUNT_W = 5;

  cbp_csr_if csr_bus ();
  cbp_tbl_if tbl_bus ();
  cbp_syn_if syn_bus ();
  cbp_cmd_if cmd_bus ();
  cbp_check_if check_bus ();
  cbp_sel_if sel_bus ();
  cbp_post_if post_bus ();
  cbp_result_if result_bus ();

  logic                  s_syn_tready;
  logic                  m_cor_tvalid;
  logic [    AXIS_W-1:0] m_cor_tdata;
  logic                  m_cor_tlast;
  logic [COR_USER_W-1:0] m_cor_tuser;

  // Free tables, settings and datapath
  assign csr_bus.settings = settings;
  assign csr_bus.swap_req = 1'b0;
  assign tbl_bus.active_bank = active_bank;
  assign tbl_bus.slot_valid = slot_valid;
  assign tbl_bus.code = code;
  assign tbl_bus.colmap = colmap;
  assign tbl_bus.sched_beat = sched_beat;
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

  // Reset in the first cycle, and anywhere later
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (legal_settings(settings));
    // Two sequence values are enough to expose a lost, repeated or reordered correction
    assume (s_syn_tuser[SEQ_W-1:1] == '0);
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < 2; s++) begin
        if (slot_valid[b][s]) assume (legal_code(code[b][s]));
      end
    end
  end

  // Expected sequence numbers, in acceptance order
  logic                    syn_accept;
  logic                    syn_end;
  logic                    cor_accept;
  logic                    cor_end;
  logic                    in_packet_q;
  logic [       SEQ_W-1:0] first_seq_q;
  logic [       SEQ_W-1:0] packet_seq;
  logic [       SEQ_W-1:0] expected_q  [DEPTH];
  logic [       PTR_W-1:0] head_q;
  logic [       PTR_W-1:0] tail_q;
  logic [     COUNT_W-1:0] count_q;
  logic [BEAT_COUNT_W-1:0] beat_q;

  assign syn_accept = s_syn_tvalid && s_syn_tready;
  assign syn_end = syn_accept && s_syn_tlast;
  assign cor_accept = m_cor_tvalid && m_cor_tready;
  assign cor_end = cor_accept && m_cor_tlast;
  assign packet_seq = in_packet_q ? first_seq_q : s_syn_tuser[SEQ_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      first_seq_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      beat_q <= '0;
    end else begin
      if (syn_accept) begin
        in_packet_q <= !s_syn_tlast;
        if (!in_packet_q) first_seq_q <= s_syn_tuser[SEQ_W-1:0];
      end
      if (syn_end) begin
        expected_q[tail_q] <= packet_seq;
        tail_q <= tail_q + 1'b1;
      end
      if (cor_end) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(syn_end) - COUNT_W'(cor_end);
      if (cor_accept) begin
        beat_q <= cor_end ? '0 : beat_q + 1'b1;
      end
    end
  end

  // Every correction beat belongs to the oldest syndrome without one, and the status beat is
  // the 25th
  always_comb begin
    if (rst_n && m_cor_tvalid) begin
      assert (count_q != '0);
      assert (m_cor_tuser[SEQ_W-1:0] == expected_q[head_q]);
      assert (m_cor_tlast == (beat_q == BEAT_COUNT_W'(COR_BEATS)));
      assert (m_cor_tuser[SEQ_W] == m_cor_tlast);
      if (m_cor_tlast) assert (m_cor_tdata[ST_SEQ_LSB+:SEQ_W] == expected_q[head_q]);
    end
    if (rst_n) assert (count_q <= COUNT_W'(DEPTH - 1));
  end

  // Helper invariants for the induction: where each outstanding syndrome sits, oldest first
  // (egress, then selector and controller, then ingress)
  logic             egress_holds;
  logic             decode_holds;
  logic             ingress_holds;
  logic [      2:0] ctrl_state;
  logic [PTR_W-1:0] decode_slot;
  logic [PTR_W-1:0] ingress_slot;

  assign egress_holds = u_core.u_egress.cor_valid_q;
  assign decode_holds = u_core.u_relay_sel.busy_q;
  assign ingress_holds = u_core.u_ingress.full_q;
  assign ctrl_state = u_core.u_iter_ctrl.state_q;
  assign decode_slot = head_q + PTR_W'(egress_holds);
  assign ingress_slot = decode_slot + PTR_W'(decode_holds);

  always_comb begin
    if (rst_n && started_q) begin
      assert (count_q == COUNT_W'(egress_holds) + COUNT_W'(decode_holds) + COUNT_W'(ingress_holds));
      assert (tail_q == head_q + PTR_W'(count_q));
      if (egress_holds) assert (u_core.u_egress.result_q.seq == expected_q[head_q]);
      if (decode_holds) assert (u_core.u_relay_sel.info_q.seq == expected_q[decode_slot]);
      if (ingress_holds) assert (u_core.u_ingress.job_q.seq == expected_q[ingress_slot]);
      assert (u_core.u_ingress.beat_q <= 4'(SYN_BEATS));
      assert (in_packet_q == (u_core.u_ingress.beat_q != '0));
      if (in_packet_q) assert (first_seq_q == u_core.u_ingress.first_user_q[SEQ_W-1:0]);
      assert (beat_q == (egress_holds ? BEAT_COUNT_W'(u_core.u_egress.beat_q) : '0));
      assert (u_core.u_egress.status_q == (egress_holds && beat_q == BEAT_COUNT_W'(COR_BEATS)));
      assert (u_core.u_egress.beat_q <= 5'(COR_BEATS));
      // Controller states 0 idle, 1 direct, 2 run, 3 cut before the opening pass, 4 done
      assert (ctrl_state <= 3'd4);
      assert ((ctrl_state != 3'd0) == decode_holds);
      assert (u_core.u_iter_ctrl.busy_q == decode_holds);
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
    end
  end

endmodule
