// Correction monitor on the link to the decoder. It counts correction beats, and behind the
// real decoder it also checks every correction against BUDGET and He = s, and counts the stale
// corrections that the front end drains after a reset.
module tb_window_cor_mon
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::SYN_USER_W;
  import cbp_window_pkg::COR_USER_W;
#(
    parameter bit JOINED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic [    AXIS_W-1:0] m_syn_tdata,
    input logic                  m_syn_tlast,
    // Only the decoder's status beat carries the slot
    // verilator lint_off UNUSEDSIGNAL
    input logic [SYN_USER_W-1:0] m_syn_tuser,
    // verilator lint_on UNUSEDSIGNAL

    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic [    AXIS_W-1:0] s_cor_tdata,
    input logic                  s_cor_tlast,
    input logic [COR_USER_W-1:0] s_cor_tuser
);

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned ST_SLOT = 16;
  localparam int unsigned ST_BANK = 17;
  localparam int unsigned ST_CONVERGED = 18;

  // A packet as the decoder takes it, ended by tlast. The decoder is not reset with the front
  // end, so these are kept across front-end resets, and a packet joined to the flush packet
  // after a reset is longer than 12 beats.
  typedef struct {
    longint last_cycle;
    int unsigned beats;
    tb_window_pkg::word_t rows[tb_window_pkg::SYN_BEATS];
  } packet_t;

  packet_t taken[$];
  packet_t packet;
  int unsigned syn_beat;
  int unsigned cor_beat;
  tb_window_pkg::word_t cols[tb_window_pkg::COR_COLS];
  longint age;
  int counted;

  initial begin
    syn_beat = 0;
    cor_beat = 0;
    counted  = -1;
  end

  function automatic void check_converged(input packet_t sent, input tb_window_pkg::word_t status);
    tb_pkg::code_item code;
    tb_window_pkg::word_t rows[tb_pkg::ROWS];
    tb_window_pkg::word_t mask;
    code = tb_pkg::tc.code_for(status[ST_BANK], status[ST_SLOT]);
    if (code == null) begin
      tb_pkg::fail($sformatf(
                   "correction %04h: converged, but no code for bank %0d slot %0d",
                   status[SEQ_W-1:0],
                   status[ST_BANK],
                   status[ST_SLOT]
                   ));
      return;
    end
    code.syndrome_of(cols, rows);
    mask = code.lane_mask();
    for (int r = 0; r < code.mb; r++) begin
      tb_pkg::check((rows[r] & mask) == (sent.rows[r] & mask), $sformatf(
                    "correction %04h: converged but He != s in block row %0d (He %016h, s %016h)",
                    status[SEQ_W-1:0],
                    r,
                    rows[r] & mask,
                    sent.rows[r] & mask
                    ));
    end
  endfunction

  task automatic end_of_correction(input tb_window_pkg::word_t status);
    packet_t sent;
    if (taken.size() == 0) begin
      tb_pkg::fail($sformatf(
                   "cycle %0d: correction %04h with no syndrome packet",
                   tb_pkg::cycle,
                   s_cor_tuser[SEQ_W-1:0]
                   ));
      return;
    end
    sent = taken.pop_front();
    age  = tb_pkg::cycle - sent.last_cycle;
    if (age > tb_window_pkg::max_correction_age) tb_window_pkg::max_correction_age = age;
    tb_window_pkg::corrections_checked++;
    tb_pkg::check(age <= longint'(tb_window_pkg::tc.budget), $sformatf(
                  "correction %04h: last beat %0d cycles after its syndrome, BUDGET %0d",
                  s_cor_tuser[SEQ_W-1:0],
                  age,
                  tb_window_pkg::tc.budget
                  ));
    if (status[ST_CONVERGED] && sent.beats == tb_window_pkg::SYN_BEATS)
      check_converged(sent, status);
  endtask

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) tb_window_pkg::events[tb_window_pkg::EV_COR_BEATS] = 0;

    if (m_syn_tvalid && m_syn_tready && rst_n) begin
      if (syn_beat == 0) foreach (packet.rows[r]) packet.rows[r] = '0;
      if (syn_beat < tb_window_pkg::SYN_BEATS) packet.rows[syn_beat] = m_syn_tdata;
      syn_beat++;
      if (m_syn_tlast) begin
        packet.beats = syn_beat;
        packet.last_cycle = tb_pkg::cycle;
        taken.push_back(packet);
        syn_beat = 0;
      end
    end

    if (s_cor_tvalid && s_cor_tready) begin
      if (rst_n) tb_window_pkg::events[tb_window_pkg::EV_COR_BEATS]++;

      // Corrections of packets older than the segment's first window are stale
      if (JOINED && rst_n && counted != tb_window_pkg::epoch() && taken.size() > 0 &&
          (tb_window_pkg::first_window_end < 0 ||
           taken[0].last_cycle < tb_window_pkg::first_window_end)) begin
        tb_window_pkg::stale_corrections++;
      end
      if (rst_n) counted = tb_window_pkg::epoch();

      if (cor_beat < tb_window_pkg::COR_COLS) cols[cor_beat] = s_cor_tdata;
      cor_beat++;
      if (s_cor_tlast) begin
        if (JOINED) end_of_correction(s_cor_tdata);
        cor_beat = 0;
        counted  = -1;
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule
