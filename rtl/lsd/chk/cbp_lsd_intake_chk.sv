// Assertions on the correction intake, bound into cbp_lsd_intake. The checker frames s_cor on
// its own, keeps the arrival cycle, seq, bank and deadline of every entry, and checks dispatch
// order and timing, the engine handshake and the queue bookkeeping against them.
module cbp_lsd_intake_chk
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic [    AXIS_W-1:0] s_cor_tdata,
    input logic                  s_cor_tlast,
    input logic [COR_USER_W-1:0] s_cor_tuser,
    input logic                  s_post_tvalid,
    input logic                  s_post_tready,

    input logic [   BUDGET_W-1:0] post_budget,
    input logic                   cor_cut,
    input logic [COR_COUNT_W-1:0] cor_count,
    input logic [      BANKS-1:0] bank_busy,

    input logic                   status_valid,
    input logic [COR_INDEX_W-1:0] status_entry,

    input logic                       dispatch_valid,
    input logic                       dispatch_ready,
    input logic     [COR_INDEX_W-1:0] dispatch_index,
    input logic     [      SEQ_W-1:0] dispatch_seq,
    input logic                       dispatch_job,
    input outcome_e                   dispatch_outcome,
    input logic                       leave,
    input logic     [COR_INDEX_W-1:0] leave_index,

    input logic                   job_valid,
    input logic                   job_ready,
    input logic [COR_INDEX_W-1:0] job_index,
    input logic [      SEQ_W-1:0] job_seq,
    input logic                   job_has_export,
    input logic [      BUF_W-1:0] job_export_buf,
    input logic                   job_deadline,
    input logic                   job_done,

    input logic [EXPORT_BUFS-1:0]            buf_complete,
    input logic [EXPORT_BUFS-1:0][SEQ_W-1:0] buf_seq,

    input logic syn_free
);

  localparam int unsigned TIME_BITS = 32;
  localparam logic [COR_INDEX_W-1:0] INDEX_LAST = COR_INDEX_W'(COR_QUEUE - 1);

  typedef logic [TIME_BITS-1:0] time_t;

  function automatic logic [COR_INDEX_W-1:0] next_index(input logic [COR_INDEX_W-1:0] index);
    return (index == INDEX_LAST) ? '0 : index + 1'b1;
  endfunction

  // Reference framer
  logic                               in_packet_q;
  logic                               discard_q;
  logic                               flags_bad_q;
  logic  [      COL_W-1:0]            beats_q;
  logic  [      SEQ_W-1:0]            seq_q;

  // Reference queue
  time_t                              now_q;
  logic  [COR_COUNT_W-1:0]            held_q;
  logic  [COR_INDEX_W-1:0]            tail_q;
  logic  [COR_INDEX_W-1:0]            head_q;
  logic  [COR_INDEX_W-1:0]            next_q;
  logic  [COR_COUNT_W-1:0]            sent_q;
  time_t                              last_dispatch_q;
  time_t [  COR_QUEUE-1:0]            arrival_q;
  time_t [  COR_QUEUE-1:0]            deadline_q;
  logic  [  COR_QUEUE-1:0][SEQ_W-1:0] entry_seq_q;
  logic  [  COR_QUEUE-1:0]            entry_bank_q;
  logic  [  COR_QUEUE-1:0]            entry_held_q;

  // Engine
  logic                               engine_q;
  time_t                              engine_deadline_q;
  logic                               engine_pulsed_q;
  logic                               engine_export_q;
  logic  [      BUF_W-1:0]            engine_buf_q;
  logic  [      SEQ_W-1:0]            engine_seq_q;

  logic                               accept;
  logic  [      SEQ_W-1:0]            beat_seq;
  logic                               start;
  logic                               discarding;
  logic                               no_room;
  logic  [      COL_W-1:0]            beat;
  logic                               at_status;
  logic                               flags_bad;
  logic                               good;
  logic                               cut;
  logic                               open_entry;
  logic                               dispatched;
  logic                               job_start;
  time_t                              earliest;
  logic  [      BANKS-1:0]            busy_expected;

  assign accept = rst_n && s_cor_tvalid && s_cor_tready;
  assign beat_seq = s_cor_tuser[SEQ_W-1:0];
  assign start = !in_packet_q || beat_seq != seq_q;
  assign discarding = discard_q && !start;
  assign no_room = start && held_q == COR_COUNT_W'(COR_QUEUE);
  assign beat = start ? '0 : beats_q;
  assign at_status = (beat == COL_W'(COR_BEATS - 1));
  assign flags_bad = (!start && flags_bad_q) || (s_cor_tuser[USER_STATUS] != at_status);
  assign good = accept && !discarding && !no_room && at_status && s_cor_tlast && !flags_bad;
  assign cut = accept && ((in_packet_q && !discard_q && beat_seq != seq_q)
      || (!discarding && (no_room || (at_status ? !good : s_cor_tlast))));
  assign open_entry = in_packet_q && !discard_q;

  assign dispatched = dispatch_valid && dispatch_ready;
  assign job_start = job_valid && job_ready;
  assign earliest = (arrival_q[next_q] + 2 > last_dispatch_q + 1) ? arrival_q[next_q] + 2
      : last_dispatch_q + 1;

  always_comb begin
    busy_expected = '0;
    for (int i = 0; i < COR_QUEUE; i++) begin
      if (entry_held_q[i]) busy_expected[entry_bank_q[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      flags_bad_q <= 1'b0;
      beats_q <= '0;
      now_q <= '0;
      held_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      next_q <= '0;
      sent_q <= '0;
      last_dispatch_q <= '0;
      entry_held_q <= '0;
      engine_q <= 1'b0;
      engine_pulsed_q <= 1'b0;
      engine_export_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      if (accept) begin
        in_packet_q <= !s_cor_tlast;
        if (start) seq_q <= beat_seq;
        if (discarding) begin
          discard_q <= !s_cor_tlast;
        end else begin
          discard_q   <= !s_cor_tlast && (no_room || at_status);
          beats_q     <= beat + 1'b1;
          flags_bad_q <= flags_bad;
        end
      end
      if (good) begin
        tail_q <= next_index(tail_q);
        arrival_q[tail_q] <= now_q;
        deadline_q[tail_q] <= now_q + time_t'(post_budget);
        entry_seq_q[tail_q] <= seq_q;
        entry_bank_q[tail_q] <= s_cor_tdata[ST_BANK];
        entry_held_q[tail_q] <= 1'b1;
      end
      if (leave) begin
        head_q <= next_index(head_q);
        entry_held_q[head_q] <= 1'b0;
      end
      held_q <= held_q + COR_COUNT_W'(good) - COR_COUNT_W'(leave);
      sent_q <= sent_q + COR_COUNT_W'(dispatched) - COR_COUNT_W'(leave);
      if (dispatched) begin
        next_q <= next_index(next_q);
        last_dispatch_q <= now_q;
      end
      if (job_start) begin
        engine_q <= 1'b1;
        engine_deadline_q <= deadline_q[next_q];
        engine_pulsed_q <= 1'b0;
        engine_export_q <= job_has_export;
        engine_buf_q <= job_export_buf;
        engine_seq_q <= job_seq;
      end else begin
        if (job_done) engine_q <= 1'b0;
        if (job_deadline) engine_pulsed_q <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Stream rules
  a_cor_ready :
  assert property (s_cor_tready == rst_n);
  a_post_ready_low_in_reset :
  assert property (!rst_n |-> !s_post_tready);

  // Framing
  a_status_beat :
  assert property (disable iff (!rst_n) status_valid == good);
  a_status_entry :
  assert property (disable iff (!rst_n) status_valid |-> status_entry == tail_q);
  a_cut :
  assert property (disable iff (!rst_n) cor_cut == cut);

  // Occupancy and hold-off
  a_count :
  assert property (disable iff (!rst_n) cor_count == held_q + COR_COUNT_W'(open_entry));
  a_leave_in_order :
  assert property (disable iff (!rst_n) leave |-> sent_q != '0 && leave_index == head_q);
  a_bank_busy :
  assert property (disable iff (!rst_n) bank_busy == busy_expected);
  a_syn_free_on_leave :
  assert property (disable iff (!rst_n) syn_free |-> leave);

  // Dispatch order and timing
  a_dispatch_order :
  assert property (disable iff (!rst_n) dispatched |-> dispatch_index == next_q
                   && dispatch_seq == entry_seq_q[next_q] && next_q != tail_q);
  a_dispatch_not_before :
  assert property (disable iff (!rst_n) dispatched |-> now_q >= earliest);
  a_pass_at_once :
  assert property (disable iff (!rst_n) dispatched && !dispatch_job
                   && dispatch_outcome != OUT_DEADLINE
                   |-> now_q == earliest);
  a_deadline_at_once :
  assert property (disable iff (!rst_n) dispatched && dispatch_outcome == OUT_DEADLINE |->
                   now_q == ((deadline_q[next_q] > earliest) ? deadline_q[next_q] : earliest));
  a_job_before_deadline :
  assert property (disable iff (!rst_n) dispatched && dispatch_job |-> now_q < deadline_q[next_q]);

  // Engine handshake
  a_job_with_dispatch :
  assert property (disable iff (!rst_n) (dispatched && dispatch_job) == job_start);
  a_job_fields :
  assert property (disable iff (!rst_n) job_valid |-> job_index == next_q
                   && job_seq == entry_seq_q[next_q]);
  a_job_export :
  assert property (disable iff (!rst_n) job_valid && job_has_export |-> buf_complete[job_export_buf]
                   && buf_seq[job_export_buf] == job_seq);
  a_job_engine_idle :
  assert property (disable iff (!rst_n) job_start |-> !engine_q || job_done);
  a_deadline_pulse :
  assert property (disable iff (!rst_n) job_deadline == (engine_q && !engine_pulsed_q
                   && now_q == engine_deadline_q));
  a_job_keeps_export :
  assert property (disable iff (!rst_n) engine_q && engine_export_q |->
                   buf_complete[engine_buf_q] && buf_seq[engine_buf_q] == engine_seq_q);

  // Antecedents
  a_post_ready_low_in_reset_antecedent :
  cover property (!rst_n);
  a_status_entry_antecedent :
  cover property (disable iff (!rst_n) status_valid);
  a_cut_antecedent :
  cover property (disable iff (!rst_n) cut);
  a_leave_in_order_antecedent :
  cover property (disable iff (!rst_n) leave);
  a_syn_free_on_leave_antecedent :
  cover property (disable iff (!rst_n) syn_free);
  a_dispatch_order_antecedent :
  cover property (disable iff (!rst_n) dispatched);
  a_pass_at_once_antecedent :
  cover property (disable iff (!rst_n) dispatched && !dispatch_job
                  && dispatch_outcome != OUT_DEADLINE);
  a_deadline_at_once_antecedent :
  cover property (disable iff (!rst_n) dispatched && dispatch_outcome == OUT_DEADLINE);
  a_job_before_deadline_antecedent :
  cover property (disable iff (!rst_n) dispatched && dispatch_job);
  a_job_export_antecedent :
  cover property (disable iff (!rst_n) job_valid && job_has_export);
  a_job_engine_idle_antecedent :
  cover property (disable iff (!rst_n) job_start);
  a_deadline_pulse_antecedent :
  cover property (disable iff (!rst_n) job_deadline);
  a_job_keeps_export_antecedent :
  cover property (disable iff (!rst_n) engine_q && engine_export_q);
  a_dispatch_not_before_antecedent :
  cover property (disable iff (!rst_n) dispatched);
  a_job_fields_antecedent :
  cover property (disable iff (!rst_n) job_valid);

  // Only the status beat's BANK is read from the data
  logic unused_data;
  assign unused_data = ^{s_cor_tdata[AXIS_W-1:ST_BANK+1], s_cor_tdata[ST_BANK-1:0], s_post_tvalid};

endmodule
