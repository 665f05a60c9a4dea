// End-to-end assertions of the front end, bound into cbp_window_top. These are the properties
// that dv/formal proves at small sizes. The checker keeps its own list of the windows sent on
// m_syn and checks the commit stream, the ring writes of the intake and the commit latency
// against it.
module cbp_window_top_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     m_syn_tvalid,
    input logic                     m_syn_tready,
    input logic                     m_syn_tlast,
    // Whole words and structs come in and only the fields under check are read
    // verilator lint_off UNUSEDSIGNAL
    input logic [   SYN_USER_W-1:0] m_syn_tuser,
    input logic                     m_commit_tvalid,
    input logic                     m_commit_tready,
    input logic [       AXIS_W-1:0] m_commit_tdata,
    input logic                     m_commit_tlast,
    input logic [COMMIT_USER_W-1:0] m_commit_tuser,
    input logic                     s_rnd_tvalid,
    input logic                     s_rnd_tready,
    input logic                     s_rnd_tlast,

    input cbp_window_geom_t   geom,
    input cbp_window_flight_t flight_window,

    input logic               [     TYPES-1:0][1:0] store_state,
    input logic                                     handoff,
    input cbp_window_status_t                       handoff_status,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                     write_en,
    input logic                                     write_type,
    input logic               [RING_ROW_W-1:0]      write_round,
    input logic               [      RB_W-1:0]      write_row
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned AGE_W = 10;
  localparam int unsigned COMMIT_BEAT_W = 5;
  localparam logic [COMMIT_BEAT_W-1:0] STATUS_BEAT = COMMIT_BEAT_W'(FRAME_BLOCKS);
  localparam logic [1:0] STORE_WAIT = 2'd1;
  localparam logic [1:0] STORE_TAKING = 2'd2;

  typedef struct packed {
    logic             win_type;
    logic [SEQ_W-1:0] seq;
    logic [AGE_W-1:0] age;
    logic             stalled;
  } sent_t;

  // Windows sent, oldest first. The first packet after reset is the flush packet.
  logic                                                syn_accept;
  logic                                                syn_in_packet_q;
  logic               [        SEQ_W-1:0]              syn_seq_q;
  logic               [        SEQ_W-1:0]              packet_seq;
  logic                                                flush_done_q;
  logic                                                window_end;
  sent_t              [        DEPTH-1:0]              sent_q;
  logic               [      COUNT_W-1:0]              count_q;

  // Commit stream
  logic                                                commit_accept;
  logic                                                commit_end;
  logic               [COMMIT_BEAT_W-1:0]              commit_beat_q;
  cbp_window_status_t                                  commit_status;
  logic               [        TYPES-1:0][ROUND_W-1:0] first_ref_q;
  logic               [        SEQ_W-1:0]              head_seq;
  logic                                                head_type;

  assign syn_accept = m_syn_tvalid && m_syn_tready;
  assign packet_seq = syn_in_packet_q ? syn_seq_q : m_syn_tuser[SEQ_W-1:0];
  assign window_end = syn_accept && m_syn_tlast && flush_done_q;
  assign commit_accept = m_commit_tvalid && m_commit_tready;
  assign commit_end = commit_accept && m_commit_tlast;
  assign commit_status = cbp_window_status_t'(m_commit_tdata);
  assign head_seq = sent_q[0].seq;
  assign head_type = sent_q[0].win_type;

  // Commit latency. A window is eligible once it and every window sent before it are decided,
  // which for the youngest window of a type means its store entry no longer waits for or takes
  // a correction. The bound allows one packet in the egress and one older commit ahead of it.
  logic [DEPTH-1:0] decided;
  logic [DEPTH-1:0] eligible;
  logic [AGE_W-1:0] walk_time;
  logic [AGE_W-1:0] latency;

  always_comb begin
    logic [TYPES-1:0] youngest_seen;
    logic all_before;
    youngest_seen = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      decided[i] = 1'b1;
      if (i < int'(count_q) && !youngest_seen[sent_q[i].win_type]) begin
        youngest_seen[sent_q[i].win_type] = 1'b1;
        if (store_state[sent_q[i].win_type] == STORE_WAIT ||
            store_state[sent_q[i].win_type] == STORE_TAKING) begin
          decided[i] = 1'b0;
        end
      end
    end
    all_before = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      all_before  = all_before && (i < int'(count_q)) && decided[i];
      eligible[i] = all_before;
    end
  end

  always_comb begin
    logic [TYPES-1:0][AGE_W-1:0] type_time;
    for (int t = 0; t < TYPES; t++) begin
      type_time[t] = AGE_W'(geom.len[t]) + AGE_W'(geom.w - geom.c) * AGE_W'(geom.rb[t]) + 6;
    end
    walk_time = (type_time[TYPE_X] > type_time[TYPE_Z]) ? type_time[TYPE_X] : type_time[TYPE_Z];
    latency = ((walk_time + 1 > 24) ? walk_time + 1 : AGE_W'(24)) +
        ((walk_time + 1 > 25) ? walk_time + 1 : AGE_W'(25)) + 26;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_in_packet_q <= 1'b0;
      syn_seq_q <= '0;
      flush_done_q <= 1'b0;
      sent_q <= '0;
      count_q <= '0;
      commit_beat_q <= '0;
      first_ref_q <= '0;
    end else begin
      sent_t [  DEPTH-1:0] sent_next;
      logic  [COUNT_W-1:0] count_next;

      if (syn_accept) begin
        syn_in_packet_q <= !m_syn_tlast;
        if (!syn_in_packet_q) syn_seq_q <= m_syn_tuser[SEQ_W-1:0];
        if (m_syn_tlast) flush_done_q <= 1'b1;
      end

      if (commit_accept) begin
        commit_beat_q <= m_commit_tlast ? '0 : commit_beat_q + 1'b1;
      end
      if (commit_end) begin
        first_ref_q[commit_status.win_type] <= commit_status.final_commit ? '0 :
            first_ref_q[commit_status.win_type] + ROUND_W'(geom.c);
      end

      sent_next = sent_q;
      for (int i = 0; i < DEPTH; i++) begin
        if (eligible[i]) begin
          if (!(&sent_next[i].age)) sent_next[i].age = sent_q[i].age + 1'b1;
          if (!m_commit_tready) sent_next[i].stalled = 1'b1;
        end
      end
      count_next = count_q;
      if (commit_end && count_q != '0) begin
        for (int i = 0; i < DEPTH - 1; i++) sent_next[i] = sent_next[i+1];
        sent_next[DEPTH-1] = '0;
        count_next = count_next - 1'b1;
      end
      if (window_end && count_next < COUNT_W'(DEPTH)) begin
        sent_next[count_next[1:0]] = '{
            win_type: flight_window.win_type,
            seq: packet_seq,
            age: '0,
            stalled: 1'b0
        };
      end
      if (window_end) count_next = count_next + 1'b1;
      sent_q  <= sent_next;
      count_q <= count_next;
    end
  end

  // Ring rounds of the intake. Rounds are numbered by the first beats seen on s_rnd, and the base
  // of each type moves by the rounds of every commit handed to the egress. A type that is not
  // decoded has committed every round. Its base matters only once a geometry write decodes it,
  // when no round is under way, so the rounds started stand for the rounds admitted.
  logic                             rnd_accept;
  logic                             rnd_in_round_q;
  logic                             rnd_first_beat;
  logic [ ROUND_W-1:0]              rounds_started_q;
  logic [ ROUND_W-1:0]              current_round;
  logic [   TYPES-1:0][   RB_W-1:0] rows_written_q;
  logic [   TYPES-1:0][ROUND_W-1:0] base_ref_q;
  logic [ ROUND_W-1:0]              held;
  logic [ROUNDS_W-1:0]              capacity;
  logic [    RB_W-1:0]              rb_max;
  logic                             live_hit;

  assign rnd_accept = s_rnd_tvalid && s_rnd_tready;
  assign rnd_first_beat = rnd_accept && !rnd_in_round_q;
  assign current_round = rnd_first_beat ? rounds_started_q : rounds_started_q - 1'b1;
  assign held = current_round - base_ref_q[write_type];
  assign rb_max = (geom.rb[TYPE_X] > geom.rb[TYPE_Z]) ? geom.rb[TYPE_X] : geom.rb[TYPE_Z];
  assign capacity = ring_capacity(rb_max);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rnd_in_round_q <= 1'b0;
      rounds_started_q <= '0;
      rows_written_q <= '0;
      base_ref_q <= '0;
    end else begin
      if (rnd_accept) rnd_in_round_q <= !s_rnd_tlast;
      if (rnd_first_beat) begin
        rounds_started_q <= rounds_started_q + 1'b1;
        rows_written_q   <= '0;
      end
      if (write_en) begin
        rows_written_q[write_type] <= (rnd_first_beat ? '0 : rows_written_q[write_type]) + 1'b1;
      end
      for (int t = 0; t < TYPES; t++) begin
        if (geom.rb[t] == '0) begin
          base_ref_q[t] <= rounds_started_q;
        end else if (handoff && handoff_status.win_type == 1'(t)) begin
          base_ref_q[t] <= base_ref_q[t] + ROUND_W'(handoff_status.rounds);
        end
      end
    end
  end

  function automatic logic [RING_ROW_W-1:0] place(
      input logic [ROUND_W-1:0] round, input logic [RB_W-1:0] row, input logic [RB_W-1:0] rb);
    return RING_ROW_W'(round * ROUND_W'(rb) + ROUND_W'(row));
  endfunction

  // Ring place the intake addresses, (round * RB + row) mod 32
  logic [RING_ROW_W-1:0] write_place;

  assign write_place = place(ROUND_W'(write_round), write_row, geom.rb[write_type]);

  // Rows of the rounds from the base to the one before the current round, then the rows the
  // current round has written so far
  always_comb begin
    live_hit = 1'b0;
    for (int d = 0; d < RING_ROWS; d++) begin
      for (int j = 0; j < RB_MAX; j++) begin
        if (ROUND_W'(d) < held && j < int'(geom.rb[write_type]) && place(
                base_ref_q[write_type] + ROUND_W'(d), RB_W'(j), geom.rb[write_type]
            ) == write_place) begin
          live_hit = 1'b1;
        end
      end
    end
    for (int j = 0; j < RB_MAX; j++) begin
      if (!rnd_first_beat && j < int'(rows_written_q[write_type]) && place(
              current_round, RB_W'(j), geom.rb[write_type]
          ) == write_place) begin
        live_hit = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Commits in send order, one per window
  windows_bounded :
  assert property (count_q < COUNT_W'(DEPTH))
  else $error("more windows sent than the front end can hold uncommitted");

  commit_has_window :
  assert property (m_commit_tvalid |-> count_q != '0)
  else $error("commit packet with no window sent and uncommitted");

  commit_status_last :
  assert property (m_commit_tvalid |-> m_commit_tlast == (commit_beat_q == STATUS_BEAT) &&
      m_commit_tuser[0] == m_commit_tlast)
  else $error("commit status beat not exactly the 25th beat");

  commit_window_order :
  assert property (m_commit_tvalid && m_commit_tlast |-> commit_status.seq == head_seq &&
      commit_status.win_type == head_type)
  else $error("commit packet does not belong to the oldest window sent");

  commit_first_round :
  assert property (m_commit_tvalid && m_commit_tlast |->
      commit_status.first_round == first_ref_q[head_type] && commit_status.zero == '0)
  else $error("commit first round is not its window's");

  commit_rounds :
  assert property (m_commit_tvalid && m_commit_tlast |-> (commit_status.final_commit ?
      (commit_status.rounds != '0 && commit_status.rounds <= geom.c) :
      (commit_status.rounds == geom.c)) && !(commit_status.lost && commit_status.converged))
  else $error("commit rounds or flags out of range");

  // Intake writes land on free ring rows only
  ring_write_free :
  assert property (write_en |-> geom.rb[write_type] != '0 && held < ROUND_W'(capacity) && !live_hit)
  else $error("intake writes a ring row of a round not yet committed");

  // Decided windows leave within the latency bound while m_commit_tready is high
  for (genvar i = 0; i < DEPTH; i++) begin : g_latency
    decided_leaves :
    assert property (eligible[i] && !sent_q[i].stalled && m_commit_tready |->
        sent_q[i].age < latency - 1 || (i == 0 && commit_end))
    else $error("decided window not committed within %0d cycles", latency);
  end

  // Antecedents
  commit_has_window_antecedent :
  cover property (m_commit_tvalid);
  commit_status_last_antecedent :
  cover property (m_commit_tvalid);
  commit_window_order_antecedent :
  cover property (m_commit_tvalid && m_commit_tlast);
  commit_first_round_antecedent :
  cover property (m_commit_tvalid && m_commit_tlast);
  commit_rounds_antecedent :
  cover property (m_commit_tvalid && m_commit_tlast);
  ring_write_free_antecedent :
  cover property (write_en);

  // Place 3 needs four windows uncommitted, which windows_bounded rules out
  decided_leaves_0_antecedent :
  cover property (eligible[0] && !sent_q[0].stalled && m_commit_tready);
  decided_leaves_1_antecedent :
  cover property (eligible[1] && !sent_q[1].stalled && m_commit_tready);
  decided_leaves_2_antecedent :
  cover property (eligible[2] && !sent_q[2].stalled && m_commit_tready);
  decided_leaves_3_antecedent :
  cover property (eligible[3] && !sent_q[3].stalled && m_commit_tready);

endmodule
