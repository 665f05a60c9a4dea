// Correction framer and correction queue RAMs of the intake.
// We frame s_cor by tlast, length, status flags and a constant seq, and write every beat of the
// packet into the tail entry of both RAM copies as it arrives. A good status beat is reported
// in its own cycle and moves the tail on. A cut packet leaves the tail where it was, so the next
// packet simply overwrites its words.
module cbp_lsd_intake_cor
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_cor_tvalid,
    output logic                  s_cor_tready,
    input  logic [    AXIS_W-1:0] s_cor_tdata,
    input  logic                  s_cor_tlast,
    input  logic [COR_USER_W-1:0] s_cor_tuser,

    // A free entry exists for a packet starting now
    input logic room,

    // Load starts per slot, for the flags kept from the packet's first beat
    input logic [TABLE_SLOTS-1:0] slot_load_start,

    // Good status beat, in the cycle it is accepted
    output logic                   status_valid,
    output logic                   status_bank,
    output logic                   status_slot,
    output logic                   status_passed,
    output logic                   status_skipped,
    output logic [COR_INDEX_W-1:0] status_entry,
    output logic [TABLE_SLOTS-1:0] status_load_started,

    // Packet being received in an entry, and its seq (also the status beat's)
    output logic             entry_open,
    output logic [SEQ_W-1:0] packet_seq,

    output logic cor_cut,

    // Egress copy
    input  logic                   egress_re,
    input  logic [COR_INDEX_W-1:0] egress_entry,
    input  logic [      COL_W-1:0] egress_beat,
    output logic [     AXIS_W-1:0] egress_rdata,

    // Engine copy
    input  logic                   engine_re,
    input  logic [COR_INDEX_W-1:0] engine_entry,
    input  logic [      COL_W-1:0] engine_beat,
    output logic [     AXIS_W-1:0] engine_rdata
);

  localparam int unsigned WORDS = COR_QUEUE * COR_BEATS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam logic [COL_W-1:0] BEAT_STATUS = COL_W'(COR_BEATS - 1);
  localparam logic [COR_INDEX_W-1:0] INDEX_LAST = COR_INDEX_W'(COR_QUEUE - 1);
  localparam logic [ADDR_W-1:0] ENTRY_WORDS = ADDR_W'(COR_BEATS);
  localparam logic [ADDR_W-1:0] BASE_LAST = ADDR_W'(WORDS - COR_BEATS);

  // Framing state
  logic                   in_packet_q;
  logic                   discard_q;
  logic                   flags_bad_q;
  logic [      COL_W-1:0] beat_q;
  logic [      SEQ_W-1:0] seq_q;
  logic [TABLE_SLOTS-1:0] load_started_q;

  // Tail entry
  logic [COR_INDEX_W-1:0] tail_q;
  logic [     ADDR_W-1:0] tail_base_q;

  // RAM write stage
  logic                   write_q;
  logic [     ADDR_W-1:0] write_addr_q;
  logic [     AXIS_W-1:0] write_data_q;

  logic                   accept;
  logic [      SEQ_W-1:0] beat_seq;
  logic                   seq_change;
  logic                   start;
  logic                   discarding;
  logic                   no_room;
  logic [      COL_W-1:0] beat;
  logic                   status_flag;
  logic                   flags_bad;
  logic                   at_status;
  logic                   good_end;
  logic                   cut_old;
  logic                   cut_now;
  logic                   write;

  // Only the port ready carries rst_n, so the late reset net stays off the framing and the
  // counters behind it. A beat seen in reset moves reset flops and the seq register only.
  assign s_cor_tready = rst_n;
  assign accept = s_cor_tvalid;
  assign beat_seq = s_cor_tuser[SEQ_W-1:0];
  assign status_flag = s_cor_tuser[USER_STATUS];

  // Packet boundaries. A change of seq cuts the open packet and starts a new one in the same
  // entry, also while the rest of a cut packet is being dropped.
  assign seq_change = in_packet_q && (beat_seq != seq_q);
  assign start = !in_packet_q || seq_change;
  assign discarding = discard_q && !start;
  assign no_room = start && !room;
  assign beat = start ? '0 : beat_q;
  assign at_status = (beat == BEAT_STATUS);
  assign flags_bad = (!start && flags_bad_q) || (status_flag != at_status);

  assign good_end = accept && !discarding && !no_room && at_status && s_cor_tlast && !flags_bad;
  assign cut_old = accept && seq_change && !discard_q;
  assign cut_now = accept && !discarding && (no_room || (at_status ? !good_end : s_cor_tlast));

  // Two packets cut by one beat count once
  assign cor_cut = cut_old || cut_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      beat_q <= '0;
      flags_bad_q <= 1'b0;
    end else if (accept) begin
      in_packet_q <= !s_cor_tlast;
      if (discarding) begin
        discard_q <= !s_cor_tlast;
      end else begin
        discard_q   <= !s_cor_tlast && (no_room || at_status);
        beat_q      <= beat + 1'b1;
        flags_bad_q <= flags_bad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && start) begin
      seq_q <= beat_seq;
    end
  end

  assign entry_open = in_packet_q && !discard_q;
  assign packet_seq = seq_q;

  // Loads started since the first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_started_q <= '0;
    end else if (accept && start) begin
      load_started_q <= slot_load_start;
    end else begin
      load_started_q <= load_started_q | slot_load_start;
    end
  end

  assign status_valid = good_end;
  assign status_bank = s_cor_tdata[ST_BANK];
  assign status_slot = s_cor_tdata[ST_SLOT];
  assign status_passed = s_cor_tdata[ST_CONVERGED] || s_cor_tdata[ST_REJECTED];
  assign status_skipped = s_cor_tdata[ST_EXPORT_SKIPPED];
  assign status_entry = tail_q;
  assign status_load_started = load_started_q | slot_load_start;

  // Tail entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '0;
      tail_base_q <= '0;
    end else if (good_end) begin
      tail_q <= (tail_q == INDEX_LAST) ? '0 : tail_q + 1'b1;
      tail_base_q <= (tail_base_q == BASE_LAST) ? '0 : tail_base_q + ENTRY_WORDS;
    end
  end

  // Both copies are written together
  assign write = accept && !discarding && !no_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      write_addr_q <= tail_base_q + ADDR_W'(beat);
      write_data_q <= s_cor_tdata;
    end
  end

  cbp_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(AXIS_W)
  ) u_egress_copy (
      .clk(clk),
      .re(egress_re),
      .raddr(ADDR_W'(egress_entry) * ENTRY_WORDS + ADDR_W'(egress_beat)),
      .rdata(egress_rdata),
      .we(write_q),
      .waddr(write_addr_q),
      .wdata(write_data_q)
  );

  cbp_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(AXIS_W)
  ) u_engine_copy (
      .clk(clk),
      .re(engine_re),
      .raddr(ADDR_W'(engine_entry) * ENTRY_WORDS + ADDR_W'(engine_beat)),
      .rdata(engine_rdata),
      .we(write_q),
      .waddr(write_addr_q),
      .wdata(write_data_q)
  );

endmodule
