// Commit egress.
// We hold one commit packet and send its 24 frame beats and the status beat from a registered
// output word. The next packet is taken when none is held or in the cycle the status beat is
// accepted, so packets can follow back to back.
module cbp_window_egress
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                     m_commit_tvalid,
    input  logic                     m_commit_tready,
    output logic [       AXIS_W-1:0] m_commit_tdata,
    output logic                     m_commit_tlast,
    output logic [COMMIT_USER_W-1:0] m_commit_tuser,

    cbp_window_cfg_if.egress    cfg,
    cbp_window_packet_if.egress packet
);

  localparam int unsigned BEAT_COUNT_W = $clog2(FRAME_BLOCKS);
  localparam logic [BEAT_COUNT_W-1:0] LAST_FRAME = BEAT_COUNT_W'(FRAME_BLOCKS - 1);

  logic                                  held_q;
  logic                                  status_beat_q;
  logic               [BEAT_COUNT_W-1:0] beat_q;
  lanes_t             [FRAME_BLOCKS-1:0] frame_q;
  cbp_window_status_t                    status_q;
  logic               [      AXIS_W-1:0] word_q;

  logic                                  accept;
  logic                                  take;

  assign accept = m_commit_tvalid & m_commit_tready;
  assign packet.ready = rst_n & (~held_q | (status_beat_q & m_commit_tready));
  assign take = packet.valid & packet.ready;

  // Beat sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      status_beat_q <= 1'b0;
      beat_q <= '0;
      status_q <= '0;
      word_q <= '0;
    end else if (take) begin
      held_q <= 1'b1;
      status_beat_q <= 1'b0;
      beat_q <= '0;
      status_q <= packet.status;
      word_q <= AXIS_W'(packet.frame[0]);
    end else if (accept) begin
      if (status_beat_q) begin
        held_q <= 1'b0;
        status_beat_q <= 1'b0;
      end else if (beat_q == LAST_FRAME) begin
        status_beat_q <= 1'b1;
        word_q <= AXIS_W'(status_q);
      end else begin
        beat_q <= beat_q + 1'b1;
        word_q <= AXIS_W'(frame_q[beat_q+1'b1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      frame_q <= packet.frame;
    end
  end

  assign m_commit_tvalid = rst_n & held_q;
  assign m_commit_tdata  = word_q;
  assign m_commit_tlast  = status_beat_q;
  assign m_commit_tuser  = status_beat_q;

  // Events and status
  assign cfg.ev_commit   = accept & status_beat_q;
  assign cfg.egress_busy = held_q;

endmodule
