// Decoder model: takes every syndrome packet with random backpressure and answers it on
// s_cor, in order, with the case's correction and delay. The front end's reset does not reach
// it, so it can still answer packets sent before a reset. A cut answer stands for a reset of
// the decoder alone: the correction stops without tlast and every packet held is dropped.
module tb_window_decoder
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::SYN_USER_W;
  import cbp_window_pkg::COR_USER_W;
(
    input logic clk,
    input logic rst_n,

    input  logic                  m_syn_tvalid,
    output logic                  m_syn_tready,
    // The model answers from the case, not from the syndrome
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    AXIS_W-1:0] m_syn_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  m_syn_tlast,
    input  logic [SYN_USER_W-1:0] m_syn_tuser,

    output logic                  s_cor_tvalid,
    input  logic                  s_cor_tready,
    output logic [    AXIS_W-1:0] s_cor_tdata,
    output logic                  s_cor_tlast,
    output logic [COR_USER_W-1:0] s_cor_tuser
);

  localparam int unsigned SEQ_W = 16;
  localparam tb_window_pkg::word_t CONVERGED = 64'h1 << 18;
  localparam tb_window_pkg::word_t REJECTED = 64'h1 << 19;
  localparam realtime DRIVE_DELAY = 0.25ns;

  localparam int unsigned COR_BEATS = tb_window_pkg::COR_COLS + 1;
  localparam int unsigned EXTRA_OFFSET = 32'h8000;
  localparam int unsigned STRAY_SEQ = 32'hFFFF;

  tb_window_pkg::answer_item answers[$];
  bit sending = 0;

  // A packet as the decoder sees it, ended by tlast
  typedef struct {
    longint last_cycle;
    int unsigned beats;
    bit tuser_changed;
    logic [SYN_USER_W-1:0] user;
  } packet_t;

  packet_t ended[$];

  initial begin
    s_cor_tvalid = 1'b0;
    s_cor_tdata  = '0;
    s_cor_tlast  = 1'b0;
    s_cor_tuser  = '0;
  end

  // Backpressure on m_syn, always ready in the first cycle after a reset
  logic rst_n_sampled;

  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    m_syn_tready = 1'b0;
    wait (tb_window_pkg::tc != null);
    void'($urandom(tb_window_pkg::tc.seed));
    forever begin
      @(negedge clk);
      #(DRIVE_DELAY);
      m_syn_tready = tb_window_pkg::tc.syn_ready >= 100 || int'($urandom % 100) <
          tb_window_pkg::tc.syn_ready;
      if (rst_n && !rst_n_sampled) m_syn_tready = 1'b1;
    end
  end

  // Packets end at tlast whatever their length, as in the decoder's ingress
  int unsigned beats;
  packet_t packet;

  initial beats = 0;

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (m_syn_tvalid && m_syn_tready && rst_n) begin
      if (beats == 0) begin
        packet.user = m_syn_tuser;
        packet.tuser_changed = 0;
      end
      if (m_syn_tuser != packet.user) packet.tuser_changed = 1;
      beats++;
      if (m_syn_tlast) begin
        packet.beats = beats;
        packet.last_cycle = tb_pkg::cycle;
        ended.push_back(packet);
        beats = 0;
      end
    end
  end
  // verilator lint_on BLKSEQ

  function automatic tb_window_pkg::answer_item answer_of(
      input string name, input longint due, input longint packet_end, input int length,
      input int unsigned seq, input bit slot, input tb_window_pkg::word_t flags,
      input tb_window_pkg::word_t cols[tb_window_pkg::COR_COLS]);
    tb_window_pkg::answer_item item;
    logic [SEQ_W-1:0] seq_bits;
    seq_bits = seq[SEQ_W-1:0];
    item = new();
    item.name = name;
    item.due = due;
    item.ended = packet_end;
    item.counted = -1;
    item.stall = 0;
    item.cut = 0;
    item.after_segment = -1;
    item.after_command = -1;
    item.after_plus = 0;
    item.age = -1;
    for (int b = 0; b < length; b++) begin
      if (b == length - 1) begin
        item.data.push_back(
            flags | (tb_window_pkg::word_t'(slot) << tb_window_pkg::COR_SLOT) |
                            tb_window_pkg::word_t'(seq_bits));
        item.user.push_back({1'b1, seq_bits});
      end else begin
        item.data.push_back(b < tb_window_pkg::COR_COLS ? cols[b] : '0);
        item.user.push_back({1'b0, seq_bits});
      end
    end
    return item;
  endfunction

  function automatic void tie(input tb_window_pkg::answer_item item, input int command,
                              input int plus);
    item.after_segment = tb_window_pkg::epoch();
    item.after_command = command;
    item.after_plus = plus;
  endfunction

  // Answers, made after the edge at which the monitor has named the packet
  initial begin
    packet_t done;
    string key;
    tb_window_pkg::word_t zero[tb_window_pkg::COR_COLS];
    tb_window_pkg::word_t flags;
    tb_window_pkg::response_item response;
    tb_window_pkg::segment_item segment;
    tb_window_pkg::answer_item made;
    int unsigned seq;
    longint due;
    foreach (zero[c]) zero[c] = '0;
    wait (tb_window_pkg::tc != null);
    forever begin
      @(negedge clk);
      while (ended.size() > 0) begin
        done = ended.pop_front();
        seq = int'(done.user[SEQ_W-1:0]);
        key = tb_window_pkg::packet_at.exists(done.last_cycle) ?
            tb_window_pkg::packet_at[done.last_cycle] : "";

        // The flush packet, alone or ending a packet that a reset cut
        if (key == "flush" || key == "" || done.beats != tb_window_pkg::SYN_BEATS ||
            done.tuser_changed) begin
          flags = key == "flush" && done.beats == tb_window_pkg::SYN_BEATS && !done.tuser_changed ?
              CONVERGED : REJECTED;
          segment = tb_window_pkg::tc.segments[tb_window_pkg::epoch()];
          due = done.last_cycle + longint'(segment.flush_delay);
          made = answer_of(
              $sformatf(
                  "packet %04h", seq
              ),
              due,
              done.last_cycle,
              COR_BEATS,
              seq,
              done.user[SEQ_W],
              flags,
              zero
          );
          if (segment.flush_command >= 0) tie(made, segment.flush_command, segment.flush_plus);
          answers.push_back(made);
          if (segment.flush_extra) begin
            made = answer_of(
                $sformatf(
                    "packet %04h extra", seq
                ),
                due,
                done.last_cycle,
                COR_BEATS,
                seq + EXTRA_OFFSET,
                done.user[SEQ_W],
                '0,
                zero
            );
            if (segment.flush_command >= 0) tie(made, segment.flush_command, segment.flush_plus);
            answers.push_back(made);
          end
          continue;
        end

        if (!tb_window_pkg::tc.responses.exists(key)) begin
          tb_pkg::fail($sformatf("the case has no decoder answer for window %s", key));
          continue;
        end
        response = tb_window_pkg::tc.responses[key];
        due = done.last_cycle + longint'(response.delay);
        made = null;
        case (response.fate)
          "normal", "late", "cut": begin
            made = answer_of(
                key,
                due,
                done.last_cycle,
                COR_BEATS,
                seq,
                done.user[SEQ_W],
                response.converged ? CONVERGED : '0,
                response.cols
            );
          end
          "rejected": begin
            made = answer_of(key, due, done.last_cycle, COR_BEATS, seq, done.user[SEQ_W], REJECTED,
                             response.cols);
          end
          "malformed": begin
            made = answer_of(
                key,
                due,
                done.last_cycle,
                response.length,
                seq,
                done.user[SEQ_W],
                response.converged ? CONVERGED : '0,
                response.cols
            );
          end
          "missing": ;
          default:   tb_pkg::fail($sformatf("window %s: unknown fate %s", key, response.fate));
        endcase

        // A cut correction keeps its first beats and loses its status beat and tlast
        if (made != null) begin
          if (response.fate == "cut") begin
            made.cut  = 1;
            made.data = made.data[0:response.length-1];
            made.user = made.user[0:response.length-1];
          end
          made.stall = response.stall;
          made.age   = response.age;
          if (response.after_command >= 0) tie(made, response.after_command, response.after_plus);
          answers.push_back(made);
        end
        if (response.extra) begin
          made = answer_of(
              {
                key, " extra"
              },
              due,
              done.last_cycle,
              COR_BEATS,
              seq + EXTRA_OFFSET,
              done.user[SEQ_W],
              '0,
              zero
          );
          if (response.after_command >= 0) tie(made, response.after_command, response.after_plus);
          answers.push_back(made);
        end
      end
      tb_window_pkg::answers_waiting = answers.size() + int'(sending);
    end
  end

  // Sender, one correction after the other like the decoder's egress. In the first cycle after
  // a reset with an access, a stray correction is offered unless a cut one is still on the bus.

  task automatic send(input tb_window_pkg::answer_item item);
    sending = 1;
    foreach (item.data[b]) begin
      if (b == item.data.size() - 1 && item.stall > 0) begin
        s_cor_tvalid = 1'b0;
        repeat (item.stall) begin
          @(negedge clk);
          #(DRIVE_DELAY);
        end
      end
      s_cor_tvalid = 1'b1;
      s_cor_tdata = item.data[b];
      s_cor_tuser = item.user[b];
      s_cor_tlast = b == item.data.size() - 1 && !item.cut;
      tb_window_pkg::answer_offer = item.name;
      tb_window_pkg::answer_beat_offer = b;
      do @(posedge clk); while (!s_cor_tready);

      // A tied answer whose first beat misses its age would test another placement
      if (b == 0 && item.age >= 0 && rst_n) begin
        tb_pkg::check(tb_pkg::cycle - item.ended == longint'(item.age), $sformatf(
                      "%s: first beat accepted %0d cycles after its packet, the case needs %0d",
                      item.name,
                      tb_pkg::cycle - item.ended,
                      item.age
                      ));
      end

      // Corrections of packets older than the segment's first window are stale
      if (rst_n && item.counted != tb_window_pkg::epoch()) begin
        item.counted = tb_window_pkg::epoch();
        if (tb_window_pkg::first_window_end < 0 || item.ended < tb_window_pkg::first_window_end)
          tb_window_pkg::stale_corrections++;
      end
      @(negedge clk);
      #(DRIVE_DELAY);
    end
    s_cor_tvalid = 1'b0;
    s_cor_tlast = 1'b0;
    tb_window_pkg::answer_offer = "";
    tb_window_pkg::answer_beat_offer = -1;

    // Reset of the decoder alone after a cut correction
    if (item.cut) begin
      answers.delete();
      ended.delete();
      beats = 0;
    end
    sending = 0;
  endtask

  function automatic bit stray_due();
    return rst_n && !rst_n_sampled && tb_window_pkg::tc.segments[tb_window_pkg::epoch()].access;
  endfunction

  // An answer tied to a host command waits for that command's first response, which the host
  // notes at this falling edge when the response is sampled at the next rising edge
  function automatic bit answer_due(input tb_window_pkg::answer_item item);
    longint response;
    if (item.after_command < 0) return tb_pkg::cycle >= item.due;
    if (tb_window_pkg::host_segment != item.after_segment) return 0;
    if (!tb_window_pkg::host_response.exists(item.after_command)) return 0;
    response = tb_window_pkg::host_response[item.after_command];
    return tb_pkg::cycle >= response + longint'(item.after_plus);
  endfunction

  initial begin
    tb_window_pkg::answer_item item;
    tb_window_pkg::word_t zero[tb_window_pkg::COR_COLS];
    foreach (zero[c]) zero[c] = '0;
    wait (tb_window_pkg::tc != null);
    @(negedge clk);
    #(DRIVE_DELAY);
    forever begin
      if (stray_due())
        send(answer_of("stray", tb_pkg::cycle, -1, COR_BEATS, STRAY_SEQ, 1'b0, '0, zero));
      if (answers.size() > 0 && answer_due(answers[0])) begin
        item = answers.pop_front();
        send(item);
      end else begin
        @(negedge clk);
        #(DRIVE_DELAY);
      end
    end
  end

endmodule
