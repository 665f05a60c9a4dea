// Assertions on the window emitter, bound into cbp_window_emit
module cbp_window_emit_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic [    AXIS_W-1:0] m_syn_tdata,
    input logic                  m_syn_tlast,
    input logic [SYN_USER_W-1:0] m_syn_tuser,

    // Whole structs come in and only the fields under check are read
    // verilator lint_off UNUSEDSIGNAL
    input cbp_window_geom_t                 geom,
    input logic             [TIMEOUT_W-1:0] timeout,
    input logic                             ev_window,
    input logic                             draining,
    input logic             [    SEQ_W-1:0] next_seq,

    input logic                           flight_push,
    input cbp_window_flight_t             flight_window,
    input logic               [TYPES-1:0] flight_in_flight,
    input logic                           flight_draining,

    input logic [TYPES-1:0][ROUND_W-1:0] base,
    // verilator lint_on UNUSEDSIGNAL

    input logic [1:0] queue_count,
    input logic       read_pending
);

  localparam int unsigned BEAT_COUNT_W = $clog2(SYN_BEATS);
  localparam logic [BEAT_COUNT_W-1:0] LAST_BEAT = BEAT_COUNT_W'(SYN_BEATS - 1);
  localparam int unsigned ELAPSED_W = TIMEOUT_W + 1;

  logic                       accept;
  logic                       stall;
  logic [AXIS_W+SYN_USER_W:0] beat;
  logic [   BEAT_COUNT_W-1:0] beats_q;
  logic [     SYN_USER_W-1:0] user_q;
  logic                       flush_sent_q;
  logic [      ELAPSED_W-1:0] drain_elapsed_q;
  logic                       drain_over_q;
  logic                       drain_expected;
  logic [          SEQ_W-1:0] seq_ref_q;
  logic [      SYN_BEATS-1:0] nonzero_q;
  logic [      SYN_BEATS-1:0] nonzero;
  logic [      SYN_BEATS-1:0] real_beats;
  logic [         AXIS_W-1:0] lane_mask;
  logic                       window_shape_ok;
  logic [                7:0] real_count;

  assign accept = m_syn_tvalid & m_syn_tready;
  assign stall  = m_syn_tvalid & ~m_syn_tready;
  assign beat   = {m_syn_tdata, m_syn_tuser, m_syn_tlast};

  // Lanes of a beat at or above Z
  always_comb begin
    for (int lane = 0; lane < AXIS_W; lane++) begin
      lane_mask[lane] = (lane < int'(geom.z)) && (lane < int'(LANES));
    end
  end

  // Beats of a window that may carry detectors, those below R * RB
  assign real_count = 8'(flight_window.real_rounds) * 8'(geom.rb[flight_window.win_type]);

  always_comb begin
    nonzero = nonzero_q;
    nonzero[beats_q] = (m_syn_tdata != '0);
    for (int k = 0; k < SYN_BEATS; k++) begin
      real_beats[k] = (k < int'(real_count));
    end
  end

  // Rounds and flags of a window as the specification derives them
  assign window_shape_ok = (flight_window.real_rounds <= geom.w) &&
      (flight_window.commit_rounds <= geom.c) && (flight_window.commit_rounds != '0) &&
      (flight_window.commit_rounds <= flight_window.real_rounds) &&
      (flight_window.final_commit ? (flight_window.commit_rounds == flight_window.real_rounds) :
                                    (flight_window.commit_rounds == geom.c));

  // Drain after the flush packet. It ends in the cycle after the one whose age reaches TIMEOUT,
  // and it does not come back if TIMEOUT is raised later.
  assign drain_expected = !drain_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q <= '0;
      user_q <= '0;
      flush_sent_q <= 1'b0;
      drain_elapsed_q <= '0;
      drain_over_q <= 1'b0;
      seq_ref_q <= SEQ_W'(1);
      nonzero_q <= '0;
    end else begin
      if (accept) begin
        if (beats_q == '0) begin
          user_q <= m_syn_tuser;
        end
        if (m_syn_tlast) begin
          beats_q   <= '0;
          nonzero_q <= '0;
        end else begin
          beats_q   <= beats_q + 1'b1;
          nonzero_q <= nonzero;
        end
      end
      if (accept && m_syn_tlast && !flush_sent_q) begin
        flush_sent_q <= 1'b1;
        drain_elapsed_q <= ELAPSED_W'(1);
      end else if (flush_sent_q && !(&drain_elapsed_q)) begin
        drain_elapsed_q <= drain_elapsed_q + 1'b1;
      end
      if (flush_sent_q && drain_elapsed_q >= ELAPSED_W'(timeout)) begin
        drain_over_q <= 1'b1;
      end
      if (flight_push) begin
        seq_ref_q <= seq_ref_q + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_syn_tvalid)
  else $error("m_syn_tvalid high in reset");

  // AXI4-Stream rules
  valid_held :
  assert property (stall |=> m_syn_tvalid)
  else $error("m_syn_tvalid dropped before tready");

  payload_stable :
  assert property (stall |=> $stable(beat))
  else $error("syndrome beat changed while waiting for tready");

  // Packets of exactly 12 beats, one per cycle while ready
  last_on_beat_eleven :
  assert property (m_syn_tvalid |-> m_syn_tlast == (beats_q == LAST_BEAT))
  else $error("m_syn_tlast not exactly on beat 11");

  // The output queue has no branch for a read arriving at a full queue
  queue_room :
  assert property (queue_count <= 2'd2 && !(queue_count == 2'd2 && read_pending))
  else $error("read pending while the output queue holds two beats");

  beats_back_to_back :
  assert property (accept && !m_syn_tlast |=> m_syn_tvalid)
  else $error("gap inside a syndrome packet");

  user_constant :
  assert property (m_syn_tvalid && beats_q != '0 |-> m_syn_tuser == user_q)
  else $error("m_syn_tuser changed inside a packet");

  idle_lanes_zero :
  assert property (m_syn_tvalid |-> (m_syn_tdata & ~lane_mask) == '0)
  else $error("syndrome beat has a lane at or above Z set");

  // Flush packet and drain
  flush_first :
  assert property (m_syn_tvalid && !flush_sent_q |-> m_syn_tdata == '0 && m_syn_tuser == '0)
  else $error("first packet after reset is not the zero flush packet");

  draining_window :
  assert property (draining == drain_expected && flight_draining == drain_expected)
  else $error("draining differs from TIMEOUT cycles after the flush packet");

  no_window_in_drain :
  assert property (m_syn_tvalid && flush_sent_q |-> !drain_expected)
  else $error("window packet sent during the post-reset drain");

  // Hand-off of every window packet at its last beat
  push_at_window_end :
  assert property (flight_push == (accept && m_syn_tlast && flush_sent_q))
  else $error("in-flight push not exactly at the last beat of a window packet");

  event_at_push :
  assert property (ev_window == flight_push)
  else $error("window event differs from the in-flight push");

  push_tags :
  assert property (flight_push |-> flight_window.seq == seq_ref_q &&
      m_syn_tuser[SEQ_W-1:0] == seq_ref_q &&
      m_syn_tuser[SEQ_W] == geom.slot[flight_window.win_type])
  else $error("window sequence number or slot wrong");

  push_one_per_type :
  assert property (flight_push |-> !flight_in_flight[flight_window.win_type] &&
      geom.rb[flight_window.win_type] != '0)
  else $error("second window of a type in flight, or a window of a type not decoded");

  push_base :
  assert property (flight_push |-> flight_window.base == base[flight_window.win_type])
  else $error("window base differs from the base round of its type");

  push_shape :
  assert property (flight_push |-> window_shape_ok)
  else $error("real rounds, commit rounds and final flag inconsistent");

  push_zero_tail :
  assert property (flight_push |-> (nonzero & ~real_beats) == '0)
  else $error("beat past R * RB of a window is not zero");

  next_seq_steps :
  assert property (next_seq == seq_ref_q || next_seq == seq_ref_q + 1'b1)
  else $error("NEXT_SEQ out of step with the windows sent");

  // Antecedents
  reset_quiet_antecedent :
  cover property (disable iff (1'b0) !rst_n);
  valid_held_antecedent :
  cover property (stall);
  payload_stable_antecedent :
  cover property (stall);
  last_on_beat_eleven_antecedent :
  cover property (m_syn_tvalid);
  beats_back_to_back_antecedent :
  cover property (accept && !m_syn_tlast);
  user_constant_antecedent :
  cover property (m_syn_tvalid && beats_q != '0);
  idle_lanes_zero_antecedent :
  cover property (m_syn_tvalid);
  flush_first_antecedent :
  cover property (m_syn_tvalid && !flush_sent_q);
  no_window_in_drain_antecedent :
  cover property (m_syn_tvalid && flush_sent_q);
  push_tags_antecedent :
  cover property (flight_push);
  push_one_per_type_antecedent :
  cover property (flight_push);
  push_base_antecedent :
  cover property (flight_push);
  push_shape_antecedent :
  cover property (flight_push);
  push_zero_tail_antecedent :
  cover property (flight_push);

endmodule
