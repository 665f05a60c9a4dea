// Assertions on the correction egress and the posterior export, bound into cbp_egress
module cbp_egress_chk
  import cbp_pkg::*;
#(
    parameter bit POSTERIOR_EXPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                  m_cor_tvalid,
    input logic                  m_cor_tready,
    input logic [    AXIS_W-1:0] m_cor_tdata,
    input logic                  m_cor_tlast,
    input logic [COR_USER_W-1:0] m_cor_tuser,

    input logic                  m_post_tvalid,
    input logic                  m_post_tready,
    input logic [    AXIS_W-1:0] m_post_tdata,
    input logic                  m_post_tlast,
    input logic [EXP_USER_W-1:0] m_post_tuser,

    input logic                    result_valid,
    input logic                    result_ready,
    input cbp_result_t             result_result,
    input logic        [AGE_W-1:0] result_age,
    input logic        [AGE_W-1:0] held_age,

    input logic exp_free,
    input logic exp_wr_valid,
    input logic exp_commit,

    input logic ev_correction,
    input logic ev_converged,
    input logic ev_rejected,
    input logic ev_late,
    input logic ev_export_skip
);

  localparam int unsigned COR_COUNT_W = $clog2(COR_BEATS + 1);
  localparam int unsigned EXP_COUNT_W = $clog2(EXP_BEATS);

  logic                       handoff;
  logic                       cor_accept;
  logic                       cor_stall;
  logic                       status_accept;
  logic [AXIS_W+COR_USER_W:0] cor_beat;
  logic                       cor_open_q;
  logic [    COR_COUNT_W-1:0] cor_beats_q;
  logic                       cor_last_expected;
  logic                       result_stall;
  logic [          AGE_W-1:0] result_age_next;
  logic [          AGE_W-1:0] held_age_next;
  logic                       events_ok;
  logic                       status_expected;
  logic [          SEQ_W-1:0] held_seq_q;
  logic                       held_converged_q;
  logic                       held_rejected_q;
  logic [          AGE_W-1:0] held_budget_q;
  logic                       skip_pending_q;

  assign handoff = result_valid & result_ready;
  assign cor_accept = m_cor_tvalid & m_cor_tready;
  assign cor_stall = m_cor_tvalid & ~m_cor_tready;
  assign status_accept = cor_accept & m_cor_tlast;
  assign cor_beat = {m_cor_tdata, m_cor_tuser, m_cor_tlast};
  assign cor_last_expected = (cor_beats_q == COR_COUNT_W'(COR_BEATS));
  assign result_stall = result_valid & ~result_ready;
  assign result_age_next = age_inc(result_age);
  assign held_age_next = age_inc(held_age);
  assign status_expected = cor_accept && cor_last_expected;
  assign events_ok = (ev_correction == status_expected) &&
      (ev_converged == (status_expected && held_converged_q)) &&
      (ev_rejected == (status_expected && held_rejected_q)) &&
      (ev_late == (status_expected && held_age > held_budget_q));

  // Result as handed over, and its skip event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_seq_q       <= '0;
      held_converged_q <= 1'b0;
      held_rejected_q  <= 1'b0;
      held_budget_q    <= '0;
      skip_pending_q   <= 1'b0;
    end else if (handoff) begin
      held_seq_q       <= result_result.seq;
      held_converged_q <= result_result.converged;
      held_rejected_q  <= result_result.rejected;
      held_budget_q    <= result_result.budget;
      skip_pending_q   <= ev_export_skip;
    end
  end

  // Beat bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cor_open_q  <= 1'b0;
      cor_beats_q <= '0;
    end else if (handoff) begin
      cor_open_q  <= 1'b1;
      cor_beats_q <= '0;
    end else if (status_accept) begin
      cor_open_q  <= 1'b0;
      cor_beats_q <= '0;
    end else if (cor_accept) begin
      cor_beats_q <= cor_beats_q + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_cor_tvalid && !m_post_tvalid && !result_ready)
  else $error("valid or ready output high in reset");

  // Correction stream AXI4-Stream rules
  cor_valid_held :
  assert property (cor_stall |=> m_cor_tvalid)
  else $error("m_cor_tvalid dropped before tready");

  cor_payload_stable :
  assert property (cor_stall |=> $stable(cor_beat))
  else $error("correction beat changed while waiting for tready");

  // One correction of 25 beats per handoff
  one_correction_per_handoff :
  assert property (handoff |-> !cor_open_q || status_accept)
  else $error("result taken while a correction is still held");

  cor_valid_when_open :
  assert property (m_cor_tvalid == cor_open_q)
  else $error("m_cor_tvalid without a held correction, or a correction not offered");

  cor_last_on_status :
  assert property (m_cor_tvalid |-> m_cor_tlast == cor_last_expected)
  else $error("tlast not exactly on the twenty-fifth beat");

  cor_status_user :
  assert property (m_cor_tvalid |-> m_cor_tuser[COR_USER_W-1] == cor_last_expected)
  else $error("status flag in tuser off the status beat");

  cor_status_seq :
  assert property (m_cor_tvalid |-> m_cor_tuser[SEQ_W-1:0] == held_seq_q
      && (!cor_last_expected || m_cor_tdata[ST_SEQ_LSB+:SEQ_W] == held_seq_q))
  else $error("sequence number in tuser or the status beat differs from the result taken");

  // Upstream result handshake
  result_held :
  assert property (result_stall |=> result_valid && $stable(result_result))
  else $error("result changed or dropped while waiting for the egress");

  result_age_counts :
  assert property (result_stall |=> result_age == $past(result_age_next))
  else $error("age of a waiting result did not count by one");

  // Saturating age
  age_counts :
  assert property (m_cor_tvalid && !handoff |=> held_age == $past(held_age_next))
  else $error("held age did not count by one");

  age_after_handoff :
  assert property (handoff |=> held_age == $past(result_age_next))
  else $error("held age did not continue from the handed-over age");

  // Events
  correction_events :
  assert property (events_ok)
  else $error("correction events differ from the status beat of the result taken");

  skip_event :
  assert property ((!ev_export_skip || handoff) &&
      (!status_expected || m_cor_tdata[ST_EXPORT_SKIPPED] == skip_pending_q))
  else $error("export skip event outside a handoff or not matching the status beat");

  // Antecedents
  reset_quiet_armed :
  cover property (disable iff (1'b0) !rst_n);
  cor_valid_held_armed :
  cover property (cor_stall);
  cor_payload_stable_armed :
  cover property (cor_stall);
  one_correction_per_handoff_armed :
  cover property (handoff);
  cor_last_on_status_armed :
  cover property (m_cor_tvalid);
  cor_status_user_armed :
  cover property (m_cor_tvalid);
  cor_status_seq_armed :
  cover property (m_cor_tvalid);
  result_held_armed :
  cover property (result_stall);
  result_age_counts_armed :
  cover property (result_stall);
  age_counts_armed :
  cover property (m_cor_tvalid && !handoff);
  age_after_handoff_armed :
  cover property (handoff);

  if (POSTERIOR_EXPORT) begin : g_export
    logic                       post_accept;
    logic                       post_stall;
    logic [AXIS_W+EXP_USER_W:0] post_beat;
    logic                       post_open_q;
    logic [    EXP_COUNT_W-1:0] post_beats_q;
    logic                       post_last_expected;
    logic                       post_continues;
    logic                       copy;

    assign post_accept = m_post_tvalid & m_post_tready;
    assign post_stall = m_post_tvalid & ~m_post_tready;
    assign post_beat = {m_post_tdata, m_post_tuser, m_post_tlast};
    assign post_last_expected = (post_beats_q == EXP_COUNT_W'(EXP_BEATS - 1));
    assign post_continues = post_open_q & ~exp_commit;
    assign copy = exp_wr_valid | exp_commit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        post_open_q  <= 1'b0;
        post_beats_q <= '0;
      end else if (exp_commit) begin
        post_open_q  <= 1'b1;
        post_beats_q <= '0;
      end else if (post_accept && m_post_tlast) begin
        post_open_q  <= 1'b0;
        post_beats_q <= '0;
      end else if (post_accept) begin
        post_beats_q <= post_beats_q + 1'b1;
      end
    end

    // Export stream AXI4-Stream rules
    post_valid_held :
    assert property (post_stall |=> m_post_tvalid)
    else $error("m_post_tvalid dropped before tready");

    post_payload_stable :
    assert property (post_stall |=> $stable(post_beat))
    else $error("export beat changed while waiting for tready");

    // 216 beats per export
    post_valid_when_open :
    assert property (m_post_tvalid == post_open_q)
    else $error("m_post_tvalid without a committed export");

    post_last_on_final_beat :
    assert property (m_post_tvalid |-> m_post_tlast == post_last_expected)
    else $error("export tlast not exactly on beat 215");

    post_user_constant :
    assert property (post_continues |=> $stable(m_post_tuser))
    else $error("export tuser changed inside an export");

    // Copies only into a free buffer
    free_while_sending :
    assert property (post_open_q |-> !exp_free)
    else $error("export buffer reported free while an export is being sent");

    copy_into_free_buffer :
    assert property (copy |-> !post_open_q)
    else $error("export copy while the previous export is still being sent");

    commit_after_writes :
    assert property (exp_commit |-> !exp_wr_valid)
    else $error("export commit in the same cycle as a buffer write");

    free_after_last_beat :
    assert property (post_accept && m_post_tlast && !copy |=> exp_free)
    else $error("export buffer not free after the last beat");

    // Antecedents
    post_valid_held_armed :
    cover property (post_stall);
    post_payload_stable_armed :
    cover property (post_stall);
    post_last_on_final_beat_armed :
    cover property (m_post_tvalid);
    post_user_constant_armed :
    cover property (post_continues);
    free_while_sending_armed :
    cover property (post_open_q);
    copy_into_free_buffer_armed :
    cover property (copy);
    commit_after_writes_armed :
    cover property (exp_commit);
    free_after_last_beat_armed :
    cover property (post_accept && m_post_tlast && !copy);
  end else begin : g_no_export
    logic unused_ready;
    logic export_quiet;

    assign unused_ready = m_post_tready;
    assign export_quiet = !m_post_tvalid && !m_post_tlast && m_post_tdata == '0 &&
        m_post_tuser == '0 && !exp_free;

    no_export :
    assert property (disable iff (1'b0) export_quiet)
    else $error("export stream active in a build without export");

    no_copy :
    assert property (!exp_wr_valid && !exp_commit)
    else $error("export copy requested in a build without export");
  end

endmodule
