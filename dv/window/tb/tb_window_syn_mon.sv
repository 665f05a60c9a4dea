// Syndrome packet monitor on m_syn: the flush packet after every reset, then every window
// packet against the expected packet of its type and index, with consecutive sequence numbers
module tb_window_syn_mon
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::SYN_USER_W;
(
    input logic clk,
    input logic rst_n,

    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic [    AXIS_W-1:0] m_syn_tdata,
    input logic                  m_syn_tlast,
    input logic [SYN_USER_W-1:0] m_syn_tuser
);

  localparam int unsigned SEQ_W = 16;

  int unsigned beat;
  bit flushed;
  int unsigned next_seq;
  logic [SYN_USER_W-1:0] first_user;
  tb_window_pkg::word_t rows[tb_window_pkg::SYN_BEATS];

  function automatic bit rows_match(input string key);
    foreach (rows[r]) if (rows[r] !== tb_window_pkg::tc.windows[key].beats[r]) return 0;
    return 1;
  endfunction

  // Type of a window packet: the type whose next expected packet has its slot, and by content
  // if both do. A packet nobody expects takes the reset slots of MODES (X in 0, Z in 1).
  function automatic int type_of(input bit slot);
    string key;
    bit candidate[tb_window_pkg::TYPES];
    bit fits[tb_window_pkg::TYPES];
    for (int kind = 0; kind < tb_window_pkg::TYPES; kind++) begin
      key = tb_window_pkg::key_of(tb_window_pkg::epoch(), kind,
                                  tb_window_pkg::seen_windows(tb_window_pkg::epoch(), kind));
      candidate[kind] = tb_window_pkg::tc.windows.exists(key) &&
          tb_window_pkg::tc.windows[key].slot == slot;
      fits[kind] = candidate[kind] && rows_match(key);
    end
    if (candidate[0] && candidate[1]) return fits[1] && !fits[0] ? 1 : 0;
    if (candidate[0] || candidate[1]) return candidate[1] ? 1 : 0;
    return slot ? 1 : 0;
  endfunction

  task automatic end_of_packet();
    int kind;
    int index;
    int unsigned seq;
    string key;
    seq = int'(first_user[SEQ_W-1:0]);
    if (!flushed) begin
      flushed = 1;
      tb_pkg::check(first_user == '0, $sformatf(
                    "cycle %0d: flush packet with tuser %05h, expected 0", tb_pkg::cycle, first_user
                    ));
      foreach (rows[r]) begin
        tb_pkg::check(
            rows[r] == '0, $sformatf(
            "cycle %0d: flush packet beat %0d is %016h, expected 0", tb_pkg::cycle, r, rows[r]));
      end
      tb_window_pkg::packet_at[tb_pkg::cycle] = "flush";
      next_seq = 1;
      return;
    end

    kind  = type_of(first_user[SEQ_W]);
    index = tb_window_pkg::seen_windows(tb_window_pkg::epoch(), kind);
    key   = tb_window_pkg::key_of(tb_window_pkg::epoch(), kind, index);
    tb_window_pkg::count_window(kind);
    tb_window_pkg::events[tb_window_pkg::EV_WINDOWS]++;
    tb_pkg::check(seq == next_seq, $sformatf(
                  "cycle %0d: %s window %0d has sequence number %04h, expected %04h",
                  tb_pkg::cycle,
                  tb_window_pkg::type_name(
                      kind
                  ),
                  index,
                  seq,
                  next_seq
                  ));
    next_seq = (seq + 1) & tb_window_pkg::SEQ_MASK;
    if (!tb_window_pkg::tc.windows.exists(key)) begin
      tb_pkg::fail($sformatf(
                   "cycle %0d: unexpected %s window %0d of segment %0d (seq %04h, slot %0d, no expected packet of either type has that slot)",
                   tb_pkg::cycle,
                   tb_window_pkg::type_name(kind),
                   index,
                   tb_window_pkg::epoch(),
                   seq,
                   first_user[SEQ_W]
                   ));
      return;
    end
    tb_pkg::check(first_user[SEQ_W] == tb_window_pkg::tc.windows[key].slot, $sformatf(
                  "%s window %0d: slot %0d, expected %0d",
                  tb_window_pkg::type_name(
                      kind
                  ),
                  index,
                  first_user[SEQ_W],
                  tb_window_pkg::tc.windows[key].slot
                  ));
    foreach (rows[r]) begin
      tb_pkg::check(rows[r] === tb_window_pkg::tc.windows[key].beats[r], $sformatf(
                    "segment %0d %s window %0d (seq %04h) beat %0d: %016h, expected %016h",
                    tb_window_pkg::epoch(),
                    tb_window_pkg::type_name(
                        kind
                    ),
                    index,
                    seq,
                    r,
                    rows[r],
                    tb_window_pkg::tc.windows[key].beats[r]
                    ));
    end
    tb_window_pkg::window_seq[key]  = seq;
    tb_window_pkg::window_last[key] = tb_pkg::cycle;
    if (tb_window_pkg::first_window_end < 0) tb_window_pkg::first_window_end = tb_pkg::cycle;
    tb_window_pkg::in_flight.push_back('{tb_window_pkg::epoch(), kind, index, seq});
    tb_window_pkg::packet_at[tb_pkg::cycle] = key;
  endtask

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      beat = 0;
      flushed = 0;
      tb_window_pkg::syn_beat = 0;
      tb_window_pkg::syn_flushed = 0;
      tb_window_pkg::first_window_end = -1;
      tb_window_pkg::stale_corrections = 0;
      tb_window_pkg::in_flight.delete();
      tb_window_pkg::events[tb_window_pkg::EV_SYN_BEATS] = 0;
      tb_window_pkg::events[tb_window_pkg::EV_WINDOWS]   = 0;
    end else if (m_syn_tvalid && m_syn_tready && tb_window_pkg::tc != null) begin
      tb_window_pkg::events[tb_window_pkg::EV_SYN_BEATS]++;
      if (beat == 0) first_user = m_syn_tuser;
      tb_pkg::check(m_syn_tuser == first_user, $sformatf(
                    "cycle %0d: m_syn tuser %05h on beat %0d, %05h on the first beat",
                    tb_pkg::cycle,
                    m_syn_tuser,
                    beat,
                    first_user
                    ));
      tb_pkg::check(m_syn_tlast == (beat == tb_window_pkg::SYN_BEATS - 1), $sformatf(
                    "cycle %0d: m_syn tlast %0b on beat %0d", tb_pkg::cycle, m_syn_tlast, beat));
      if (beat < tb_window_pkg::SYN_BEATS) rows[beat] = m_syn_tdata;
      beat++;
      if (beat == tb_window_pkg::SYN_BEATS) begin
        end_of_packet();
        beat = 0;
      end
      tb_window_pkg::syn_beat = beat;
      tb_window_pkg::syn_flushed = flushed;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
