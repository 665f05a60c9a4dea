// Length of every controller step from its deadline decision, with the decisions, check results,
// queue and handoff left free
module cbp_formal_steps
  import cbp_pkg::*;
  import cbp_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 syn_valid,
    input cbp_job_t             syn_job,
    input logic     [AGE_W-1:0] syn_age,

    input cbp_code_t                   code,
    input order_beat_t [BEATS_MAX-1:0] ordering,
    input logic        [  UNSAT_W-1:0] check_unsat,
    input logic                        handoff
);

  cbp_syn_if syn_bus ();
  cbp_tbl_if tbl_bus ();
  cbp_cmd_if cmd_bus ();
  cbp_check_if check_bus ();
  cbp_sel_if sel_bus ();
  cbp_csr_if csr_bus ();
  cbp_trace_if trace_bus ();

  cbp_iter_ctrl #(
      .RELAY(1'b1)
  ) u_iter_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .syn  (syn_bus.ctrl),
      .tbl  (tbl_bus.ctrl),
      .cmd  (cmd_bus.ctrl),
      .check(check_bus.ctrl),
      .sel  (sel_bus.ctrl),
      .csr  (csr_bus.ctrl),
      .trace(trace_bus.ctrl)
  );

  assign syn_bus.valid = syn_valid;
  assign syn_bus.job = syn_job;
  assign syn_bus.age = syn_age;
  assign syn_bus.syndrome = '0;
  assign sel_bus.handoff = handoff;
  assign sel_bus.busy = 1'b0;

  // One code and ordering in every slot, read back as the bank manager does
  logic                        sched_pending_q;
  logic        [   BEAT_W-1:0] sched_idx_q;
  cbp_beat_t                   sched_beat_q;
  order_beat_t [BEATS_MAX-1:0] ordering_q;
  cbp_code_t                   code_q;

  always_ff @(posedge clk) begin
    ordering_q <= ordering;
    code_q <= code;
    if (!rst_n) begin
      sched_pending_q <= 1'b0;
      sched_idx_q <= '0;
      sched_beat_q <= '0;
    end else begin
      sched_pending_q <= tbl_bus.sched_req;
      if (tbl_bus.sched_req) sched_idx_q <= tbl_bus.sched_beat_idx;
      if (sched_pending_q) begin
        sched_beat_q.two_cycles <= ordering[sched_idx_q].two_cycles;
        sched_beat_q.row_valid <= ordering[sched_idx_q].row_valid;
        sched_beat_q.row <= ordering[sched_idx_q].row;
        sched_beat_q.first <= ordering[sched_idx_q].first;
        sched_beat_q.last <= ordering[sched_idx_q].last;
      end
    end
  end

  assign tbl_bus.active_bank = 1'b0;
  assign tbl_bus.slot_valid = '1;
  assign tbl_bus.code = {4{code}};
  // Column maps and block entries only travel with the commands
  assign tbl_bus.colmap = '0;
  assign tbl_bus.sched_beat = sched_beat_q;

  // Check-node array timing: a check L_CHK cycles after the pass end, with a free count
  logic [L_CHK-1:0]              check_pipe_q;
  logic [L_CHK-1:0][EPOCH_W-1:0] check_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pipe_q  <= '0;
      check_epoch_q <= '0;
    end else begin
      check_pipe_q <= {
        check_pipe_q[L_CHK-2:0],
        cmd_bus.cmd.valid && cmd_bus.cmd.pass == PASS_CN && cmd_bus.cmd.pass_last
      };
      check_epoch_q <= {check_epoch_q[L_CHK-2:0], cmd_bus.cmd.epoch};
    end
  end

  // Row readiness is the controller's own scoreboard; the array's bits are checked in simulation
  assign check_bus.row_ready = '1;
  assign check_bus.valid = check_pipe_q[L_CHK-1];
  assign check_bus.epoch = check_epoch_q[L_CHK-1];
  assign check_bus.iter = '0;
  assign check_bus.unsat = check_unsat;

  // Environment
  logic started_q = 1'b0;
  logic prev_valid_q;
  logic prev_take_q;
  cbp_job_t prev_job_q;
  logic [AGE_W-1:0] prev_age_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    prev_valid_q <= syn_valid && rst_n;
    prev_take_q <= syn_bus.take;
    prev_job_q <= syn_job;
    prev_age_q <= syn_age;
  end

  function automatic logic row_finished(input order_beat_t [BEATS_MAX-1:0] order,
                                        input logic [BEAT_W-1:0] beats,
                                        input logic [ROW_W-1:0] row);
    logic found;
    found = 1'b0;
    for (int j = 0; j < BEATS_MAX; j++) begin
      for (int c = 0; c < 2; c++) begin
        for (int t = 0; t < 2; t++) begin
          if (BEAT_W'(j) < beats && (c == 0 || order[j].two_cycles) && order[j].row_valid[t]
              && order[j].row[t] == row && order[j].last[c][t]) begin
            found = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) begin
      assume (ordering == ordering_q);
      assume (code == code_q);
    end
    assume (legal_code(code));
    assume (legal_settings(syn_job.settings));
    // Every row of the ordering is below MB and has its last piece in the pass
    for (int j = 0; j < BEATS_MAX; j++) begin
      for (int t = 0; t < 2; t++) begin
        if (BEAT_W'(j) < code.beats && ordering[j].row_valid[t]) begin
          assume (ordering[j].row[t] < code.mb);
          assume (row_finished(ordering, code.beats, ordering[j].row[t]));
        end
      end
    end
    // The queued syndrome holds still and ages until it is taken, and then leaves for a cycle.
    // It may enter with any age.
    if (started_q && prev_valid_q && !prev_take_q) begin
      assume (syn_valid);
      assume (syn_job == prev_job_q);
      assume (syn_age == age_inc(prev_age_q));
    end
    if (started_q && prev_take_q) assume (!syn_valid);
    if (syn_valid) assume (syn_age != '0);
    // The selector hands a result over only once the controller has stopped (ST_DONE and
    // ST_DIRECT of its state encoding)
    if (handoff) begin
      assume (u_iter_ctrl.state_q == 3'd4 || u_iter_ctrl.state_q == 3'd1);
    end
  end

  // Steps and their deadline decisions, as seen on the command bus. A step starts with its first
  // command (opening pass, first variable-node beat) or with the restart sweep.
  localparam logic [1:0] KIND_NONE = 2'd0;
  localparam logic [1:0] KIND_CN = 2'd1;
  localparam logic [1:0] KIND_VN = 2'd2;

  logic       cmd_cn;
  logic       cmd_vn;
  logic [1:0] last_kind_q;
  logic       opening;
  logic       iteration;
  logic       restart_sweep;
  logic       after_restart_q;
  logic       in_step_q;
  logic [6:0] since_q;
  logic [6:0] limit_q;
  logic       open_ok_q;
  logic       iter_ok_q;
  logic       now_ok_q;

  assign cmd_cn = cmd_bus.cmd.valid && cmd_bus.cmd.pass == PASS_CN;
  assign cmd_vn = cmd_bus.cmd.valid && cmd_bus.cmd.pass == PASS_VN;
  assign opening = cmd_cn && last_kind_q == KIND_NONE && !after_restart_q;
  assign iteration = cmd_vn && last_kind_q == KIND_CN;
  assign restart_sweep = cmd_bus.sweep.valid && cmd_bus.sweep.kind == SWEEP_RESTART
      && cmd_bus.sweep.word == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_kind_q <= KIND_NONE;
      after_restart_q <= 1'b0;
      in_step_q <= 1'b0;
      since_q <= '0;
      limit_q <= '0;
      open_ok_q <= 1'b0;
      iter_ok_q <= 1'b0;
      now_ok_q <= 1'b0;
    end else begin
      open_ok_q <= u_iter_ctrl.next_open_ok;
      iter_ok_q <= u_iter_ctrl.next_iter_ok;
      now_ok_q  <= u_iter_ctrl.now_iter_ok;
      if (since_q != '1) since_q <= since_q + 1'b1;
      if (cmd_cn) last_kind_q <= KIND_CN;
      if (cmd_vn) last_kind_q <= KIND_VN;
      if (opening) begin
        in_step_q <= 1'b1;
        since_q   <= 7'd1;
        limit_q   <= 7'(OPEN_WORST - 1);
      end
      if (iteration) begin
        in_step_q <= 1'b1;
        since_q   <= 7'd1;
        limit_q   <= 7'(ITER_WORST - 1);
      end
      // A restart is decided in the cycle before its sweep
      if (restart_sweep) begin
        last_kind_q <= KIND_NONE;
        in_step_q <= 1'b1;
        after_restart_q <= 1'b1;
        since_q <= 7'd2;
        limit_q <= 7'(ITER_WORST - 1);
      end
      if (syn_bus.take) begin
        last_kind_q <= KIND_NONE;
        in_step_q <= 1'b0;
        after_restart_q <= 1'b0;
      end
    end
  end

  // Every step was allowed by its decision (in the cycle before it starts, or for a restart in
  // the cycle of the check), and every command of a step is issued within its worst-case length
  // from that decision
  always_comb begin
    if (rst_n && started_q) begin
      if (opening) assert (open_ok_q);
      if (iteration) assert (iter_ok_q);
      if (restart_sweep) assert (now_ok_q);
      if (cmd_bus.cmd.valid && !opening && !iteration) begin
        assert (in_step_q);
        assert (since_q <= limit_q);
      end
    end
  end

endmodule
