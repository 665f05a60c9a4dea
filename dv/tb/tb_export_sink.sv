// Posterior export sink with backpressure, compared with export.txt in order
module tb_export_sink
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  m_post_tvalid,
    output logic                  m_post_tready,
    input  logic [    AXIS_W-1:0] m_post_tdata,
    input  logic                  m_post_tlast,
    input  logic [EXP_USER_W-1:0] m_post_tuser
);

  // Backpressure, seeded apart from the tracker so the two streams do not stall in step
  localparam int unsigned SEED_OFFSET = 7919;
  // set after the host's commands of the falling edge, and high in the first cycle after reset
  localparam int unsigned READY_DELAY = 1;
  logic rst_n_sampled;

  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    int percent;
    int unsigned seed;
    m_post_tready = 1'b0;
    wait (tb_pkg::tc != null);
    seed = tb_pkg::tc.seed + SEED_OFFSET;
    percent = tb_pkg::tc.post_ready == "always" ? 100 : tb_pkg::dec_value(tb_pkg::tc.post_ready);
    void'($urandom(seed));
    forever begin
      @(negedge clk);
      #(READY_DELAY);
      m_post_tready = percent >= 100 || ($urandom % 100) < percent;
      if (rst_n && !rst_n_sampled) m_post_tready = 1'b1;
    end
  end

  int unsigned beat;
  int unsigned line;
  int unsigned next_line;
  tb_pkg::export_item expected;
  logic [EXP_USER_W-1:0] first_user;
  tb_pkg::word_t received[tb_pkg::EXPORT_BEATS];

  initial next_line = 0;

  // Next line of export.txt for an export of this sequence number. Lines may be passed over
  // only without exact timing, where a skipped export is allowed.
  function automatic int find_line(input int unsigned seq);
    if (tb_pkg::tc.export_exact) begin
      return next_line < tb_pkg::tc.exports.size() ? int'(next_line) : -1;
    end
    for (int n = int'(next_line); n < tb_pkg::tc.exports.size(); n++) begin
      if (tb_pkg::tc.exports[n].seq == seq) return n;
    end
    return -1;
  endfunction

  // A whole export is compared with its line once its last beat is in, because a reset may
  // cut an export that the expected files leave out
  function automatic void finish_export();
    if (find_line(int'(first_user)) < 0) begin
      tb_pkg::fail($sformatf("unexpected export %0d, seq %04h", tb_pkg::exports_received, first_user
                   ));
      tb_pkg::exports_received++;
      return;
    end
    line = find_line(int'(first_user));
    next_line = line + 1;
    expected = tb_pkg::tc.exports[line];
    tb_pkg::check(
        first_user == expected.seq[EXP_USER_W-1:0], $sformatf(
        "export %0d: tuser %04h, expected %04h", tb_pkg::exports_received, first_user, expected.seq
        ));
    for (int b = 0; b < tb_pkg::EXPORT_BEATS; b++) begin
      tb_pkg::check(received[b] == expected.beats[b], $sformatf(
                    "export seq %04h beat %0d: %016h, expected %016h",
                    expected.seq,
                    b,
                    received[b],
                    expected.beats[b]
                    ));
    end
    tb_pkg::export_line_received[line] = 1;
    tb_pkg::exports_received++;
  endfunction

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      beat = 0;
    end else if (m_post_tvalid && m_post_tready) begin
      if (beat == 0) first_user = m_post_tuser;
      tb_pkg::check(
          m_post_tuser == first_user, $sformatf(
          "export beat %0d: tuser %04h, first beat had %04h", beat, m_post_tuser, first_user));
      tb_pkg::check(m_post_tlast == (beat == EXP_BEATS - 1), $sformatf(
                    "export beat %0d: tlast %0d", beat, m_post_tlast));
      if (beat < tb_pkg::EXPORT_BEATS) received[beat] = m_post_tdata;

      if (m_post_tlast || beat == EXP_BEATS - 1) begin
        if (beat == EXP_BEATS - 1) begin
          finish_export();
        end else begin
          tb_pkg::fail($sformatf("export seq %04h ends after %0d beats", first_user, beat + 1));
          tb_pkg::exports_received++;
        end
        beat = 0;
      end else begin
        beat++;
      end
    end
  end

  // verilator lint_on BLKSEQ

endmodule
