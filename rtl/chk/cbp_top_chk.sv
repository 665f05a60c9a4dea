// End-to-end assertions on the decoder ports, bound into cbp_top: correction order, the latency
// bound and ownership of the table banks
module cbp_top_chk
  import cbp_pkg::*;
#(
    localparam int unsigned TABLE_WRITES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic             s_syn_tvalid,
    input logic             s_syn_tready,
    input logic             s_syn_tlast,
    input logic [SEQ_W-1:0] s_syn_seq,

    input logic                  m_cor_tvalid,
    input logic                  m_cor_tready,
    input logic [     SEQ_W-1:0] m_cor_status_seq,
    input logic                  m_cor_tlast,
    input logic [COR_USER_W-1:0] m_cor_tuser,

    input logic s_cfg_tvalid,
    input logic s_cfg_tready,
    input logic s_cfg_tlast,

    input logic [15:0] budget,
    input logic        queued_plain,
    input logic        active_bank,
    input logic        handoff,
    input logic        load_commit,

    // Prior, strength and schedule writes and slot commit, with their table banks
    input logic [TABLE_WRITES-1:0] table_write,
    input logic [TABLE_WRITES-1:0] table_write_bank
);

  // At most one syndrome in the ingress, one in decode and one in the egress
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned BEAT_COUNT_W = 5;

  // Smallest BUDGET the bound holds for: 74 behind a decode cut off before its opening pass,
  // and 123 for a decoded syndrome that captured a lower BUDGET than the one ahead, because a
  // step decided before it was queued runs to its end. An all-zero or rejected syndrome does
  // not limit the decode ahead, so with a lower BUDGET it is held to that syndrome's BUDGET.
  localparam int unsigned FLOOR_EQUAL = D_INIT - 1 + D_FIN + 2 * (COR_BEATS + 1) - 1;
  localparam int unsigned FLOOR_LOWER = ITER_WORST + D_FIN + D_INIT + D_FIN + COR_BEATS + 1;

  logic                    syn_accept;
  logic                    syn_end;
  logic                    cor_accept;
  logic                    cor_end;
  logic                    in_packet_q;
  logic [       SEQ_W-1:0] first_seq_q;
  logic [       SEQ_W-1:0] packet_seq;
  logic [       SEQ_W-1:0] seq_q          [DEPTH];
  logic [       AGE_W-1:0] age_q          [DEPTH];
  logic [            15:0] budget_q       [DEPTH];
  logic [            15:0] ahead_q        [DEPTH];
  logic                    plain_q        [DEPTH];
  logic [            15:0] last_budget_q;
  logic                    syn_end_q;
  logic [       PTR_W-1:0] newest;
  logic [            15:0] limit          [DEPTH];
  logic                    bank_q         [DEPTH];
  logic [       PTR_W-1:0] head_q;
  logic [       PTR_W-1:0] decode_q;
  logic [       PTR_W-1:0] tail_q;
  logic [     COUNT_W-1:0] count_q;
  logic [     COUNT_W-1:0] bound_q;
  logic [BEAT_COUNT_W-1:0] beat_q;
  logic                    ready_always_q;
  logic [             1:0] referenced;
  logic [       DEPTH-1:0] waiting;
  logic [       DEPTH-1:0] in_budget;
  logic                    in_image_q;
  logic                    finishing_q;
  logic                    load_first;
  logic                    load_busy;
  logic [TABLE_WRITES-1:0] write_bound;
  logic [TABLE_WRITES-1:0] write_active;

  assign syn_accept = s_syn_tvalid && s_syn_tready;
  assign syn_end = syn_accept && s_syn_tlast;
  assign cor_accept = m_cor_tvalid && m_cor_tready;
  assign cor_end = cor_accept && m_cor_tlast;
  assign packet_seq = in_packet_q ? first_seq_q : s_syn_seq;
  assign newest = tail_q - 1'b1;
  assign load_first = s_cfg_tvalid && s_cfg_tready && !in_image_q && !finishing_q;
  assign load_busy = in_image_q || finishing_q;

  always_comb begin
    for (int i = 0; i < TABLE_WRITES; i++) begin
      write_bound[i]  = table_write[i] && referenced[table_write_bank[i]];
      write_active[i] = table_write[i] && table_write_bank[i] == active_bank;
    end
  end

  // Syndromes without a correction, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      first_seq_q <= '0;
      head_q <= '0;
      decode_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      bound_q <= '0;
      beat_q <= '0;
      ready_always_q <= 1'b1;
      last_budget_q <= '0;
      syn_end_q <= 1'b0;
      in_image_q <= 1'b0;
      finishing_q <= 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        seq_q[i] <= '0;
        age_q[i] <= '0;
        budget_q[i] <= '0;
        ahead_q[i] <= '0;
        plain_q[i] <= 1'b0;
        bank_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < DEPTH; i++) age_q[i] <= age_inc(age_q[i]);
      if (syn_accept) begin
        in_packet_q <= !s_syn_tlast;
        if (!in_packet_q) first_seq_q <= s_syn_seq;
      end
      if (syn_end) begin
        seq_q[tail_q] <= packet_seq;
        age_q[tail_q] <= AGE_W'(1);
        budget_q[tail_q] <= budget;
        ahead_q[tail_q] <= last_budget_q;
        plain_q[tail_q] <= 1'b0;
        bank_q[tail_q] <= active_bank;
        tail_q <= tail_q + 1'b1;
        last_budget_q <= budget;
      end

      // The ingress shows the kind of a syndrome from the cycle after its last beat
      syn_end_q <= syn_end;
      if (syn_end_q) plain_q[newest] <= queued_plain;

      if (handoff) decode_q <= decode_q + 1'b1;
      if (cor_end) head_q <= head_q + 1'b1;
      count_q <= count_q + COUNT_W'(syn_end) - COUNT_W'(cor_end);
      bound_q <= bound_q + COUNT_W'(syn_end) - COUNT_W'(handoff);
      if (cor_accept) beat_q <= cor_end ? '0 : beat_q + 1'b1;
      if (!m_cor_tready) ready_always_q <= 1'b0;
      if (s_cfg_tvalid && s_cfg_tready) begin
        in_image_q <= !s_cfg_tlast;
        if (s_cfg_tlast) finishing_q <= 1'b1;
      end
      if (load_commit) finishing_q <= 1'b0;
    end
  end

  function automatic logic [15:0] max_budget(input logic [15:0] value, input logic [15:0] least);
    return (value > least) ? value : least;
  endfunction

  // Entries from the oldest, modulo the queue depth
  always_comb begin
    logic [PTR_W-1:0] from_decode;
    logic [PTR_W-1:0] from_head;
    referenced = '0;
    waiting = '0;
    in_budget = '1;
    for (int i = 0; i < DEPTH; i++) begin
      from_decode = PTR_W'(i) - decode_q;
      from_head   = PTR_W'(i) - head_q;
      if (COUNT_W'(from_decode) < bound_q) referenced[bank_q[i]] = 1'b1;
      waiting[i] = COUNT_W'(from_head) < count_q;

      // Bound of each syndrome
      if (budget_q[i] >= ahead_q[i]) limit[i] = max_budget(budget_q[i], 16'(FLOOR_EQUAL));
      else if (!plain_q[i]) limit[i] = max_budget(budget_q[i], 16'(FLOOR_LOWER));
      else limit[i] = max_budget(ahead_q[i], 16'(FLOOR_EQUAL));
      if (waiting[i] && age_q[i] > limit[i]) in_budget[i] = 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Order and completeness
  correction_has_syndrome :
  assert property (m_cor_tvalid |-> count_q != '0)
  else $error("correction beat without an outstanding syndrome");

  correction_sequence :
  assert property (m_cor_tvalid |-> m_cor_tuser[SEQ_W-1:0] == seq_q[head_q])
  else $error("correction beat carries the sequence number of another syndrome");

  status_sequence :
  assert property (m_cor_tvalid && m_cor_tlast |-> m_cor_status_seq == seq_q[head_q])
  else $error("status beat carries the sequence number of another syndrome");

  status_is_25th :
  assert property (m_cor_tvalid |-> m_cor_tlast == (beat_q == BEAT_COUNT_W'(COR_BEATS))
      && m_cor_tuser[SEQ_W] == m_cor_tlast)
  else $error("status beat not the 25th beat of its correction");

  outstanding_bounded :
  assert property (count_q <= COUNT_W'(DEPTH - 1))
  else $error("more syndromes outstanding than the decoder can hold");

  // Latency bound, while the correction stream has never been stalled
  correction_within_budget :
  assert property (ready_always_q |-> &in_budget)
  else $error("correction not out within the BUDGET bound of its last syndrome beat");

  // Table banks
  no_write_to_bound_bank :
  assert property (write_bound == '0)
  else $error("table write into a bank that a syndrome is bound to");

  no_load_start_on_bound_bank :
  assert property (load_first |-> !referenced[!active_bank])
  else $error("load started on a bank that a syndrome is bound to");

  writes_to_inactive_bank :
  assert property (write_active == '0)
  else $error("table write into the active bank");

  no_swap_during_load :
  assert property (load_busy || load_first |=> $stable(active_bank))
  else $error("bank swap took effect during a load");

  // Antecedents
  correction_has_syndrome_armed :
  cover property (m_cor_tvalid);
  correction_sequence_armed :
  cover property (m_cor_tvalid);
  status_sequence_armed :
  cover property (m_cor_tvalid && m_cor_tlast);
  status_is_25th_armed :
  cover property (m_cor_tvalid);
  correction_within_budget_armed :
  cover property (ready_always_q);
  no_load_start_on_bound_bank_armed :
  cover property (load_first);
  no_swap_during_load_armed :
  cover property (load_busy || load_first);

endmodule
