// Pauli-frame tracker: correction sink with backpressure and the correction scoreboard
module tb_tracker
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  m_cor_tvalid,
    output logic                  m_cor_tready,
    input  logic [    AXIS_W-1:0] m_cor_tdata,
    input  logic                  m_cor_tlast,
    input  logic [COR_USER_W-1:0] m_cor_tuser
);

  localparam int unsigned STATUS_BEAT = COR_BEATS;
  localparam int unsigned CYCLES_MAX = (1 << CYCLES_W) - 1;

  // Backpressure. Ready is set a little after the falling edge, where a start command or the
  // end of a reset made at that edge is already seen, and it is always high in the first cycle
  // after a reset.
  localparam int unsigned READY_DELAY = 1;
  logic rst_n_sampled;

  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    int percent;
    int unsigned seed;
    m_cor_tready = 1'b0;
    wait (tb_pkg::tc != null);
    seed = tb_pkg::tc.seed;
    percent = tb_pkg::tc.cor_ready == "always" ? 100 : tb_pkg::dec_value(tb_pkg::tc.cor_ready);
    void'($urandom(seed));
    forever begin
      @(negedge clk);
      #(READY_DELAY);
      m_cor_tready = percent >= 100 || ($urandom % 100) < percent;
      if (tb_pkg::traffic_start >= 0 &&
          tb_pkg::cycle - tb_pkg::traffic_start >= tb_pkg::tc.stall_first &&
          tb_pkg::cycle - tb_pkg::traffic_start < tb_pkg::tc.stall_first + tb_pkg::tc.stall_length)
        m_cor_tready = 1'b0;
      if (rst_n && !rst_n_sampled) m_cor_tready = 1'b1;
    end
  end

  // Scoreboard
  int unsigned beat;
  bit status_offered;
  longint first_offer;
  tb_pkg::word_t cols[tb_pkg::COLS];
  logic [SEQ_W-1:0] beat_seq;

  function automatic void check_syndrome(input tb_pkg::word_t status,
                                         input tb_pkg::syndrome_record_t record);
    tb_pkg::code_item code;
    tb_pkg::word_t rows[tb_pkg::ROWS];
    tb_pkg::word_t mask;
    code = tb_pkg::tc.code_for(status[ST_BANK], status[ST_SLOT]);
    if (code == null) begin
      tb_pkg::fail($sformatf(
                   "seq %04h: converged, but no code file for bank %0d slot %0d",
                   record.seq,
                   status[ST_BANK],
                   status[ST_SLOT]
                   ));
      return;
    end
    code.syndrome_of(cols, rows);
    mask = code.lane_mask();
    for (int r = 0; r < code.mb; r++) begin
      tb_pkg::check((rows[r] & mask) == (record.rows[r] & mask), $sformatf(
                    "seq %04h: converged but He != s in block row %0d (He %016h, s %016h)",
                    record.seq,
                    r,
                    rows[r] & mask,
                    record.rows[r] & mask
                    ));
    end
  endfunction

  function automatic void finish_correction(input tb_pkg::word_t status, input longint last_beat);
    tb_pkg::correction_item expected;
    tb_pkg::syndrome_record_t record;
    longint age;
    int unsigned cycles;
    int unsigned index;

    index = tb_pkg::corrections_received;
    tb_pkg::corrections_received++;
    if (index >= tb_pkg::tc.expected.size()) begin
      tb_pkg::fail($sformatf("unexpected correction %0d, seq %04h", index, status[15:0]));
      return;
    end
    expected = tb_pkg::tc.expected[index];

    tb_pkg::check(beat_seq == expected.seq[SEQ_W-1:0], $sformatf(
                  "correction %0d: seq %04h, expected %04h", index, beat_seq, expected.seq));
    for (int c = 0; c < tb_pkg::COLS; c++) begin
      tb_pkg::check(
          cols[c] == expected.cols[c], $sformatf(
          "seq %04h column %0d: %016h, expected %016h", expected.seq, c, cols[c], expected.cols[c]
          ));
    end
    tb_pkg::check((status & expected.mask) == (expected.status & expected.mask), $sformatf(
                  "seq %04h status %016h, expected %016h mask %016h",
                  expected.seq,
                  status,
                  expected.status,
                  expected.mask
                  ));

    if (tb_pkg::syndrome_log.size() == 0) begin
      tb_pkg::fail($sformatf("seq %04h: correction without an accepted syndrome", expected.seq));
      return;
    end
    record = tb_pkg::syndrome_log.pop_front();
    tb_pkg::check(record.seq == expected.seq, $sformatf(
                  "correction %0d: belongs to syndrome %04h, expected seq %04h",
                  index,
                  record.seq,
                  expected.seq
                  ));

    // CYCLES and LATE from the measured age at first offer
    age = first_offer - record.accepted;
    cycles = age > longint'(CYCLES_MAX) ? CYCLES_MAX : int'(age);
    tb_pkg::check(
        int'(status[ST_CYCLES_LSB+:CYCLES_W]) == cycles, $sformatf(
        "seq %04h: CYCLES %0d, measured %0d", expected.seq, status[ST_CYCLES_LSB+:CYCLES_W], cycles
        ));
    tb_pkg::check(status[ST_LATE] == (age > longint'(record.budget)), $sformatf(
                  "seq %04h: LATE %0d at age %0d, budget %0d",
                  expected.seq,
                  status[ST_LATE],
                  age,
                  record.budget
                  ));

    if (tb_pkg::tc.check_bound) begin
      tb_pkg::check(last_beat - record.accepted <= longint'(record.budget), $sformatf(
                    "seq %04h: last beat %0d cycles after the syndrome, budget %0d",
                    expected.seq,
                    last_beat - record.accepted,
                    record.budget
                    ));
    end

    if (status[ST_CONVERGED]) tb_pkg::converged_latency.push_back(last_beat - record.accepted);
    if (last_beat - record.accepted > tb_pkg::max_latency) begin
      tb_pkg::max_latency = last_beat - record.accepted;
    end
    tb_pkg::export_skipped[expected.seq] = status[ST_EXPORT_SKIPPED];
    if (status[ST_CONVERGED]) check_syndrome(status, record);
  endfunction

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      beat = 0;
      status_offered = 0;
    end else begin
      if (m_cor_tvalid && beat == STATUS_BEAT && !status_offered) begin
        status_offered = 1;
        first_offer = tb_pkg::cycle;
      end

      if (m_cor_tvalid && m_cor_tready) begin
        if (beat == 0) beat_seq = m_cor_tuser[SEQ_W-1:0];
        tb_pkg::check(m_cor_tuser[SEQ_W-1:0] == beat_seq, $sformatf(
                      "correction beat %0d: tuser seq %04h, first beat had %04h",
                      beat,
                      m_cor_tuser[SEQ_W-1:0],
                      beat_seq
                      ));
        tb_pkg::check(m_cor_tlast == (beat == STATUS_BEAT), $sformatf(
                      "seq %04h beat %0d: tlast %0d", beat_seq, beat, m_cor_tlast));
        tb_pkg::check(m_cor_tuser[SEQ_W] == (beat == STATUS_BEAT), $sformatf(
                      "seq %04h beat %0d: status flag %0d", beat_seq, beat, m_cor_tuser[SEQ_W]));
        if (beat < tb_pkg::COLS) cols[beat] = m_cor_tdata;
        if (beat == STATUS_BEAT || m_cor_tlast) begin
          if (beat == STATUS_BEAT) begin
            tb_pkg::check(m_cor_tdata[SEQ_W-1:0] == beat_seq, $sformatf(
                          "seq %04h: status SEQ field %04h", beat_seq, m_cor_tdata[SEQ_W-1:0]));
          end else begin
            first_offer = tb_pkg::cycle;
          end
          finish_correction(m_cor_tdata, tb_pkg::cycle);
          beat = 0;
          status_offered = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

endmodule
