// Iteration and deadline controller. It starts each decode, walks the ordering for every check-node
// and variable-node pass, waits for row-ready bits before each variable-node beat, and decides
// legs, restarts and the stop from the check results and the deadline. Commands leave from a
// register one cycle after they are decided, so a step that starts in cycle D is decided in D - 1.
module cbp_iter_ctrl
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
          cbp_syn_if.ctrl   syn,
          cbp_tbl_if.ctrl   tbl,
          cbp_cmd_if.ctrl   cmd,
          cbp_check_if.ctrl check,
          cbp_sel_if.ctrl   sel,
          cbp_csr_if.ctrl   csr,
          cbp_trace_if.ctrl trace
);

  localparam int unsigned WAIT_W = 4;
  localparam int unsigned TIMER_W = 3;
  localparam logic [WAIT_W-1:0] WAIT_OPEN = WAIT_W'(D_INIT - 2);
  localparam logic [WAIT_W-1:0] WAIT_RESTART = WAIT_W'(D_RESTART - 2);
  localparam logic [WAIT_W-1:0] WAIT_NEXT_CN = WAIT_W'(L_VN - 1);
  localparam logic [TIMER_W-1:0] CUT_PRED = TIMER_W'(L_CHK - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIRECT,
    ST_RUN,
    ST_OPEN_CUT,
    ST_DONE
  } state_e;

  typedef enum logic [2:0] {
    SEQ_OFF,
    SEQ_CN_WAIT,
    SEQ_CN,
    SEQ_VN,
    SEQ_HOLD
  } seq_e;

  state_e                     state_q;
  state_e                     state_d;
  seq_e                       seq_q;
  seq_e                       seq_d;
  logic        [  WAIT_W-1:0] wait_q;
  logic        [  WAIT_W-1:0] wait_d;
  logic        [  BEAT_W-1:0] beat_q;
  logic        [  BEAT_W-1:0] beat_d;
  logic                       sub_q;
  logic                       sub_d;
  logic        [ TIMER_W-1:0] timer_q;
  logic        [ TIMER_W-1:0] timer_d;

  // Decode context
  cbp_ctx_t                   ctx_q;
  cbp_colmap_t                colmap_q;
  logic                       busy_q;
  logic        [ EPOCH_W-1:0] epoch_q;
  logic        [LEGCNT_W-1:0] legs_limit;
  logic        [LEGCNT_W-1:0] solutions;

  // Iteration bookkeeping
  logic        [  PASS_W-1:0] pass_num_q;
  logic        [   LEG_W-1:0] leg_q;
  logic        [  ITER_W-1:0] leg_iters_q;
  logic        [LEGCNT_W-1:0] conv_count_q;
  logic        [LEGCNT_W-1:0] legs_cand_q;
  logic                       deny_q;

  // Attributes of the next check-node pass
  logic                       next_open_q;
  logic                       next_first_q;
  logic                       next_cand_q;
  logic        [   LEG_W-1:0] next_cand_leg_q;
  logic                       next_cand_cap_q;
  logic                       next_final_q;

  // Pass being issued
  logic                       cur_pass_q;
  logic        [  PASS_W-1:0] cur_num_q;
  logic                       cur_c2v_zero_q;
  logic        [   LEG_W-1:0] cur_leg_q;
  logic                       cur_switch_q;
  logic                       cur_cap_q;
  logic                       cur_final_q;
  logic                       first_q;

  // Check of the last check-node pass, outstanding
  logic                       pend_valid_q;
  logic        [ EPOCH_W-1:0] pend_epoch_q;
  logic        [  PASS_W-1:0] pend_num_q;
  logic                       pend_cand_q;
  logic        [   LEG_W-1:0] pend_cand_leg_q;
  logic                       pend_cand_cap_q;
  logic                       pend_final_q;

  // Command and sweep registers
  cbp_cmd_t                   cmd_q;
  cbp_cmd_t                   cmd_d;
  cbp_sweep_t                 sweep_q;
  cbp_sweep_t                 sweep_d;

  // Row-ready scoreboard
  logic        [  MB_MAX-1:0] row_done_q;
  logic        [  MB_MAX-1:0] last_mask;
  logic        [  MB_MAX-1:0] last_pipe_q     [L_CN-1];
  logic        [  MB_MAX-1:0] ready_rows;
  logic                       rows_ready;

  // Schedule queue
  logic                       fetch_enable;
  logic                       fetch_flush;
  cbp_beat_t                  head;
  logic                       pop;

  // Deadline
  logic                       queue_needs;
  logic                       next_open_ok;
  logic                       next_iter_ok;
  logic                       now_iter_ok;

  // Events of this cycle
  logic                       take;
  logic                       direct;
  logic                       commit;
  logic                       check_hit;
  logic                       converged;
  logic        [LEGCNT_W-1:0] conv_count_new;
  logic                       restart;
  logic                       stop_check;
  logic                       stop_cut;
  logic                       stop_open;
  logic                       stop;
  logic                       issue;
  logic                       start_pass;
  logic                       pass_end;
  logic                       beat_end;
  logic                       pred_deny;
  logic                       new_cap;
  logic                       new_switch;
  logic        [  ITER_W-1:0] cap_limit;
  logic        [  PASS_W-1:0] new_num;
  logic        [  PASS_W-1:0] iter_count;
  logic                       vn_pass;

  // Decode start
  assign take = syn.valid && (state_q == ST_IDLE);
  assign direct = syn.job.all_zero || syn.job.rejected;
  assign queue_needs = syn.valid && !take && !syn.job.all_zero && !syn.job.rejected;

  assign legs_limit = !RELAY ? LEGCNT_W'(1) :
      (ctx_q.settings.legs == '0) ? LEGCNT_W'(1) : ctx_q.settings.legs;
  assign solutions = ctx_q.settings.solutions;

  cbp_deadline u_deadline (
      .clk(clk),
      .rst_n(rst_n),
      .start(take),
      .start_budget(syn.job.settings.budget),
      .start_age(syn.age),
      .queue_needs(queue_needs),
      .queue_budget(syn.job.settings.budget),
      .queue_share(syn.job.settings.queue_share),
      .queue_age(syn.age),
      .next_open_ok(next_open_ok),
      .next_iter_ok(next_iter_ok),
      .now_iter_ok(now_iter_ok)
  );

  assign commit = first_q;

  // Check results
  assign check_hit = check.valid && pend_valid_q && (check.epoch == pend_epoch_q)
      && (state_q == ST_RUN);
  assign converged = check_hit && pend_cand_q && (check.unsat == '0);
  assign conv_count_new = conv_count_q + LEGCNT_W'(converged);

  always_comb begin
    restart = 1'b0;
    stop_check = 1'b0;
    stop_cut = 1'b0;
    if (check_hit) begin
      if (pend_final_q) begin
        stop_check = 1'b1;
      end else if (deny_q) begin
        stop_check = 1'b1;
        stop_cut   = 1'b1;
      end else if (converged && (conv_count_new >= solutions)) begin
        stop_check = 1'b1;
      end else if (converged && !pend_cand_cap_q) begin
        if (RELAY && (LEGCNT_W'(pend_cand_leg_q) + 1'b1 < legs_limit)) begin
          if (now_iter_ok) begin
            restart = 1'b1;
          end else begin
            stop_check = 1'b1;
            stop_cut   = 1'b1;
          end
        end else begin
          stop_check = 1'b1;
        end
      end
    end
  end

  assign stop_open = (state_q == ST_OPEN_CUT) && (timer_q == '0);
  assign stop = stop_check || stop_open;

  // Row readiness of the head beat
  assign ready_rows = row_done_q & check.row_ready;
  always_comb begin
    rows_ready = 1'b1;
    for (int tag = 0; tag < 2; tag++) begin
      if (head.row_valid[tag] && !ready_rows[head.row[tag]]) begin
        rows_ready = 1'b0;
      end
    end
  end

  // Cap of the current leg
  assign cap_limit = (leg_q == '0) ? ctx_q.settings.iter_first : ctx_q.settings.iter_next;
  assign new_cap = (leg_iters_q + 1'b1 >= cap_limit);
  assign new_switch = RELAY && new_cap && (LEGCNT_W'(leg_q) + 1'b1 < legs_limit);
  assign new_num = pass_num_q + 1'b1;

  // Sequencer
  always_comb begin
    seq_d = seq_q;
    wait_d = wait_q;
    beat_d = beat_q;
    sub_d = sub_q;
    issue = 1'b0;
    start_pass = 1'b0;
    pred_deny = 1'b0;
    vn_pass = 1'b0;
    unique case (seq_q)
      SEQ_CN_WAIT: begin
        if (wait_q != '0) begin
          wait_d = wait_q - 1'b1;
        end else if (next_first_q && !next_open_ok) begin
          pred_deny = 1'b1;
          seq_d = SEQ_OFF;
        end else begin
          issue = 1'b1;
          start_pass = 1'b1;
        end
      end
      SEQ_CN: begin
        issue = 1'b1;
      end
      SEQ_VN: begin
        vn_pass = 1'b1;
        if (sub_q) begin
          issue = 1'b1;
        end else if (rows_ready) begin
          if (beat_q != '0) begin
            issue = 1'b1;
          end else if (next_iter_ok) begin
            issue = 1'b1;
            start_pass = 1'b1;
          end else begin
            pred_deny = 1'b1;
            seq_d = SEQ_HOLD;
          end
        end
      end
      default: begin
      end
    endcase

    beat_end = !(head.two_cycles && !sub_q);
    pass_end = beat_end && (beat_q == ctx_q.code.beats - 1'b1);
    pop = 1'b0;
    if (issue) begin
      if (beat_end) begin
        pop = 1'b1;
        sub_d = 1'b0;
        beat_d = pass_end ? '0 : beat_q + 1'b1;
      end else begin
        sub_d = 1'b1;
      end
      if (!vn_pass) begin
        if (!pass_end) begin
          seq_d = SEQ_CN;
        end else if (start_pass ? next_final_q : cur_final_q) begin
          seq_d = SEQ_HOLD;
        end else begin
          seq_d = SEQ_VN;
        end
      end else if (pass_end) begin
        seq_d  = SEQ_CN_WAIT;
        wait_d = WAIT_NEXT_CN;
      end
    end

    // Check decisions override the walk
    if (stop || state_q != ST_RUN) begin
      issue = 1'b0;
      pop   = 1'b0;
      seq_d = SEQ_OFF;
    end
    if (restart) begin
      issue = 1'b0;
      pop = 1'b0;
      seq_d = SEQ_CN_WAIT;
      wait_d = WAIT_RESTART;
      beat_d = '0;
      sub_d = 1'b0;
    end
    if (take && !direct) begin
      seq_d  = SEQ_CN_WAIT;
      wait_d = WAIT_OPEN;
      beat_d = '0;
      sub_d  = 1'b0;
    end
  end

  // Next command
  always_comb begin
    cmd_d = '0;
    cmd_d.valid = issue;
    cmd_d.pass = vn_pass;
    cmd_d.epoch = '0;
    if (start_pass) begin
      cmd_d.iter = vn_pass ? pass_num_q[ITER_W-1:0] : new_num[ITER_W-1:0];
      cmd_d.c2v_zero = !vn_pass && next_open_q;
      cmd_d.rd_parity = vn_pass ? ~pass_num_q[0] : pass_num_q[0];
      cmd_d.wr_parity = vn_pass ? pass_num_q[0] : new_num[0];
      cmd_d.leg_switch = vn_pass && new_switch;
      cmd_d.leg = (vn_pass && new_switch) ? leg_q + 1'b1 : leg_q;
    end else begin
      cmd_d.iter = cur_num_q[ITER_W-1:0];
      cmd_d.c2v_zero = cur_c2v_zero_q;
      cmd_d.rd_parity = ~cur_num_q[0];
      cmd_d.wr_parity = cur_num_q[0];
      cmd_d.leg_switch = cur_switch_q;
      cmd_d.leg = cur_leg_q;
    end
    cmd_d.pass_last = issue && pass_end;
    cmd_d.row_valid = head.row_valid;
    cmd_d.row = head.row;
    cmd_d.first = head.first[sub_q];
    cmd_d.last = head.last[sub_q];
    cmd_d.slot = head.entry[sub_q];
    if (!issue) begin
      cmd_d = '0;
    end
  end

  // Rows whose last piece goes out with this check-node command
  always_comb begin
    last_mask = '0;
    if (cmd_d.valid && cmd_d.pass == PASS_CN) begin
      for (int tag = 0; tag < 2; tag++) begin
        if (cmd_d.row_valid[tag] && cmd_d.last[tag]) begin
          last_mask[cmd_d.row[tag]] = 1'b1;
        end
      end
    end
  end

  // Next sweep
  always_comb begin
    sweep_d = '0;
    if (take && !direct) begin
      sweep_d.valid = 1'b1;
      sweep_d.kind = SWEEP_INIT;
      sweep_d.word = '0;
      sweep_d.leg = '0;
      sweep_d.src_parity = 1'b0;
    end else if (restart) begin
      sweep_d.valid = 1'b1;
      sweep_d.kind = SWEEP_RESTART;
      sweep_d.word = '0;
      sweep_d.leg = pend_cand_leg_q + 1'b1;
      sweep_d.src_parity = ~pend_num_q[0];
    end else if (sweep_q.valid && !sweep_q.last && !stop) begin
      sweep_d = sweep_q;
      sweep_d.word = sweep_q.word + 1'b1;
      sweep_d.last = (sweep_q.word == WORD_W'(BANK_WORDS - 2));
    end
    sweep_d.epoch = '0;
  end

  // Decode state
  always_comb begin
    state_d = state_q;
    timer_d = timer_q;
    unique case (state_q)
      ST_IDLE: begin
        if (take) begin
          state_d = direct ? ST_DIRECT : ST_RUN;
        end
      end
      ST_RUN: begin
        if (stop_check) begin
          state_d = ST_DONE;
        end else if (pred_deny && seq_q == SEQ_CN_WAIT) begin
          state_d = ST_OPEN_CUT;
          timer_d = CUT_PRED;
        end
      end
      ST_OPEN_CUT: begin
        if (timer_q == '0) begin
          state_d = ST_DONE;
        end else begin
          timer_d = timer_q - 1'b1;
        end
      end
      ST_DIRECT, ST_DONE: begin
        if (sel.handoff) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      seq_q   <= SEQ_OFF;
      wait_q  <= '0;
      beat_q  <= '0;
      sub_q   <= 1'b0;
      timer_q <= '0;
      busy_q  <= 1'b0;
      epoch_q <= '0;
      cmd_q   <= '0;
      sweep_q <= '0;
      first_q <= 1'b0;
    end else begin
      state_q <= state_d;
      seq_q   <= seq_d;
      wait_q  <= wait_d;
      beat_q  <= beat_d;
      sub_q   <= sub_d;
      timer_q <= timer_d;
      cmd_q   <= cmd_d;
      sweep_q <= sweep_d;
      first_q <= start_pass && issue;
      if (take) begin
        busy_q <= 1'b1;
      end else if (sel.handoff) begin
        busy_q <= 1'b0;
      end
      if (take || restart || stop) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // Job and context, held from decode start to the handoff
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q <= '0;
      colmap_q <= '0;
    end else if (take) begin
      ctx_q.bank <= syn.job.bank;
      ctx_q.slot <= syn.job.slot;
      ctx_q.code <= tbl.code[syn.job.bank][syn.job.slot];
      ctx_q.settings <= syn.job.settings;
      colmap_q <= tbl.colmap[syn.job.bank][syn.job.slot];
    end
  end

  // Pass and leg bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_num_q <= '0;
      leg_q <= '0;
      leg_iters_q <= '0;
      conv_count_q <= '0;
      legs_cand_q <= '0;
      deny_q <= 1'b0;
      next_open_q <= 1'b0;
      next_first_q <= 1'b0;
      next_cand_q <= 1'b0;
      next_cand_leg_q <= '0;
      next_cand_cap_q <= 1'b0;
      next_final_q <= 1'b0;
      cur_pass_q <= PASS_CN;
      cur_num_q <= '0;
      cur_c2v_zero_q <= 1'b0;
      cur_leg_q <= '0;
      cur_switch_q <= 1'b0;
      cur_cap_q <= 1'b0;
      cur_final_q <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_epoch_q <= '0;
      pend_num_q <= '0;
      pend_cand_q <= 1'b0;
      pend_cand_leg_q <= '0;
      pend_cand_cap_q <= 1'b0;
      pend_final_q <= 1'b0;
    end else begin
      // Pass fields, fixed when its first command is decided
      if (start_pass && issue) begin
        cur_pass_q <= vn_pass;
        cur_num_q <= vn_pass ? pass_num_q : new_num;
        cur_c2v_zero_q <= !vn_pass && next_open_q;
        cur_leg_q <= cmd_d.leg;
        cur_switch_q <= cmd_d.leg_switch;
        cur_cap_q <= vn_pass && new_cap;
        cur_final_q <= !vn_pass && next_final_q;
      end

      // A step counts once its first command is on the bus and was not suppressed
      if (commit && cur_pass_q == PASS_CN) begin
        pass_num_q <= cur_num_q;
        next_first_q <= 1'b0;
        pend_valid_q <= 1'b1;
        pend_epoch_q <= epoch_q;
        pend_num_q <= cur_num_q;
        pend_cand_q <= next_cand_q;
        pend_cand_leg_q <= next_cand_leg_q;
        pend_cand_cap_q <= next_cand_cap_q;
        pend_final_q <= next_final_q;
      end
      if (commit && cur_pass_q == PASS_VN) begin
        leg_q <= cur_leg_q;
        leg_iters_q <= cur_switch_q ? '0 : leg_iters_q + 1'b1;
        next_open_q <= cur_switch_q;
        next_cand_q <= 1'b1;
        next_cand_leg_q <= leg_q;
        next_cand_cap_q <= cur_switch_q;
        next_final_q <= cur_cap_q && !cur_switch_q;
      end
      if (pred_deny && seq_q == SEQ_VN) begin
        deny_q <= 1'b1;
      end

      // Check results
      if (check_hit) begin
        pend_valid_q <= 1'b0;
      end
      if (converged) begin
        conv_count_q <= conv_count_new;
      end
      if (check_hit && pend_cand_q) begin
        legs_cand_q <= LEGCNT_W'(pend_cand_leg_q) + 1'b1;
      end
      if (restart) begin
        leg_q <= pend_cand_leg_q + 1'b1;
        leg_iters_q <= '0;
        next_open_q <= 1'b1;
        next_cand_q <= 1'b0;
        next_cand_cap_q <= 1'b0;
        next_final_q <= 1'b0;
      end

      // Decode start
      if (take) begin
        pass_num_q <= '0;
        leg_q <= '0;
        leg_iters_q <= '0;
        conv_count_q <= '0;
        legs_cand_q <= '0;
        deny_q <= 1'b0;
        next_open_q <= 1'b1;
        next_first_q <= 1'b1;
        next_cand_q <= 1'b1;
        next_cand_leg_q <= '0;
        next_cand_cap_q <= 1'b0;
        next_final_q <= 1'b0;
        pend_valid_q <= 1'b0;
      end
    end
  end

  // Row-ready scoreboard, a row counts from the cycle the array may report it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_done_q <= '0;
      for (int stage = 0; stage < L_CN - 1; stage++) begin
        last_pipe_q[stage] <= '0;
      end
    end else begin
      last_pipe_q[0] <= last_mask;
      for (int stage = 1; stage < L_CN - 1; stage++) begin
        last_pipe_q[stage] <= last_pipe_q[stage-1];
      end
      if (start_pass && !vn_pass) begin
        row_done_q <= '0;
      end else begin
        row_done_q <= row_done_q | last_pipe_q[L_CN-2];
      end
    end
  end

  // Schedule queue
  assign fetch_enable = (state_q == ST_RUN) && !stop;
  assign fetch_flush  = take || restart || stop;

  cbp_sched_fetch u_sched_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(fetch_enable),
      .flush(fetch_flush),
      .beats(ctx_q.code.beats),
      .pop(pop),
      .head(head),
      .sched_req(tbl.sched_req),
      .sched_beat_idx(tbl.sched_beat_idx),
      .sched_beat(tbl.sched_beat)
  );

  assign tbl.sched_bank = ctx_q.bank;
  assign tbl.sched_slot = ctx_q.slot;
  assign tbl.ctrl_ref_valid = take || busy_q;
  assign tbl.ctrl_ref_bank = take ? syn.job.bank : ctx_q.bank;

  // Datapath commands
  always_comb begin
    cmd.cmd = cmd_q;
    cmd.cmd.epoch = epoch_q;
    cmd.sweep = sweep_q;
    cmd.sweep.epoch = epoch_q;
  end
  assign cmd.epoch = epoch_q;
  assign cmd.ctx = ctx_q;
  assign cmd.colmap = colmap_q;

  // Ingress
  assign syn.take = take;

  // Selector
  assign iter_count = (state_q == ST_OPEN_CUT) ? '0 : pend_num_q - 1'b1;

  assign sel.start = take;
  assign sel.direct = take && direct;
  assign sel.job = syn.job;
  assign sel.age = syn.age;
  assign sel.cand_valid = check_hit && pend_cand_q;
  assign sel.cand_iter = ITER_W'(pend_num_q - 1'b1);
  assign sel.cand_parity = ~pend_num_q[0];
  assign sel.cand_unsat = check.unsat;
  assign sel.stop = stop;
  assign sel.stop_parity = stop_open ? 1'b0 : ~pend_num_q[0];
  assign sel.stop_legs = stop_open ? '0 :
      (pend_cand_q ? LEGCNT_W'(pend_cand_leg_q) + 1'b1 : legs_cand_q);
  assign sel.stop_iterations = (iter_count > PASS_W'(255)) ? ITER_W'(255) : iter_count[ITER_W-1:0];

  // Registers
  assign csr.busy = take || busy_q;
  assign csr.ev_cut_off = stop && (stop_open || stop_cut);
  assign csr.ev_iterations = stop;
  assign csr.ev_iterations_count = sel.stop_iterations;

  // Trace
  assign trace.dec_start = take;
  assign trace.dec_seq = syn.job.seq;
  assign trace.pass_start = commit;
  assign trace.pass_kind = cmd_q.pass;
  assign trace.pass_iter = cur_num_q;
  assign trace.dec_stop = stop;

endmodule
