// Export framer and export buffers of the intake.
// An export takes the lowest free buffer at its first beat, and every 9 beats of a column are
// gathered into one 576-bit word that is written in the next cycle. The buffers' seq and state
// sit in flops for matching. A release of a buffer that is still arriving takes effect at its
// tlast, and a complete buffer that no queued correction carries is freed here as stray once a
// correction with another seq has been classified since its first beat.
module cbp_lsd_intake_post
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_post_tvalid,
    output logic                  s_post_tready,
    input  logic [    AXIS_W-1:0] s_post_tdata,
    input  logic                  s_post_tlast,
    input  logic [EXP_USER_W-1:0] s_post_tuser,

    // Good status beat accepted on s_cor
    input logic             status_valid,
    input logic [SEQ_W-1:0] status_seq,

    // Buffers no longer needed, and buffers whose seq a correction queue entry carries. An
    // export that starts in the cycle its correction is classified as no job is released too.
    input logic [EXPORT_BUFS-1:0] release_bufs,
    input logic                   release_start,
    input logic [      SEQ_W-1:0] release_seq,
    input logic [EXPORT_BUFS-1:0] queued_match,

    output logic [EXPORT_BUFS-1:0]            buf_busy,
    output logic [EXPORT_BUFS-1:0]            buf_complete,
    output logic [EXPORT_BUFS-1:0][SEQ_W-1:0] buf_seq,

    // Last export cut
    output logic             cut_valid,
    output logic [SEQ_W-1:0] cut_seq,

    output logic post_cut,
    output logic export_freed,

    // Engine read
    input  logic                  exp_re,
    input  logic [     BUF_W-1:0] exp_buf,
    input  logic [     COL_W-1:0] exp_col,
    output logic [EXP_WORD_W-1:0] exp_rdata
);

  localparam int unsigned SUB_W = $clog2(EXP_BEATS_PER_COL);
  localparam int unsigned WORDS = EXPORT_BUFS * NB_MAX;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam logic [SUB_W-1:0] SUB_LAST = SUB_W'(EXP_BEATS_PER_COL - 1);
  localparam logic [COL_W-1:0] COL_LAST = COL_W'(NB_MAX - 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILLING,
    BUF_COMPLETE
  } buf_state_e;

  // Buffers
  buf_state_e [      EXPORT_BUFS-1:0]             state_q;
  logic       [      EXPORT_BUFS-1:0][ SEQ_W-1:0] seq_q;
  logic       [      EXPORT_BUFS-1:0]             other_seen_q;
  logic       [      EXPORT_BUFS-1:0]             doomed_q;

  // Framing state
  logic                                           in_packet_q;
  logic                                           discard_q;
  logic       [            BUF_W-1:0]             buf_q;
  logic       [            SEQ_W-1:0]             packet_seq_q;
  logic       [            COL_W-1:0]             col_q;
  logic       [            SUB_W-1:0]             sub_q;
  logic                                           cut_valid_q;
  logic       [            SEQ_W-1:0]             cut_seq_q;

  // Column gather and RAM write stage
  logic       [EXP_BEATS_PER_COL-1:0][AXIS_W-1:0] gather_q;
  logic                                           write_q;
  logic       [           ADDR_W-1:0]             write_addr_q;

  logic                                           accept;
  logic       [            SEQ_W-1:0]             beat_seq;
  logic                                           seq_change;
  logic                                           start;
  logic                                           discarding;
  logic       [            COL_W-1:0]             col;
  logic       [            SUB_W-1:0]             sub;
  logic                                           at_last;
  logic       [      EXPORT_BUFS-1:0]             free_now;
  logic       [      EXPORT_BUFS-1:0]             free_for_start;
  logic                                           any_free;
  logic       [            BUF_W-1:0]             free_buf;
  logic                                           no_buf;
  logic       [            BUF_W-1:0]             packet_buf;
  logic                                           good_end;
  logic                                           cut_old;
  logic                                           cut_now;
  logic                                           packet_done;
  logic       [      EXPORT_BUFS-1:0]             stray;
  logic       [      EXPORT_BUFS-1:0]             stray_pick;

  assign accept   = s_post_tvalid && s_post_tready;
  assign beat_seq = s_post_tuser[SEQ_W-1:0];

  // Free buffers, with the one a seq change takes over from the packet it cuts
  always_comb begin
    for (int b = 0; b < EXPORT_BUFS; b++) begin
      free_now[b] = (state_q[b] == BUF_FREE);
      free_for_start[b] = free_now[b] || (seq_change && !discard_q && buf_q == BUF_W'(b));
    end
  end

  always_comb begin
    any_free = 1'b0;
    free_buf = '0;
    for (int b = EXPORT_BUFS - 1; b >= 0; b--) begin
      if (free_for_start[b]) begin
        any_free = 1'b1;
        free_buf = BUF_W'(b);
      end
    end
  end

  assign s_post_tready = rst_n && (in_packet_q || (free_now != '0));

  // Packet boundaries, as on s_cor
  assign seq_change = in_packet_q && (beat_seq != packet_seq_q);
  assign start = !in_packet_q || seq_change;
  assign discarding = discard_q && !start;
  assign no_buf = start && !any_free;
  assign col = start ? '0 : col_q;
  assign sub = start ? '0 : sub_q;
  assign at_last = (col == COL_LAST) && (sub == SUB_LAST);
  assign packet_buf = start ? free_buf : buf_q;

  assign good_end = accept && !discarding && !no_buf && at_last && s_post_tlast;
  assign cut_old = accept && seq_change && !discard_q;
  assign cut_now = accept && !discarding && (no_buf || (at_last ? !good_end : s_post_tlast));
  assign packet_done = good_end || cut_now;

  // Two packets cut by one beat count once
  assign post_cut = cut_old || cut_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      col_q <= '0;
      sub_q <= '0;
    end else if (accept) begin
      in_packet_q <= !s_post_tlast;
      if (discarding) begin
        discard_q <= !s_post_tlast;
      end else begin
        discard_q <= !s_post_tlast && (no_buf || at_last);
        if (sub == SUB_LAST) begin
          sub_q <= '0;
          col_q <= col + 1'b1;
        end else begin
          sub_q <= sub + 1'b1;
          col_q <= col;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && start) begin
      packet_seq_q <= beat_seq;
      buf_q <= free_buf;
    end
  end

  // Last cut export
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
    end else if (post_cut) begin
      cut_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_now) begin
      cut_seq_q <= start ? beat_seq : packet_seq_q;
    end else if (cut_old) begin
      cut_seq_q <= packet_seq_q;
    end
  end

  assign cut_valid = cut_valid_q;
  assign cut_seq   = cut_seq_q;

  // Stray buffers, at most one a cycle, the lower one first
  always_comb begin
    for (int b = 0; b < EXPORT_BUFS; b++) begin
      stray[b] = (state_q[b] == BUF_COMPLETE) && other_seen_q[b] && !queued_match[b]
          && !release_bufs[b];
    end
  end

  assign stray_pick   = stray & ~(stray - 1'b1);
  assign export_freed = (stray != '0);

  // Buffer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {EXPORT_BUFS{BUF_FREE}};
      other_seen_q <= '0;
      doomed_q <= '0;
    end else begin
      for (int b = 0; b < EXPORT_BUFS; b++) begin
        if (release_bufs[b] && state_q[b] == BUF_COMPLETE) begin
          state_q[b] <= BUF_FREE;
        end
        if (release_bufs[b] && state_q[b] == BUF_FILLING) begin
          doomed_q[b] <= 1'b1;
        end
        if (stray_pick[b]) begin
          state_q[b] <= BUF_FREE;
        end
        if (status_valid && state_q[b] != BUF_FREE && status_seq != seq_q[b]) begin
          other_seen_q[b] <= 1'b1;
        end
      end

      if (cut_old) begin
        state_q[buf_q] <= BUF_FREE;
      end

      // A release that met the buffer while it was arriving takes effect at its tlast
      if (accept && !discarding && !no_buf) begin
        if (start) begin
          state_q[packet_buf] <= BUF_FILLING;
          other_seen_q[packet_buf] <= status_valid && status_seq != beat_seq;
          doomed_q[packet_buf] <= release_start && beat_seq == release_seq;
        end
        if (good_end && !doomed_q[packet_buf] && !release_bufs[packet_buf]) begin
          state_q[packet_buf] <= BUF_COMPLETE;
        end else if (packet_done) begin
          state_q[packet_buf] <= BUF_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && start && !no_buf) begin
      seq_q[free_buf] <= beat_seq;
    end
  end

  always_comb begin
    for (int b = 0; b < EXPORT_BUFS; b++) begin
      buf_busy[b] = (state_q[b] != BUF_FREE);
      buf_complete[b] = (state_q[b] == BUF_COMPLETE);
    end
  end
  assign buf_seq = seq_q;

  // Column gather
  always_ff @(posedge clk) begin
    if (accept && !discarding) begin
      gather_q[sub] <= s_post_tdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= accept && !discarding && !no_buf && (sub == SUB_LAST);
    end
  end

  always_ff @(posedge clk) begin
    if (accept && sub == SUB_LAST) begin
      write_addr_q <= packet_buf * ADDR_W'(NB_MAX) + ADDR_W'(col);
    end
  end

  cbp_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(EXP_WORD_W)
  ) u_export_ram (
      .clk(clk),
      .re(exp_re),
      .raddr(ADDR_W'(exp_buf) * ADDR_W'(NB_MAX) + ADDR_W'(exp_col)),
      .rdata(exp_rdata),
      .we(write_q),
      .waddr(write_addr_q),
      .wdata(gather_q)
  );

endmodule
