// Assertions on the commit egress, bound into cbp_window_egress
module cbp_window_egress_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     m_commit_tvalid,
    input logic                     m_commit_tready,
    input logic [       AXIS_W-1:0] m_commit_tdata,
    input logic                     m_commit_tlast,
    input logic [COMMIT_USER_W-1:0] m_commit_tuser,

    input logic                                  packet_valid,
    input logic                                  packet_ready,
    input lanes_t             [FRAME_BLOCKS-1:0] packet_frame,
    input cbp_window_status_t                    packet_status,

    input logic ev_commit,
    input logic egress_busy
);

  localparam int unsigned BEAT_COUNT_W = $clog2(FRAME_BLOCKS + 1);
  localparam logic [BEAT_COUNT_W-1:0] STATUS_BEAT = BEAT_COUNT_W'(FRAME_BLOCKS);

  logic                                        accept;
  logic                                        stall;
  logic                                        take;
  logic               [AXIS_W+COMMIT_USER_W:0] beat;
  logic                                        open_q;
  logic               [      BEAT_COUNT_W-1:0] beats_q;
  lanes_t             [      FRAME_BLOCKS-1:0] frame_q;
  cbp_window_status_t                          status_q;
  logic                                        status_beat;
  logic               [            AXIS_W-1:0] expected_word;

  assign accept = m_commit_tvalid & m_commit_tready;
  assign stall = m_commit_tvalid & ~m_commit_tready;
  assign take = packet_valid & packet_ready;
  assign beat = {m_commit_tdata, m_commit_tuser, m_commit_tlast};
  assign status_beat = (beats_q == STATUS_BEAT);
  assign expected_word = status_beat ? AXIS_W'(status_q) : AXIS_W'(frame_q[beats_q]);

  // Copy of the packet taken, and the beat it is on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      beats_q  <= '0;
      frame_q  <= '0;
      status_q <= '0;
    end else if (take) begin
      open_q   <= 1'b1;
      beats_q  <= '0;
      frame_q  <= packet_frame;
      status_q <= packet_status;
    end else if (accept) begin
      if (status_beat) begin
        open_q  <= 1'b0;
        beats_q <= '0;
      end else begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_commit_tvalid && !packet_ready)
  else $error("m_commit_tvalid or packet ready high in reset");

  // AXI4-Stream rules
  valid_held :
  assert property (stall |=> m_commit_tvalid)
  else $error("m_commit_tvalid dropped before tready");

  payload_stable :
  assert property (stall |=> $stable(beat))
  else $error("commit beat changed while waiting for tready");

  // One packet of 25 beats per packet taken, from the copy taken
  valid_when_open :
  assert property (m_commit_tvalid == open_q)
  else $error("m_commit_tvalid without a packet held, or a held packet not offered");

  take_when_free :
  assert property (take |-> !open_q || (accept && status_beat))
  else $error("packet taken while the previous one is still being sent");

  last_on_status :
  assert property (m_commit_tvalid |-> m_commit_tlast == status_beat &&
      m_commit_tuser[0] == status_beat)
  else $error("tlast or tuser not exactly on the status beat");

  beat_data :
  assert property (m_commit_tvalid |-> m_commit_tdata == expected_word)
  else $error("commit beat differs from the packet taken");

  // Events and status
  commit_event :
  assert property (ev_commit == (accept && status_beat))
  else $error("commit event differs from the status beat");

  busy_while_held :
  assert property (egress_busy == open_q)
  else $error("egress busy differs from a packet being held");

  // Antecedents
  reset_quiet_antecedent :
  cover property (disable iff (1'b0) !rst_n);
  valid_held_antecedent :
  cover property (stall);
  payload_stable_antecedent :
  cover property (stall);
  take_when_free_antecedent :
  cover property (take);
  last_on_status_antecedent :
  cover property (m_commit_tvalid);
  beat_data_antecedent :
  cover property (m_commit_tvalid);

endmodule
