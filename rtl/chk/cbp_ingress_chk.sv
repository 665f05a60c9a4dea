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

    input logic            active_bank,
    input logic [1:0][1:0] slot_valid,
    input logic            ing_ref_valid,
    input logic            ing_ref_bank,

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

  logic [           1:0] queued_count_q;
  logic [   COUNT_W-1:0] packet_beats_q;
  logic [SYN_USER_W-1:0] packet_user_q;
  logic                  user_changed_q;
  logic [           2:0] expected_tags_q;
  logic                  packet_first;
  logic [SYN_USER_W-1:0] packet_user;
  logic                  packet_slot;
  logic [           2:0] packet_tags;

  assign beat_accept = s_syn_tvalid & s_syn_tready;
  assign last_accept = beat_accept & s_syn_tlast;
  assign upstream_stall = s_syn_tvalid & ~s_syn_tready;
  assign upstream_beat = {s_syn_tdata, s_syn_tuser, s_syn_tlast};
  assign entry_waits = syn_valid & ~syn_take;
  assign age_expected = age_inc(syn_age);
  assign bank_ref_ok = (ing_ref_valid == syn_valid) && (!syn_valid || ing_ref_bank == syn_job.bank);
  assign events_ok = (ev_syndrome == last_accept) && (ev_tag == (ev_tag_err != '0)) &&
      (!ev_tag || ev_syndrome) && (!ev_seq_gap || ev_syndrome);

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
  no_accept_while_full :
  assert property (beat_accept |-> !syn_valid)
  else $error("syndrome beat accepted while an entry is queued");

  ready_is_not_full :
  assert property (s_syn_tready == (queued_count_q == '0))
  else $error("s_syn_tready does not follow the count of queued syndromes");

  entry_after_last_beat :
  assert property (last_accept |=> syn_valid && syn_age == 1)
  else $error("entry not presented with age 1 after its last beat");

  take_only_valid :
  assert property (syn_take |-> syn_valid)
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
  assert property (syn_valid |-> !(syn_job.rejected && syn_job.all_zero))
  else $error("rejected entry marked all zero");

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

endmodule
