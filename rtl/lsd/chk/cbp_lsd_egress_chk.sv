// Assertions on the correction egress, bound into cbp_lsd_egress
module cbp_lsd_egress_chk
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  m_cor_tvalid,
    input logic                  m_cor_tready,
    input logic [    AXIS_W-1:0] m_cor_tdata,
    input logic                  m_cor_tlast,
    input logic [OUT_USER_W-1:0] m_cor_tuser,

    input logic                       dispatch_valid,
    input logic                       dispatch_ready,
    input logic     [COR_INDEX_W-1:0] dispatch_index,
    input logic     [      SEQ_W-1:0] dispatch_seq,
    input logic                       dispatch_job,
    input outcome_e                   dispatch_outcome,
    input logic                       leave,
    input logic     [COR_INDEX_W-1:0] leave_index,

    input logic                   cor_re,
    input logic [COR_INDEX_W-1:0] cor_entry,
    input logic [     AXIS_W-1:0] cor_rdata,

    input logic                    result_valid,
    input logic                    result_ready,
    input outcome_e                result_outcome,
    input logic     [  QUBITS-1:0] result_patch,
    input logic     [WEIGHT_W-1:0] result_weight,

    input logic     outcome_valid,
    input outcome_e outcome
);

  localparam int unsigned STATUS_BEAT = COR_BEATS - 1;

  typedef struct packed {
    logic [COR_INDEX_W-1:0] index;
    logic [SEQ_W-1:0]       seq;
    logic                   job;
    outcome_e               outcome;
  } entry_t;

  // Dispatched entries not yet taken, in order
  entry_t                         waiting       [COR_QUEUE];
  int                             wait_read;
  int                             wait_write;
  int                             wait_count;
  entry_t                         incoming;
  entry_t                         head;
  logic                           head_valid;

  // The entry being sent
  logic                           sending;
  logic     [    COR_INDEX_W-1:0] sent_index;
  logic     [          SEQ_W-1:0] sent_seq;
  outcome_e                       sent_outcome;
  logic                           sent_solved;
  logic     [         QUBITS-1:0] sent_patch;
  logic     [       WEIGHT_W-1:0] sent_weight;
  int                             beat;

  logic                           stalled;
  logic     [AXIS_W+OUT_USER_W:0] stalled_beat;
  logic                           accept;
  logic                           status_accept;
  logic                           free;
  logic                           take;
  logic                           take_seen;

  assign incoming = '{
          index: dispatch_index,
          seq: dispatch_seq,
          job: dispatch_job,
          outcome: dispatch_outcome
      };
  assign head_valid = (wait_count > 0) || (dispatch_valid && dispatch_ready);
  assign head = (wait_count > 0) ? waiting[wait_read] : incoming;
  assign accept = m_cor_tvalid && m_cor_tready;
  assign status_accept = accept && (beat == STATUS_BEAT);
  assign free = !sending || status_accept;
  assign take = rst_n && free && head_valid && (!head.job || result_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_read  <= 0;
      wait_write <= 0;
      wait_count <= 0;
      sending    <= 1'b0;
      beat       <= 0;
      take_seen  <= 1'b0;
      stalled    <= 1'b0;
    end else begin
      take_seen <= take;
      stalled   <= m_cor_tvalid && !m_cor_tready;
      if (dispatch_valid && dispatch_ready && !(take && wait_count == 0)) begin
        waiting[wait_write] <= incoming;
        wait_write <= (wait_write + 1) % COR_QUEUE;
      end
      if (take && wait_count > 0) begin
        wait_read <= (wait_read + 1) % COR_QUEUE;
      end
      wait_count <= wait_count + int'(dispatch_valid && dispatch_ready) - int'(take && head_valid);
      if (take) begin
        sending      <= 1'b1;
        sent_index   <= head.index;
        sent_seq     <= head.seq;
        sent_outcome <= head.job ? result_outcome : head.outcome;
        sent_solved  <= head.job && (result_outcome == OUT_SOLVED);
        sent_patch   <= result_patch;
        sent_weight  <= result_weight;
        beat         <= 0;
      end else if (status_accept) begin
        sending <= 1'b0;
      end else if (accept) begin
        beat <= beat + 1;
      end
    end
    stalled_beat <= {m_cor_tdata, m_cor_tuser, m_cor_tlast};
  end

  // The word the egress must send on the current beat, from its own read of the queue
  logic [AXIS_W-1:0] expected_word;

  always_comb begin
    expected_word = cor_rdata;
    if (sent_solved) begin
      if (beat < STATUS_BEAT) begin
        expected_word = cor_rdata ^ sent_patch[AXIS_W*beat+:AXIS_W];
      end else begin
        expected_word[ST_CONVERGED] = 1'b1;
        expected_word[ST_CHANGED] = 1'b1;
        expected_word[AXIS_W-1:ST_WEIGHT_LSB] = sent_weight;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Reset
  a_valid_low_in_reset :
  assert property (!rst_n |-> !m_cor_tvalid);
  a_dispatch_ready :
  assert property (dispatch_ready);

  // The queue of dispatched entries never overflows
  a_queue_bounded :
  assert property (disable iff (!rst_n) wait_count + int'(sending) <= COR_QUEUE);

  // Entries are taken by the timing rule, and each job entry takes exactly one result
  a_result_handshake :
  assert property (disable iff (!rst_n) (result_valid && result_ready) == (take && head.job));
  a_first_beat_after_take :
  assert property (disable iff (!rst_n) take_seen |-> m_cor_tvalid && beat == 0);
  a_valid_while_sending :
  assert property (disable iff (!rst_n) m_cor_tvalid == sending);

  // Beats of the entry being sent
  a_user_on_beat :
  assert property (disable iff (!rst_n) m_cor_tvalid |-> m_cor_tuser[SEQ_W-1:0] == sent_seq
                   && m_cor_tuser[USER_STATUS] == (beat == STATUS_BEAT)
                   && m_cor_tlast == (beat == STATUS_BEAT));
  a_outcome_on_status :
  assert property (disable iff (!rst_n) m_cor_tvalid |-> m_cor_tuser[OUT_USER_W-1:OUT_USER_OUTCOME]
                   == ((beat == STATUS_BEAT) ? sent_outcome : '0));
  a_data_on_beat :
  assert property (disable iff (!rst_n) m_cor_tvalid |-> m_cor_tdata == expected_word);
  a_read_own_entry :
  assert property (disable iff (!rst_n) cor_re |-> cor_entry == (take ? head.index : sent_index));
  a_stable_while_stalled :
  assert property (disable iff (!rst_n) stalled |-> m_cor_tvalid
                   && {m_cor_tdata, m_cor_tuser, m_cor_tlast} == stalled_beat);

  // Every taken entry leaves once, in order
  a_leave_at_status :
  assert property (disable iff (!rst_n) leave == status_accept);
  a_leave_index :
  assert property (disable iff (!rst_n) leave |-> leave_index == sent_index);
  a_outcome_reported :
  assert property (disable iff (!rst_n) outcome_valid == leave
                   && (!leave || outcome == sent_outcome));

  // Antecedents
  a_valid_low_in_reset_antecedent :
  cover property (!rst_n);
  a_result_handshake_antecedent :
  cover property (disable iff (!rst_n) result_valid && result_ready);
  a_first_beat_after_take_antecedent :
  cover property (disable iff (!rst_n) take_seen);
  a_back_to_back :
  cover property (disable iff (!rst_n) status_accept && take);
  a_bypass_take :
  cover property (disable iff (!rst_n) take && wait_count == 0);
  a_data_on_beat_antecedent :
  cover property (disable iff (!rst_n) m_cor_tvalid && sent_solved);
  a_stable_while_stalled_antecedent :
  cover property (disable iff (!rst_n) stalled);
  a_leave_index_antecedent :
  cover property (disable iff (!rst_n) leave);
  a_user_on_beat_antecedent :
  cover property (disable iff (!rst_n) m_cor_tvalid);
  a_outcome_on_status_antecedent :
  cover property (disable iff (!rst_n) m_cor_tvalid);
  a_data_on_beat_plain_antecedent :
  cover property (disable iff (!rst_n) m_cor_tvalid);
  a_read_own_entry_antecedent :
  cover property (disable iff (!rst_n) cor_re);

endmodule
