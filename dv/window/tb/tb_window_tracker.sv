// Pauli-frame tracker: commit sink with seeded random backpressure and the commit scoreboard
module tb_window_tracker
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::COMMIT_USER_W;
(
    input logic clk,
    input logic rst_n,

    input  logic                     m_commit_tvalid,
    output logic                     m_commit_tready,
    input  logic [       AXIS_W-1:0] m_commit_tdata,
    input  logic                     m_commit_tlast,
    input  logic [COMMIT_USER_W-1:0] m_commit_tuser
);

  localparam realtime READY_DELAY = 0.25ns;
  localparam int unsigned SEED_OFFSET = 7919;

  // Ready is set a little after the falling edge and is high in the first cycle after a reset
  logic rst_n_sampled;

  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    m_commit_tready = 1'b0;
    wait (tb_window_pkg::tc != null);
    void'($urandom(tb_window_pkg::tc.seed + SEED_OFFSET));
    forever begin
      @(negedge clk);
      #(READY_DELAY);
      m_commit_tready = tb_window_pkg::tc.commit_ready >= 100 || int'($urandom % 100) <
          tb_window_pkg::tc.commit_ready;
      if (rst_n && !rst_n_sampled) m_commit_tready = 1'b1;
    end
  end

  // Scoreboard
  int unsigned beat;
  tb_window_pkg::word_t frames[tb_window_pkg::FRAME_BLOCKS];

  function automatic string fields_of(input tb_window_pkg::word_t status);
    return $sformatf(
        "SEQ %04h TYPE %0d CONVERGED %0d FINAL %0d LOST %0d ROUNDS %0d FIRST_ROUND %0d top %04h",
        status[15:0],
        status[16],
        status[17],
        status[18],
        status[19],
        status[23:20],
        status[47:24],
        status[63:48]
    );
  endfunction

  function automatic void check_commit(input tb_window_pkg::word_t status);
    tb_window_pkg::sent_window_t window;
    tb_window_pkg::commit_item expected;
    tb_window_pkg::word_t wanted;
    int kind;
    string key;
    kind = int'(status[tb_window_pkg::ST_TYPE]);
    tb_window_pkg::count_commit(kind);
    tb_window_pkg::events[tb_window_pkg::EV_COMMITS]++;
    if (tb_window_pkg::in_flight.size() == 0) begin
      tb_pkg::fail(
          $sformatf(
          "cycle %0d: commit with no window in flight: %s", tb_pkg::cycle, fields_of(status)));
      return;
    end

    // Commits come in the order the windows were sent
    window = tb_window_pkg::in_flight.pop_front();
    if (window.kind != kind) begin
      tb_pkg::fail($sformatf(
                   "cycle %0d: commit of type %s, but the oldest window in flight is %s %0d (seq %04h)",
                   tb_pkg::cycle,
                   tb_window_pkg::type_name(
                       kind
                   ),
                   tb_window_pkg::type_name(
                       window.kind
                   ),
                   window.index,
                   window.seq
                   ));
      return;
    end
    key = tb_window_pkg::key_of(window.epoch, window.kind, window.index);
    if (!tb_window_pkg::tc.commits.exists(key)) begin
      tb_pkg::fail($sformatf(
                   "cycle %0d: unexpected commit of %s window %0d: %s",
                   tb_pkg::cycle,
                   tb_window_pkg::type_name(
                       kind
                   ),
                   window.index,
                   fields_of(
                       status
                   )
                   ));
      return;
    end
    expected = tb_window_pkg::tc.commits[key];
    wanted   = (expected.status & expected.mask) | tb_window_pkg::word_t'(window.seq);
    tb_pkg::check(
        status[15:0] == 16'(window.seq) && (status & expected.mask) == (
                  expected.status & expected.mask),
        $sformatf(
        "segment %0d %s commit %0d: status %s, expected %s under mask %016h",
        window.epoch,
        tb_window_pkg::type_name(
            kind
        ),
        window.index,
        fields_of(
            status
        ),
        fields_of(
            wanted
        ),
        expected.mask
        ));
    foreach (frames[q]) begin
      tb_pkg::check(frames[q] == expected.frames[q], $sformatf(
                    "segment %0d %s commit %0d (seq %04h) frame block %0d: %016h, expected %016h",
                    window.epoch,
                    tb_window_pkg::type_name(
                        kind
                    ),
                    window.index,
                    window.seq,
                    q,
                    frames[q],
                    expected.frames[q]
                    ));
    end
  endfunction

  // First offer of a commit packet against the cycles the case allows for its window
  bit offer_seen;

  function automatic void check_offer();
    tb_window_pkg::sent_window_t window;
    tb_window_pkg::commit_item expected;
    string key;
    longint since;
    if (tb_window_pkg::in_flight.size() == 0) return;
    window = tb_window_pkg::in_flight[0];
    key = tb_window_pkg::key_of(window.epoch, window.kind, window.index);
    if (!tb_window_pkg::tc.commits.exists(key) || !tb_window_pkg::window_last.exists(key)) return;
    expected = tb_window_pkg::tc.commits[key];
    if (expected.offer_last < 0) return;
    since = tb_pkg::cycle - tb_window_pkg::window_last[key];
    tb_pkg::check(since >= longint'(expected.offer_first) && since <= longint'(expected.offer_last),
                  $sformatf(
                  "segment %0d %s commit %0d (seq %04h): first beat offered %0d cycles after the window's last beat, expected %0d to %0d",
                  window.epoch,
                  tb_window_pkg::type_name(
                      window.kind
                  ),
                  window.index,
                  window.seq,
                  since,
                  expected.offer_first,
                  expected.offer_last
                  ));
  endfunction

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n && m_commit_tvalid && beat == 0 && !offer_seen && tb_window_pkg::tc != null) begin
      check_offer();
      offer_seen = 1;
    end
    if (!rst_n) begin
      offer_seen = 0;
      beat = 0;
      tb_window_pkg::commit_beat = 0;
      tb_window_pkg::events[tb_window_pkg::EV_COMMIT_BEATS] = 0;
      tb_window_pkg::events[tb_window_pkg::EV_COMMITS] = 0;
    end else if (m_commit_tvalid && m_commit_tready && tb_window_pkg::tc != null) begin
      tb_window_pkg::events[tb_window_pkg::EV_COMMIT_BEATS]++;
      tb_pkg::check(
          m_commit_tlast == (beat == tb_window_pkg::COMMIT_BEATS - 1) &&
                        m_commit_tuser[0] == m_commit_tlast,
          $sformatf(
          "cycle %0d: commit beat %0d has tlast %0b tuser %0b",
          tb_pkg::cycle,
          beat,
          m_commit_tlast,
          m_commit_tuser
          ));
      if (beat < tb_window_pkg::FRAME_BLOCKS) begin
        frames[beat] = m_commit_tdata;
        beat++;
      end else begin
        check_commit(m_commit_tdata);
        beat = 0;
        offer_seen = 0;
      end
      tb_window_pkg::commit_beat = beat;
    end
  end
  // verilator lint_on BLKSEQ

endmodule
