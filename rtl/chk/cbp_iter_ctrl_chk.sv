// Assertions on the iteration and deadline controller, bound into cbp_iter_ctrl
module cbp_iter_ctrl_chk
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cbp_syn_if.ctrl   syn,
          cbp_cmd_if.ctrl   cmd,
          cbp_check_if.ctrl check,
          cbp_sel_if.ctrl   sel
);

  localparam int unsigned CYC_W = 32;
  localparam int signed NEVER = -1;

  typedef logic signed [CYC_W:0] cycle_t;

  // A room can be negative. The step lengths are signed constants so that every comparison with
  // a room is signed, because one unsigned operand would make a negative room pass.
  localparam logic signed [18:0] OPEN_ROOM = 19'(OPEN_WORST);
  localparam logic signed [18:0] ITER_ROOM = 19'(ITER_WORST);

  cycle_t                    now_q;
  logic                      in_flight_q;
  logic                      decoding_q;
  cycle_t                    take_cycle_q;
  cycle_t                    cn_due_q;
  logic                      cn_due_open_q;
  cycle_t                    cn_end_q;
  logic                      cn_seen_q;
  cycle_t      [ MB_MAX-1:0] row_last_q;
  logic        [ MB_MAX-1:0] row_seen_q;
  logic                      prev_valid_q;
  logic                      prev_pass_q;
  logic                      prev_last_q;
  logic        [  AGE_W-1:0] age_q;
  logic        [       15:0] budget_q;
  logic                      iter_allowed_q;
  logic        [EPOCH_W-1:0] epoch_count_q;

  logic                      cn_first;
  logic                      vn_after_gap;
  logic                      vn_first;
  logic                      vn_seen_q;
  logic                      restart_sweep;
  cycle_t                    rows_ready_at;
  logic                      rows_were_issued;
  logic                      queue_needs;
  logic                      queue_seen_q;
  logic                      queue_counts;
  logic                      restart_allowed;
  logic signed [       18:0] own_room;
  logic signed [       18:0] queue_room;
  logic                      open_allowed;
  logic                      iter_allowed;
  logic                      start_due;
  logic        [EPOCH_W-1:0] epoch_expected;
  logic                      restart_check_q;

  assign cn_first = cmd.cmd.valid && (cmd.cmd.pass == PASS_CN)
      && (!prev_valid_q || prev_last_q || prev_pass_q != PASS_CN);
  assign vn_after_gap = cmd.cmd.valid && (cmd.cmd.pass == PASS_VN)
      && !(prev_valid_q && prev_pass_q == PASS_VN && !prev_last_q);
  assign vn_first = cmd.cmd.valid && (cmd.cmd.pass == PASS_VN) && !vn_seen_q;
  assign restart_sweep = cmd.sweep.valid && (cmd.sweep.kind == SWEEP_RESTART)
      && (cmd.sweep.word == '0);
  assign start_due = syn.valid && !in_flight_q;

  // Epoch count
  // A restart is seen as its first sweep word, which already carries the new epoch, so it is
  // counted in its own cycle.
  assign epoch_expected = epoch_count_q + EPOCH_W'(restart_sweep);

  // Rows of the command on the bus, latest ready cycle
  always_comb begin
    rows_ready_at = cycle_t'(NEVER);
    rows_were_issued = 1'b1;
    for (int tag = 0; tag < 2; tag++) begin
      if (cmd.cmd.row_valid[tag]) begin
        if (!row_seen_q[cmd.cmd.row[tag]]) begin
          rows_were_issued = 1'b0;
        end
        if (row_last_q[cmd.cmd.row[tag]] + cycle_t'(L_CN) > rows_ready_at) begin
          rows_ready_at = row_last_q[cmd.cmd.row[tag]] + cycle_t'(L_CN);
        end
      end
    end
  end

  // Deadline rules, from the captured budget, the decode age and the queued syndrome
  assign queue_needs = syn.valid && !syn.job.all_zero && !syn.job.rejected;

  // A decision counts a syndrome only if it was already queued in the cycle before, so one whose
  // last beat was accepted in the cycle before the decision is left to the next decision.
  assign queue_counts = queue_needs && queue_seen_q;
  assign own_room = ((budget_q >= 16'(RESERVE)) ? 19'(budget_q) - 19'(RESERVE) : '0) - 19'(age_q);
  assign queue_room = 19'(syn.job.settings.budget) - 19'(RESERVE)
      - 19'(syn.job.settings.queue_share)
      - 19'(syn.age);
  assign open_allowed = (own_room >= OPEN_ROOM) && (!queue_counts || queue_room >= OPEN_ROOM);
  assign iter_allowed = (own_room >= ITER_ROOM) && (!queue_counts || queue_room >= ITER_ROOM);
  assign restart_allowed = (own_room >= ITER_ROOM) && (!queue_counts || queue_room >= ITER_ROOM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
      in_flight_q <= 1'b0;
      decoding_q <= 1'b0;
      take_cycle_q <= '0;
      cn_due_q <= cycle_t'(NEVER);
      cn_due_open_q <= 1'b0;
      cn_end_q <= cycle_t'(NEVER);
      cn_seen_q <= 1'b0;
      row_last_q <= '0;
      row_seen_q <= '0;
      prev_valid_q <= 1'b0;
      prev_pass_q <= 1'b0;
      prev_last_q <= 1'b0;
      age_q <= '0;
      budget_q <= '0;
      iter_allowed_q <= 1'b0;
      queue_seen_q <= 1'b0;
      vn_seen_q <= 1'b0;
      epoch_count_q <= '0;
      restart_check_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      epoch_count_q <= epoch_expected + EPOCH_W'(syn.take || sel.stop);
      age_q <= age_inc(age_q);
      iter_allowed_q <= restart_allowed;
      queue_seen_q <= syn.valid && !syn.take;
      prev_valid_q <= cmd.cmd.valid;
      prev_pass_q <= cmd.cmd.pass;
      prev_last_q <= cmd.cmd.pass_last;
      if (syn.take) begin
        in_flight_q <= 1'b1;
        take_cycle_q <= now_q;
        age_q <= age_inc(syn.age);
        budget_q <= syn.job.settings.budget;
        decoding_q <= !syn.job.all_zero && !syn.job.rejected;
        cn_due_q <= (syn.job.all_zero || syn.job.rejected) ? cycle_t'(NEVER)
            : now_q + cycle_t'(D_INIT);
        cn_due_open_q <= 1'b1;
        cn_seen_q <= 1'b0;
      end
      if (sel.handoff) begin
        in_flight_q <= 1'b0;
      end
      if (sel.stop) begin
        decoding_q <= 1'b0;
        cn_due_q   <= cycle_t'(NEVER);
      end
      // The first check after a restart sweep is from the pass that builds row states only
      if (restart_sweep) begin
        restart_check_q <= 1'b1;
      end else if (check.valid) begin
        restart_check_q <= 1'b0;
      end
      if (restart_sweep) begin
        cn_due_q <= now_q + cycle_t'(D_RESTART - 1);
        cn_due_open_q <= 1'b0;
      end
      if (cmd.cmd.valid && cmd.cmd.pass == PASS_VN && cmd.cmd.pass_last) begin
        cn_due_q <= now_q + cycle_t'(L_VN);
        cn_due_open_q <= 1'b0;
      end
      if (cmd.cmd.valid && cmd.cmd.pass == PASS_VN) begin
        vn_seen_q <= 1'b1;
      end
      if (cn_first) begin
        vn_seen_q  <= 1'b0;
        row_seen_q <= '0;
        cn_seen_q  <= 1'b1;
      end
      if (cmd.cmd.valid && cmd.cmd.pass == PASS_CN) begin
        for (int tag = 0; tag < 2; tag++) begin
          if (cmd.cmd.row_valid[tag] && cmd.cmd.last[tag]) begin
            row_last_q[cmd.cmd.row[tag]] <= now_q;
            row_seen_q[cmd.cmd.row[tag]] <= 1'b1;
          end
        end
        if (cmd.cmd.pass_last) begin
          cn_end_q <= now_q;
        end
      end
    end
  end

  // Decode start and handoff
  one_take_per_decode :
  assert property (@(posedge clk) disable iff (!rst_n) syn.take |-> !in_flight_q);
  take_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) start_due |-> syn.take);
  start_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) sel.start == start_due);

  // Epochs
  epoch_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) syn.take |=> cmd.epoch != $past(cmd.epoch));
  epoch_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n) sel.stop |=> cmd.epoch != $past(cmd.epoch));
  epoch_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart_sweep |-> cmd.epoch != $past(
      cmd.epoch
  ));
  command_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.cmd.valid |-> cmd.cmd.epoch == epoch_expected);

  // Pass starts
  cn_start_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) cn_first |-> now_q == cn_due_q);
  cn_start_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (now_q == cn_due_q) && decoding_q && !cn_due_open_q && !sel.stop |-> cn_first);
  cn_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.cmd.valid && cmd.cmd.pass == PASS_CN && !cmd.cmd.pass_last
      |=> cmd.cmd.valid && cmd.cmd.pass == PASS_CN);
  vn_rows_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.cmd.valid && cmd.cmd.pass == PASS_VN |-> rows_were_issued && now_q >= rows_ready_at);
  vn_no_idle_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      vn_after_gap |-> now_q == cn_end_q + 1 || now_q == rows_ready_at);

  // Deadline
  open_within_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) cn_first && !cn_seen_q |-> open_allowed);
  iteration_within_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      vn_first |-> iter_allowed && now_q > cn_end_q);
  restart_within_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) restart_sweep |-> iter_allowed_q);
  command_before_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.cmd.valid |-> own_room > 0);

  // Stop
  stop_at_check_or_open_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.stop |-> decoding_q && (check.valid || !cn_seen_q && now_q == take_cycle_q + 16));
  candidate_at_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.cand_valid |-> check.valid && decoding_q && check.epoch == epoch_count_q
      && !restart_check_q);
  no_command_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) sel.stop |=> !cmd.cmd.valid);

  // Antecedents
  one_take_per_decode_armed :
  cover property (@(posedge clk) disable iff (!rst_n) syn.take);
  take_when_due_armed :
  cover property (@(posedge clk) disable iff (!rst_n) start_due);
  epoch_at_start_armed :
  cover property (@(posedge clk) disable iff (!rst_n) syn.take);
  epoch_at_stop_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.stop);
  epoch_at_restart_armed :
  cover property (@(posedge clk) disable iff (!rst_n) restart_sweep);
  command_epoch_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd.cmd.valid);
  cn_start_on_time_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cn_first);
  cn_start_not_missed_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      (now_q == cn_due_q) && decoding_q && !cn_due_open_q && !sel.stop);
  cn_back_to_back_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd.cmd.valid && cmd.cmd.pass == PASS_CN && !cmd.cmd.pass_last);
  vn_rows_ready_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd.cmd.valid && cmd.cmd.pass == PASS_VN);
  vn_no_idle_wait_armed :
  cover property (@(posedge clk) disable iff (!rst_n) vn_after_gap);
  open_within_deadline_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cn_first && !cn_seen_q);
  iteration_within_deadline_armed :
  cover property (@(posedge clk) disable iff (!rst_n) vn_first);
  restart_within_deadline_armed :
  cover property (@(posedge clk) disable iff (!rst_n) restart_sweep);
  command_before_cutoff_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd.cmd.valid);
  stop_at_check_or_open_cut_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.stop);
  candidate_at_check_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.cand_valid);
  no_command_after_stop_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.stop);

endmodule
