// Assertions on the commit engine, bound into cbp_window_commit. The checker keeps its own list
// of windows in flight and decides from the correction stream and the timers which of them are
// lost, one cycle behind the port as the engine does.
module cbp_window_commit_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic [    AXIS_W-1:0] s_cor_tdata,
    input logic                  s_cor_tlast,
    // Whole beats and structs come in and only the fields under check are read
    // verilator lint_off UNUSEDSIGNAL
    input logic [COR_USER_W-1:0] s_cor_tuser,

    input cbp_window_geom_t                 geom,
    input logic             [TIMEOUT_W-1:0] timeout,

    input logic                           flight_push,
    input cbp_window_flight_t             flight_window,
    input logic                           flight_draining,
    input logic               [TYPES-1:0] flight_in_flight,

    // verilator lint_on UNUSEDSIGNAL

    input logic [  TYPES-1:0][ROUND_W-1:0] base,
    input logic [ROUND_W-1:0]              admitted,

    input logic             table_re,
    input logic             table_type,
    input logic [LEN_W-1:0] table_index,

    input logic                  update_en,
    input logic                  update_type,
    input logic [RING_ROW_W-1:0] update_round,
    input logic [      RB_W-1:0] update_row,

    input logic                                  packet_valid,
    input logic                                  packet_ready,
    input lanes_t             [FRAME_BLOCKS-1:0] packet_frame,
    input cbp_window_status_t                    packet_status,

    input logic [      1:0] ev_lost,
    input logic             ev_drained,
    input logic             ev_timeout,
    input logic             ev_store_timeout,
    input logic             ev_rejected,
    input logic             ev_skipped,
    input logic             ev_unmatched,
    input logic             ev_malformed,
    input logic [TYPES-1:0] in_flight
);

  localparam int unsigned ELAPSED_W = TIMEOUT_W + 1;
  localparam int unsigned LENGTH_W = 6;
  localparam logic [LENGTH_W-1:0] COR_LENGTH = LENGTH_W'(COR_COLS + 1);
  localparam logic [ELAPSED_W-1:0] STORE_GRACE = ELAPSED_W'(COR_COLS);

  // One window in flight as the checker sees it
  typedef struct packed {
    cbp_window_flight_t   window;
    logic                 taken;
    logic                 complete;
    logic                 lost;
    logic                 converged;
    logic [ELAPSED_W-1:0] elapsed;
  } entry_t;

  // Correction beat, one cycle behind the port
  logic                                 cor_valid_q;
  logic                                 cor_last_q;
  logic   [     SEQ_W-1:0]              cor_seq_q;
  logic                                 cor_converged_q;
  logic                                 cor_rejected_q;
  logic                                 cor_draining_q;

  // Correction in progress
  logic                                 open_q;
  logic                                 open_take_q;
  logic                                 open_slot_q;
  logic   [  LENGTH_W-1:0]              length_q;

  // Windows in send order, slot 0 oldest
  entry_t [           1:0]              list_q;
  logic   [           1:0]              count_q;
  entry_t [           1:0]              list_next;

  // Walk of the oldest window
  logic   [     LEN_W-1:0]              reads_q;
  logic   [     WIN_W-1:0]              update_round_q;
  logic   [      RB_W-1:0]              update_row_q;
  logic   [           4:0]              updates_q;
  logic   [     TYPES-1:0][ROUND_W-1:0] base_ref_q;
  logic   [     TYPES-1:0][ROUND_W-1:0] base_expected;

  logic                                 first;
  logic   [           1:0]              match;
  logic                                 take;
  logic                                 take_slot;
  logic                                 skip;
  logic                                 waiting_slot;
  logic                                 waiting_any;
  logic                                 expire;
  logic   [           1:0]              late;
  logic   [           1:0]              undecided;
  logic   [ TIMEOUT_W-1:0]              timeout_q;
  logic                                 timeout_lowered;
  logic   [           1:0]              lowered_q;
  logic                                 lowered_recently;
  logic                                 store_end;
  logic                                 store_slot;
  logic   [  LENGTH_W-1:0]              length_now;
  logic                                 handoff;
  // verilator lint_off UNUSEDSIGNAL
  // The timer of the head and the high bit of the count are not needed here
  entry_t                               head;
  logic   [           1:0]              count_after_pop;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 head_type;
  logic   [           7:0]              updates_expected;
  logic   [     WIN_W-1:0]              head_rounds;
  logic   [RING_ROW_W-1:0]              update_round_expected;
  logic   [           1:0][  TYPES-1:0] types_held;
  logic                                 frame_zero;

  assign handoff = packet_valid & packet_ready;
  assign head = list_q[0];
  assign head_type = head.window.win_type;
  assign head_rounds = head.window.real_rounds;
  assign frame_zero = (packet_frame == '0);

  // Correction matching, the first beat picks a window that has none yet
  assign first = cor_valid_q & ~open_q;
  assign length_now = !open_q ? LENGTH_W'(1) : (&length_q) ? length_q : length_q + 1'b1;

  for (genvar slot = 0; slot < 2; slot++) begin : g_match
    assign match[slot] = first && !cor_draining_q && (count_q > 2'(slot)) &&
        !list_q[slot].taken && !list_q[slot].lost && (list_q[slot].window.seq == cor_seq_q);
  end

  assign take = |match;
  assign take_slot = match[0] ? 1'b0 : 1'b1;
  assign skip = take && take_slot && !list_q[0].taken && !list_q[0].lost;
  assign store_end = cor_valid_q && cor_last_q && (take || (open_q && open_take_q));
  assign store_slot = first ? take_slot : open_slot_q;

  // Time-out of the oldest window still waiting for a correction
  always_comb begin
    waiting_any  = 1'b0;
    waiting_slot = 1'b0;
    if (count_q != '0 && !list_q[0].taken && !list_q[0].lost) begin
      waiting_any = 1'b1;
    end else if (count_q == 2'd2 && !list_q[1].taken && !list_q[1].lost) begin
      waiting_any  = 1'b1;
      waiting_slot = 1'b1;
    end
  end

  assign expire = waiting_any && (list_q[waiting_slot].elapsed > ELAPSED_W'(timeout)) &&
      !match[waiting_slot] && !(skip && !waiting_slot);

  // Time-out of a taken correction without its tlast by TIMEOUT + 24 cycles
  for (genvar slot = 0; slot < 2; slot++) begin : g_late
    assign undecided[slot] = (count_q > 2'(slot)) && !list_q[slot].complete && !list_q[slot].lost;
    assign late[slot] = undecided[slot] && list_q[slot].taken &&
        (list_q[slot].elapsed > ELAPSED_W'(timeout) + STORE_GRACE) &&
        !(store_end && store_slot == 1'(slot));
  end

  // TIMEOUT lowered in this cycle or one of the two before
  assign timeout_lowered = (timeout < timeout_q);
  assign lowered_recently = timeout_lowered || (|lowered_q);

  // Walk and ring update expected of an applied window
  assign updates_expected = (head_rounds > geom.c) ?
      8'(head_rounds - geom.c) * 8'(geom.rb[head_type]) : '0;
  assign update_round_expected = head.window.base[RING_ROW_W-1:0] + RING_ROW_W'(update_round_q);

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      types_held[slot] = '0;
      if (count_q > 2'(slot)) begin
        types_held[slot][list_q[slot].window.win_type] = 1'b1;
      end
    end
  end

  // List after this cycle's correction events, the hand-off and the push
  always_comb begin
    list_next = list_q;
    for (int slot = 0; slot < 2; slot++) begin
      if (!(&list_next[slot].elapsed)) begin
        list_next[slot].elapsed = list_q[slot].elapsed + 1'b1;
      end
    end
    if (take) begin
      list_next[take_slot].taken = 1'b1;
    end
    if (skip) begin
      list_next[0].lost = 1'b1;
    end
    if (expire) begin
      list_next[waiting_slot].lost = 1'b1;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (late[slot]) begin
        list_next[slot].lost = 1'b1;
      end
    end
    if (store_end) begin
      list_next[store_slot].complete = 1'b1;
      list_next[store_slot].lost = (length_now != COR_LENGTH) || cor_rejected_q;
      list_next[store_slot].converged = (length_now == COR_LENGTH) && cor_converged_q;
    end
    if (handoff) begin
      list_next[0] = list_next[1];
      list_next[1] = '0;
    end
    if (flight_push) begin
      list_next[count_after_pop[0]] = '{
          window: flight_window,
          taken: 1'b0,
          complete: 1'b0,
          lost: 1'b0,
          converged: 1'b0,
          elapsed: ELAPSED_W'(1)
      };
    end
  end

  assign count_after_pop = count_q - 2'(handoff);

  // Reference state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cor_valid_q <= 1'b0;
      cor_last_q <= 1'b0;
      cor_seq_q <= '0;
      cor_converged_q <= 1'b0;
      cor_rejected_q <= 1'b0;
      cor_draining_q <= 1'b0;
      timeout_q <= '0;
      lowered_q <= '0;
      open_q <= 1'b0;
      open_take_q <= 1'b0;
      open_slot_q <= 1'b0;
      length_q <= '0;
      list_q <= '0;
      count_q <= '0;
    end else begin
      cor_valid_q <= s_cor_tvalid && s_cor_tready;
      cor_last_q <= s_cor_tlast;
      cor_seq_q <= s_cor_tuser[SEQ_W-1:0];
      cor_converged_q <= s_cor_tdata[COR_CONVERGED];
      cor_rejected_q <= s_cor_tdata[COR_REJECTED];
      cor_draining_q <= flight_draining;
      timeout_q <= timeout;
      lowered_q <= {lowered_q[0], timeout_lowered};

      if (cor_valid_q) begin
        open_q   <= !cor_last_q;
        length_q <= length_now;
        if (first) begin
          open_take_q <= take;
        end
      end
      if (|late) begin
        open_take_q <= 1'b0;
      end

      // A correction open for the younger window follows it to slot 0 at the hand-off
      if (handoff) begin
        open_slot_q <= 1'b0;
      end else if (first) begin
        open_slot_q <= take_slot;
      end

      list_q  <= list_next;
      count_q <= count_q + 2'(flight_push) - 2'(handoff);
    end
  end

  // Walk bookkeeping, cleared at every hand-off
  always_ff @(posedge clk) begin
    if (!rst_n || handoff) begin
      reads_q <= '0;
      update_round_q <= '0;
      update_row_q <= '0;
      updates_q <= '0;
    end else begin
      if (table_re) begin
        reads_q <= reads_q + 1'b1;
      end
      if (update_en) begin
        updates_q <= updates_q + 1'b1;
        if (update_row_q + 1'b1 == geom.rb[head_type]) begin
          update_row_q   <= '0;
          update_round_q <= update_round_q + 1'b1;
        end else begin
          update_row_q <= update_row_q + 1'b1;
        end
      end
    end
  end

  // Base rounds, which move by K at the hand-off
  for (genvar t = 0; t < TYPES; t++) begin : g_base
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        base_ref_q[t] <= '0;
      end else if (geom.rb[t] == '0) begin
        base_ref_q[t] <= admitted;
      end else if (handoff && head_type == 1'(t)) begin
        base_ref_q[t] <= base_ref_q[t] + ROUND_W'(head.window.commit_rounds);
      end
    end
  end

  for (genvar t = 0; t < TYPES; t++) begin : g_base_expected
    assign base_expected[t] = (geom.rb[t] == '0) ? admitted : base_ref_q[t];
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Corrections are never back-pressured, and none is taken in reset
  cor_ready_outside_reset :
  assert property (disable iff (1'b0) s_cor_tready == rst_n)
  else $error("s_cor_tready differs from the inverse of reset");

  packet_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !packet_valid)
  else $error("commit packet offered in reset");

  // Windows in flight
  one_window_per_type :
  assert property (flight_push |-> count_q < 2'd2 &&
      !(types_held[0][flight_window.win_type] || types_held[1][flight_window.win_type]))
  else $error("second window of a type pushed, or more than two in flight");

  in_flight_matches_list :
  assert property (in_flight == (types_held[0] | types_held[1]) && flight_in_flight == in_flight)
  else $error("in-flight bits differ from the windows sent and not committed");

  // Commits in send order, one per window sent
  handoff_has_window :
  assert property (handoff |-> count_q != '0 && (head.complete || head.lost))
  else $error("commit packet with no decided window in flight");

  handoff_fields :
  assert property (handoff |-> packet_status.seq == head.window.seq &&
      packet_status.win_type == head_type &&
      packet_status.first_round == head.window.first_round &&
      packet_status.rounds == head.window.commit_rounds &&
      packet_status.final_commit == head.window.final_commit && packet_status.zero == '0)
  else $error("commit status does not belong to the oldest window in flight");

  handoff_outcome :
  assert property (handoff |-> packet_status.lost == head.lost &&
      packet_status.converged == (!head.lost && head.converged))
  else $error("lost or converged flag differs from the correction stream");

  lost_frame_zero :
  assert property (handoff && head.lost |-> frame_zero)
  else $error("frame flips in the commit of a lost window");

  packet_held :
  assert property (packet_valid && !packet_ready |=> packet_valid && $stable(
      packet_status
  ) && $stable(
      packet_frame
  ))
  else $error("commit packet changed or withdrawn before the egress took it");

  // The walk reads every used entry of the table once, in order, for an applied window only
  table_read_order :
  assert property (table_re |-> count_q != '0 && !head.lost && head.complete &&
      table_type == head_type && table_index == reads_q &&
      reads_q < geom.len[head_type])
  else $error("table read out of order, repeated, past LEN or for a lost window");

  table_read_all :
  assert property (handoff |-> reads_q == (head.lost ? '0 : geom.len[head_type]))
  else $error("commit without exactly one read of every used table entry");

  // Ring update of rounds C to R - 1 of an applied window
  update_rows :
  assert property (update_en |-> count_q != '0 && !head.lost && update_type == head_type &&
      5'(update_round_q) + 5'(geom.c) < 5'(head_rounds) && update_row_q < geom.rb[head_type] &&
      update_row == update_row_q &&
      update_round == update_round_expected + RING_ROW_W'(geom.c))
  else $error("ring update outside rounds C to R - 1 of the window being committed");

  update_count :
  assert property (handoff |-> 8'(updates_q) == (head.lost ? '0 : updates_expected))
  else $error("commit without exactly one update of every boundary row");

  no_walk_while_idle :
  assert property (count_q == '0 |-> !table_re && !update_en && !packet_valid)
  else $error("walk activity with no window in flight");

  // Base rounds
  base_follows_commits :
  assert property (base == base_expected)
  else $error("base round differs from the sum of committed rounds");

  // Events, in the cycle the engine handles the beat
  drain_events :
  assert property (ev_drained == (first && !take) &&
      ev_unmatched == (first && !take && !cor_draining_q))
  else $error("drained or unmatched event differs from the correction stream");

  loss_events :
  assert property (ev_skipped == skip && ev_timeout == expire && ev_store_timeout == (|late) &&
      ev_rejected == (store_end && length_now == COR_LENGTH && cor_rejected_q) &&
      ev_malformed == (store_end && length_now != COR_LENGTH))
  else $error("loss event differs from the correction stream");

  lost_event :
  assert property (ev_lost == 2'(handoff && head.lost))
  else $error("lost event differs from the commit of a lost window");

  // Every window is decided within TIMEOUT + 25 cycles of its last syndrome beat, by TIMEOUT as
  // it reads in each cycle. A lowered TIMEOUT can leave windows past that limit, and they may
  // stay undecided for two cycles after the one it is lowered in, because only the oldest waiting
  // window times out in a cycle and a correction starting meanwhile is still taken.
  for (genvar slot = 0; slot < 2; slot++) begin : g_decided
    decided_in_time :
    assert property (undecided[slot] && !lowered_recently |->
        list_q[slot].elapsed <= ELAPSED_W'(timeout) + STORE_GRACE + 1'b1)
    else $error("window undecided past TIMEOUT + 25 cycles");
  end

  // Antecedents
  packet_quiet_in_reset_antecedent :
  cover property (disable iff (1'b0) !rst_n);
  one_window_per_type_antecedent :
  cover property (flight_push);
  handoff_has_window_antecedent :
  cover property (handoff);
  handoff_fields_antecedent :
  cover property (handoff);
  handoff_outcome_antecedent :
  cover property (handoff);
  lost_frame_zero_antecedent :
  cover property (handoff && head.lost);
  packet_held_antecedent :
  cover property (packet_valid && !packet_ready);
  table_read_order_antecedent :
  cover property (table_re);
  table_read_all_antecedent :
  cover property (handoff);
  update_rows_antecedent :
  cover property (update_en);
  update_count_antecedent :
  cover property (handoff);
  no_walk_while_idle_antecedent :
  cover property (count_q == '0);
  decided_in_time_0_antecedent :
  cover property (undecided[0] && !lowered_recently);
  decided_in_time_1_antecedent :
  cover property (undecided[1] && !lowered_recently);

endmodule
