// Assertions on the syndrome ingress, bound into cbp_ingress
module cbp_ingress_chk
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  s_syn_tvalid,
    input logic                  s_syn_tready,
    input logic [    AXIS_W-1:0] s_syn_tdata,
    input logic                  s_syn_tlast,
    input logic [SYN_USER_W-1:0] s_syn_tuser,

    input logic                 syn_valid,
    input logic                 syn_take,
    input cbp_job_t             syn_job,
    input logic     [AGE_W-1:0] syn_age,

    input logic                 active_bank,
    input logic      [1:0][1:0] slot_valid,
    input cbp_code_t [1:0][1:0] code,
    input logic                 ing_ref_valid,
    input logic                 ing_ref_bank,

    input logic       ev_syndrome,
    input logic       ev_tag,
    input logic [2:0] ev_tag_err,
    input logic       ev_seq_gap,
    input logic       queued
);

  logic                       beat_accept;
  logic                       last_accept;
  logic                       upstream_stall;
  logic [AXIS_W+SYN_USER_W:0] upstream_beat;
  logic                       entry_waits;
  logic [          AGE_W-1:0] age_expected;
  logic                       bank_ref_ok;
  logic                       events_ok;

  // Queue count and packet tags
  localparam int unsigned COUNT_W = 5;

  logic [           1:0]           queued_count_q;
  logic [   COUNT_W-1:0]           packet_beats_q;
  logic [SYN_USER_W-1:0]           packet_user_q;
  logic                            user_changed_q;
  logic [           2:0]           expected_tags_q;
  logic                            packet_first;
  logic [SYN_USER_W-1:0]           packet_user;
  logic                            packet_slot;
  logic [           2:0]           packet_tags;

  // Rows, bound bank and sequence of the stream
  logic [    MB_MAX-1:0][ZMAX-1:0] rows_q;
  logic [    MB_MAX-1:0][ZMAX-1:0] rows_now;
  logic                            rows_set;
  logic                            bound_bank_q;
  logic                            expected_all_zero_q;
  logic [     SEQ_W-1:0]           previous_seq_q;
  logic                            previous_valid_q;
  logic                            sequence_gap;

  assign beat_accept = s_syn_tvalid & s_syn_tready;
  assign last_accept = beat_accept & s_syn_tlast;
  assign upstream_stall = s_syn_tvalid & ~s_syn_tready;
  assign upstream_beat = {s_syn_tdata, s_syn_tuser, s_syn_tlast};
  assign entry_waits = syn_valid & ~syn_take;
  assign age_expected = age_inc(syn_age);
  assign bank_ref_ok = (ing_ref_valid == (queued_count_q != '0)) &&
      (!ing_ref_valid || ing_ref_bank == bound_bank_q);
  assign events_ok = (ev_syndrome == last_accept) &&
      (ev_tag == (last_accept && packet_tags != '0)) &&
      (ev_tag_err == (last_accept ? packet_tags : '0)) &&
      (ev_seq_gap == (last_accept && sequence_gap));

  // Tag errors of the packet whose last beat is on the port
  assign packet_first = (packet_beats_q == '0);
  assign packet_user = packet_first ? s_syn_tuser : packet_user_q;
  assign packet_slot = packet_user[SEQ_W];

  always_comb begin
    packet_tags = '0;
    packet_tags[TAG_BEAT_COUNT] = (packet_beats_q != COUNT_W'(SYN_BEATS - 1));
    packet_tags[TAG_TUSER_CHANGE] = user_changed_q || (s_syn_tuser != packet_user);
    packet_tags[TAG_SLOT_INVALID] = !slot_valid[active_bank][packet_slot];
  end

  // All-zero test over the rows and lanes of the bound code
  always_comb begin
    rows_now = rows_q;
    if (packet_beats_q < COUNT_W'(MB_MAX)) begin
      rows_now[packet_beats_q] = s_syn_tdata[ZMAX-1:0];
    end
    rows_set = 1'b0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned j = 0; j < ZMAX; j++) begin
        if (r < 32'(code[active_bank][packet_slot].mb) &&
            j < 32'(code[active_bank][packet_slot].z)) begin
          rows_set = rows_set | rows_now[r][j];
        end
      end
    end
  end

  assign sequence_gap = previous_valid_q && (packet_user[SEQ_W-1:0] != previous_seq_q + SEQ_W'(1));

  always_ff @(posedge clk) begin
    if (beat_accept && packet_beats_q < COUNT_W'(MB_MAX)) begin
      rows_q[packet_beats_q] <= s_syn_tdata[ZMAX-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_bank_q        <= 1'b0;
      expected_all_zero_q <= 1'b0;
      previous_seq_q      <= '0;
      previous_valid_q    <= 1'b0;
    end else if (last_accept) begin
      bound_bank_q        <= active_bank;
      expected_all_zero_q <= (packet_tags == '0) && !rows_set;
      previous_seq_q      <= packet_user[SEQ_W-1:0];
      previous_valid_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_count_q  <= '0;
      packet_beats_q  <= '0;
      packet_user_q   <= '0;
      user_changed_q  <= 1'b0;
      expected_tags_q <= '0;
    end else begin
      queued_count_q <= queued_count_q + 2'(last_accept) - 2'(syn_take);
      if (beat_accept) begin
        if (packet_first) begin
          packet_user_q <= s_syn_tuser;
        end
        if (s_syn_tlast) begin
          packet_beats_q  <= '0;
          user_changed_q  <= 1'b0;
          expected_tags_q <= packet_tags;
        end else begin
          packet_beats_q <= (&packet_beats_q) ? packet_beats_q : packet_beats_q + 1'b1;
          user_changed_q <= packet_tags[TAG_TUSER_CHANGE];
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  reset_not_ready :
  assert property (disable iff (1'b0) !rst_n |-> !s_syn_tready)
  else $error("s_syn_tready high in reset");

  // Upstream AXI4-Stream rules
  upstream_valid_held :
  assert property (upstream_stall |=> s_syn_tvalid)
  else $error("s_syn_tvalid dropped before tready");

  upstream_payload_stable :
  assert property (upstream_stall |=> $stable(upstream_beat))
  else $error("syndrome beat changed while waiting for tready");

  // One entry, never overwritten
  ready_is_not_full :
  assert property (s_syn_tready == (queued_count_q == '0))
  else $error("s_syn_tready does not follow the count of queued syndromes");

  entry_after_last_beat :
  assert property (last_accept |=> syn_valid && syn_age == 1)
  else $error("entry not presented with age 1 after its last beat");

  take_only_valid :
  assert property (syn_take |-> queued_count_q != '0)
  else $error("take without a queued entry");

  entry_held_until_take :
  assert property (entry_waits |=> syn_valid && $stable(syn_job))
  else $error("queued entry changed or left before its take");

  entry_leaves_at_take :
  assert property (syn_take |=> !syn_valid && s_syn_tready)
  else $error("entry still queued after its take");

  // Saturating age
  age_counts :
  assert property (entry_waits |=> syn_age == $past(age_expected))
  else $error("queued age did not count by one");

  age_never_zero :
  assert property (syn_valid |-> syn_age != '0)
  else $error("queued age wrapped to zero");

  // Job flags
  rejected_matches_tags :
  assert property (syn_valid |-> syn_job.tag_err == expected_tags_q
      && syn_job.rejected == (expected_tags_q != '0))
  else $error("tag errors or rejected flag differ from the packet as sent");

  rejection_over_all_zero :
  assert property (syn_valid |-> syn_job.all_zero == expected_all_zero_q)
  else $error("all-zero flag differs from the rows and tags of the packet as sent");

  // Bank lock and events
  bank_lock :
  assert property (bank_ref_ok)
  else $error("bank reference does not follow the queued entry");

  queued_status :
  assert property (queued == (queued_count_q != '0))
  else $error("QUEUED does not follow the count of queued syndromes");

  event_pulses :
  assert property (events_ok)
  else $error("syndrome, tag or gap event outside a last beat");

  // Antecedents
  reset_not_ready_armed :
  cover property (disable iff (1'b0) !rst_n);
  upstream_valid_held_armed :
  cover property (upstream_stall);
  upstream_payload_stable_armed :
  cover property (upstream_stall);
  entry_after_last_beat_armed :
  cover property (last_accept);
  take_only_valid_armed :
  cover property (syn_take);
  entry_held_until_take_armed :
  cover property (entry_waits);
  entry_leaves_at_take_armed :
  cover property (syn_take);
  age_counts_armed :
  cover property (entry_waits);
  age_never_zero_armed :
  cover property (syn_valid);
  rejected_matches_tags_armed :
  cover property (syn_valid);
  rejection_over_all_zero_armed :
  cover property (syn_valid);

endmodule
