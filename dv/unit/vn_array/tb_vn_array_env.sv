// One variable-node array under random decodes, checked against a reference of the arithmetic
module tb_vn_array_env
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    output logic done
);

  localparam string NAME = RELAY ? "relay" : "plain";
  localparam int DECODES_DEFAULT = 300;
  localparam int SEED_DEFAULT = 1;
  localparam int NONE = -1;
  localparam int FRAC = 4;
  localparam int STRENGTH_OFFSET = 4;
  localparam int REPORT_LATEST_PASS = L_VN + L_CHK - STG_C2V_VAR - 1;
  localparam int REPORT_LATEST_INIT = D_INIT + L_CHK - BANK_WORDS - STG_C2V_VAR - 1;

  typedef logic [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] msg_block_t;

  typedef struct packed {
    logic signed [31:0] value;
    logic [31:0]        iter;
    logic [31:0]        epoch;
    logic [31:0]        earliest;
    logic [31:0]        latest;
  } report_t;

  typedef enum int {
    END_COMPLETE,
    END_START,
    END_STOP,
    END_RESTART,
    END_RESET
  } pass_end_e;

  typedef enum int {
    DATA_UNIFORM,
    DATA_BIASED,
    DATA_SMALL,
    DATA_MIXED
  } data_mode_e;

  logic rst_n;

  cbp_cmd_if cmd_bus ();
  cbp_prior_if prior_bus ();
  cbp_var_if var_bus ();
  cbp_sum_if sum_bus ();
  cbp_post_if post_bus ();
  cbp_trace_if trace_bus ();

  cbp_vn_array #(
      .RELAY(RELAY)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd_bus.unit),
      .prior(prior_bus.vn),
      .var_out(var_bus.vn),
      .sum(sum_bus.vn),
      .post(post_bus.vn),
      .trace(trace_bus.vn)
  );

  // Random numbers
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return int'(rand32() % $unsigned(limit));
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic cbp_cmd_t random_cmd();
    logic [255:0] wide;
    for (int word = 0; word < 8; word++) begin
      wide[word*32+:32] = rand32();
    end
    return cbp_cmd_t'(wide[$bits(cbp_cmd_t)-1:0]);
  endfunction

  function automatic cbp_cmd_t idle_cmd();
    cbp_cmd_t value;
    value = random_cmd();
    value.valid = 1'b0;
    return value;
  endfunction

  // Arithmetic of the specification
  function automatic int sat9(int value);
    if (value > POST_MAX) return POST_MAX;
    if (value < -POST_MAX) return -POST_MAX;
    return value;
  endfunction

  function automatic int blend(int prior, int post, int strength);
    return sat9(prior + (((strength - STRENGTH_OFFSET) * (post - prior)) >>> FRAC));
  endfunction

  function automatic int post_int(logic [POST_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic int msg_int(logic [MSG_W-1:0] value);
    return int'($signed(value));
  endfunction

  // Code of the decode in flight
  int code_z;
  int code_nb;
  int col_weight[NB_MAX];
  int col_bank[NB_MAX];
  int col_word[NB_MAX];
  int word_col[SLOTS][BANK_WORDS];
  cbp_ctx_t ctx;
  cbp_colmap_t colmap;

  // Tables of both table banks and slots, as the bank manager would return them
  int prior_table[2][2][SLOTS][BANK_WORDS][ZMAX];
  int strength_table[2][2][LEGS_MAX][SLOTS][BANK_WORDS][ZMAX];

  // Reference state, lanes at or above Z and absent words stay zero
  int ref_post[2][SLOTS][BANK_WORDS][ZMAX];
  int ref_mu[SLOTS][BANK_WORDS][ZMAX];
  int ref_total[SLOTS][BANK_WORDS][ZMAX];
  int ref_sigma[SLOTS][BANK_WORDS][ZMAX];
  bit state_known;

  // Stimulus in flight, by issue cycle
  cbp_cmd_t issued_cmd[int];
  msg_block_t issued_c2v[int];
  int issued_changes[int];
  cbp_sweep_t issued_sweep[int];
  logic [SLOTS-1:0] request_valid[int];
  logic [SLOTS-1:0][WORD_W-1:0] request_word[int];
  logic [SLOTS-1:0][LEG_W-1:0] request_leg[int];
  logic request_bank[int];
  logic request_slot[int];

  // Stage B entries, indexed by the parity of their cycle
  bit pipe_active[2];
  bit pipe_sweep[2];
  bit pipe_init[2];
  bit pipe_last[2];
  bit pipe_pass_last[2];
  int pipe_changes[2];
  int pipe_iter[2];
  int pipe_epoch[2];
  int pipe_parity[2];
  bit pipe_fin[2][SLOTS];
  bit pipe_present[2][SLOTS];
  int pipe_word[2][SLOTS];
  int pipe_col[2][SLOTS];
  int pipe_m[2][SLOTS][ZMAX];
  int pipe_mu[2][SLOTS][ZMAX];
  int pipe_t[2][SLOTS][ZMAX];

  // Expected outputs
  bit var_expected[2];
  cbp_cmd_t var_cmd[2];
  int var_total[2][SLOTS][ZMAX];
  bit var_hd[2][SLOTS][ZMAX];
  bit post_expected[2];
  int post_value[2][SLOTS][ZMAX];
  bit trace_valid[SLOTS];
  int trace_col[SLOTS];
  int trace_iter;
  int trace_post[SLOTS][ZMAX];
  report_t reports[$];

  // Drive of the current cycle
  int cycle;
  logic [EPOCH_W-1:0] epoch;
  int epoch_changes;
  int change_cycle;
  cbp_cmd_t drive_cmd;
  cbp_sweep_t drive_sweep;
  int reset_cycles_left;
  int reset_start;
  int last_issue_cycle;
  int last_accept_cycle;
  int last_write_cycle;
  int last_report_cycle;
  int stale_keep_percent;

  // Counters of what was checked and what the stimulus reached
  longint check_count;
  longint final_check_count;
  int decode_count;
  int pass_count;
  int report_count;
  int post_read_count;
  int stale_kept[3];
  int stale_cleared;
  int fin_dropped_b;
  int fin_kept_before;
  int sum_before;
  int report_dropped;
  int report_kept_before;
  int start_in_flight;
  int stop_in_flight;
  int restart_in_flight;
  int restart_count;
  int switch_count;
  int saturated_count;
  int reset_count;

  // Lambda of a lane, zero outside the code
  function automatic int lambda(int bank, int word, int lane);
    if (word_col[bank][word] == NONE || lane >= code_z) return 0;
    return prior_table[ctx.bank][ctx.slot][bank][word][lane];
  endfunction

  // W over every qubit of the code, from the posterior copy of the pass
  function automatic int weight(int copy);
    int total = 0;
    for (int bank = 0; bank < SLOTS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        if (word_col[bank][word] == NONE) continue;
        /* verilator unroll_disable */
        for (int lane = 0; lane < code_z; lane++) begin
          if (ref_post[copy][bank][word][lane] < 0) total += lambda(bank, word, lane);
        end
      end
    end
    return total;
  endfunction

  function automatic void expect_report(int value, int iter, int report_epoch, int earliest,
                                        int latest);
    report_t report;
    report.value = value;
    report.iter = iter;
    report.epoch = report_epoch;
    report.earliest = earliest;
    report.latest = latest;
    reports.push_back(report);
  endfunction

  // Reads issued in this cycle see the state before this cycle's writes
  task automatic record_reads();
    int index = (cycle + 1) % 2;
    var_expected[index] = 1'b1;
    var_cmd[index] = drive_cmd;
    for (int bank = 0; bank < SLOTS; bank++) begin
      bit read = drive_cmd.valid && drive_cmd.pass == PASS_CN && drive_cmd.slot[bank].valid;
      int word = int'(drive_cmd.slot[bank].word);
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        var_total[index][bank][lane] = read ? ref_total[bank][word][lane] : 0;
        var_hd[index][bank][lane] = read ?
            ref_post[drive_cmd.rd_parity][bank][word][lane] < 0 : 1'b0;
      end
    end

    post_expected[index] = post_bus.rd_valid;
    if (post_bus.rd_valid) begin
      post_read_count++;
      for (int bank = 0; bank < SLOTS; bank++) begin
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          post_value[index][bank][lane] =
              ref_post[post_bus.rd_parity][bank][post_bus.rd_word][lane];
        end
      end
    end

    if (prior_bus.rd_valid != '0) begin
      request_valid[cycle] = prior_bus.rd_valid;
      request_word[cycle]  = prior_bus.rd_word;
      request_leg[cycle]   = prior_bus.rd_leg;
      request_bank[cycle]  = prior_bus.rd_bank;
      request_slot[cycle]  = prior_bus.rd_slot;
    end
  endtask

  // Stage A: column sums of the command issued STG_C2V_VAR cycles ago, or a sweep word
  task automatic stage_a();
    int issue = cycle - STG_C2V_VAR;
    int index = (cycle + 1) % 2;
    pipe_active[index] = 1'b0;

    if (issued_cmd.exists(issue)) begin
      cbp_cmd_t   command = issued_cmd[issue];
      msg_block_t c2v = issued_c2v[issue];
      bit         stale = issued_changes[issue] != epoch_changes;
      bit         any_slot = 1'b0;

      for (int bank = 0; bank < SLOTS; bank++) begin
        any_slot |= command.slot[bank].valid;
      end
      if (stale) begin
        if (any_slot && sum_bus.cmd.valid && cycle - change_cycle < STG_C2V_VAR) begin
          stale_kept[cycle-change_cycle]++;
        end else if (any_slot) begin
          stale_cleared++;
        end
      end else begin
        if (any_slot) last_accept_cycle = cycle;
        pipe_active[index] = 1'b1;
        pipe_sweep[index] = 1'b0;
        pipe_init[index] = 1'b0;
        pipe_last[index] = 1'b0;
        pipe_pass_last[index] = command.pass_last;
        pipe_changes[index] = issued_changes[issue];
        pipe_iter[index] = int'(command.iter);
        pipe_epoch[index] = int'(command.epoch);
        pipe_parity[index] = int'(command.wr_parity);
        for (int bank = 0; bank < SLOTS; bank++) begin
          int word = int'(command.slot[bank].word);
          pipe_fin[index][bank] = 1'b0;
          pipe_present[index][bank] = 1'b1;
          pipe_word[index][bank] = word;
          pipe_col[index][bank] = int'(command.slot[bank].col);
          if (!command.slot[bank].valid) continue;
          pipe_fin[index][bank] = command.slot[bank].col_last;
          /* verilator unroll_disable */
          for (int lane = 0; lane < code_z; lane++) begin
            int sigma = ref_sigma[bank][word][lane] + msg_int(c2v[bank][lane]);
            if (command.slot[bank].col_last) begin
              int prior = lambda(bank, word, lane);
              int mu = RELAY ? ref_mu[bank][word][lane] : prior;
              int strength;
              int m;
              int mu_next;
              strength = strength_table[ctx.bank][ctx.slot][command.leg][bank][word][lane];
              if (mu + sigma > POST_MAX || mu + sigma < -POST_MAX) saturated_count++;
              m = sat9(mu + sigma);
              mu_next = RELAY ? blend(prior, m, strength) : prior;
              pipe_m[index][bank][lane] = m;
              pipe_mu[index][bank][lane] = mu_next;
              pipe_t[index][bank][lane] = (RELAY && command.leg_switch) ? mu_next :
                  sat9(mu_next + sigma);
              ref_sigma[bank][word][lane] = 0;
            end else begin
              ref_sigma[bank][word][lane] = sigma;
            end
          end
          for (int lane = code_z; lane < ZMAX; lane++) begin
            pipe_m[index][bank][lane]  = 0;
            pipe_mu[index][bank][lane] = 0;
            pipe_t[index][bank][lane]  = 0;
          end
        end
      end
    end

    if (issued_sweep.exists(issue)) begin
      cbp_sweep_t sweep = issued_sweep[issue];
      int word = int'(sweep.word);
      bit init = sweep.kind == SWEEP_INIT;
      pipe_active[index] = 1'b1;
      pipe_sweep[index] = 1'b1;
      pipe_init[index] = init;
      pipe_last[index] = sweep.last;
      pipe_pass_last[index] = 1'b0;
      pipe_changes[index] = epoch_changes;
      pipe_iter[index] = 0;
      pipe_epoch[index] = int'(sweep.epoch);
      pipe_parity[index] = 0;
      for (int bank = 0; bank < SLOTS; bank++) begin
        pipe_fin[index][bank] = 1'b0;
        pipe_present[index][bank] = word_col[bank][word] != NONE;
        pipe_word[index][bank] = word;
        pipe_col[index][bank] = int'(colmap.col_of[bank][word].col);
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          int prior = lambda(bank, word, lane);
          if (init) begin
            pipe_m[index][bank][lane]  = prior;
            pipe_mu[index][bank][lane] = prior;
            pipe_t[index][bank][lane]  = prior;
          end else begin
            int m = ref_post[sweep.src_parity][bank][word][lane];
            int strength = strength_table[ctx.bank][ctx.slot][sweep.leg][bank][word][lane];
            int mu = RELAY ? blend(prior, m, strength) : prior;
            pipe_m[index][bank][lane]  = m;
            pipe_mu[index][bank][lane] = mu;
            pipe_t[index][bank][lane]  = mu;
          end
          ref_sigma[bank][word][lane] = 0;
        end
      end
    end

    issued_cmd.delete(issue);
    issued_c2v.delete(issue);
    issued_changes.delete(issue);
    issued_sweep.delete(issue);
  endtask

  // Stage B: writes of the entry formed in the cycle before, if its epoch is still current
  task automatic stage_b();
    int index = cycle % 2;
    for (int bank = 0; bank < SLOTS; bank++) begin
      trace_valid[bank] = 1'b0;
    end
    trace_iter = 0;
    if (!pipe_active[index]) return;
    pipe_active[index] = 1'b0;

    if (pipe_sweep[index]) begin
      for (int bank = 0; bank < SLOTS; bank++) begin
        int word = pipe_word[index][bank];
        trace_valid[bank] = pipe_init[index] && pipe_present[index][bank];
        trace_col[bank]   = pipe_col[index][bank];
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          ref_post[0][bank][word][lane] = pipe_m[index][bank][lane];
          ref_post[1][bank][word][lane] = pipe_m[index][bank][lane];
          ref_mu[bank][word][lane] = pipe_mu[index][bank][lane];
          ref_total[bank][word][lane] = pipe_t[index][bank][lane];
          trace_post[bank][lane] = pipe_m[index][bank][lane];
        end
      end
      if (pipe_last[index]) begin
        state_known = 1'b1;
        if (pipe_init[index]) begin
          expect_report(weight(0), 0, pipe_epoch[index], cycle + 1, cycle + REPORT_LATEST_INIT);
        end
      end
      return;
    end

    if (pipe_changes[index] != epoch_changes) begin
      bit any_fin = 1'b0;
      for (int bank = 0; bank < SLOTS; bank++) begin
        any_fin |= pipe_fin[index][bank];
      end
      if (any_fin) fin_dropped_b++;
      if (pipe_pass_last[index]) report_dropped++;
      return;
    end

    trace_iter = pipe_iter[index];
    for (int bank = 0; bank < SLOTS; bank++) begin
      int word = pipe_word[index][bank];
      if (!pipe_fin[index][bank]) continue;
      last_write_cycle  = cycle;
      trace_valid[bank] = 1'b1;
      trace_col[bank]   = pipe_col[index][bank];
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        ref_post[pipe_parity[index]][bank][word][lane] = pipe_m[index][bank][lane];
        ref_mu[bank][word][lane] = pipe_mu[index][bank][lane];
        ref_total[bank][word][lane] = pipe_t[index][bank][lane];
        trace_post[bank][lane] = pipe_m[index][bank][lane];
      end
    end
    if (pipe_pass_last[index]) begin
      last_report_cycle = cycle;
      pass_count++;
      expect_report(weight(pipe_parity[index]), pipe_iter[index], pipe_epoch[index], cycle + 1,
                    cycle + REPORT_LATEST_PASS);
    end
  endtask

  task automatic fail(string message);
    $fatal(1, "tb_vn_array %s, cycle %0d: %s", NAME, cycle, message);
  endtask

  // Output comparison of the current cycle
  task automatic check_outputs();
    int index = cycle % 2;

    if (var_expected[index]) begin
      check_count++;
      if (var_bus.cmd !== var_cmd[index]) fail("command copy on var differs from the issued one");
      for (int bank = 0; bank < SLOTS; bank++) begin
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          check_count++;
          if (var_bus.total[bank][lane] !== POST_W'(var_total[index][bank][lane]) ||
              var_bus.hd[bank][lane] !== var_hd[index][bank][lane]) begin
            fail($sformatf(
                 "var slot %0d lane %0d: T %0d hd %0b, expected T %0d hd %0b",
                 bank,
                 lane,
                 post_int(
                     var_bus.total[bank][lane]
                 ),
                 var_bus.hd[bank][lane],
                 var_total[index][bank][lane],
                 var_hd[index][bank][lane]
                 ));
          end
        end
      end
    end
    var_expected[index] = 1'b0;

    if (post_expected[index]) begin
      for (int bank = 0; bank < SLOTS; bank++) begin
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          check_count++;
          if (post_bus.post[bank][lane] !== POST_W'(post_value[index][bank][lane]) ||
              post_bus.hd[bank][lane] !== (post_value[index][bank][lane] < 0)) begin
            fail($sformatf(
                 "posterior slot %0d lane %0d: %0d hd %0b, expected %0d",
                 bank,
                 lane,
                 post_int(
                     post_bus.post[bank][lane]
                 ),
                 post_bus.hd[bank][lane],
                 post_value[index][bank][lane]
                 ));
          end
        end
      end
    end
    post_expected[index] = 1'b0;

    for (int bank = 0; bank < SLOTS; bank++) begin
      check_count++;
      if (trace_bus.fin_valid[bank] !== trace_valid[bank]) begin
        fail($sformatf(
             "finalize of slot %0d is %0b, expected %0b",
             bank,
             trace_bus.fin_valid[bank],
             trace_valid[bank]
             ));
      end
      if (!trace_valid[bank]) continue;
      check_count++;
      if (trace_bus.fin_col[bank] !== COL_W'(trace_col[bank]) ||
          trace_bus.fin_iter !== ITER_W'(trace_iter)) begin
        fail($sformatf(
             "finalize of slot %0d: column %0d iteration %0d, expected %0d and %0d",
             bank,
             trace_bus.fin_col[bank],
             trace_bus.fin_iter,
             trace_col[bank],
             trace_iter
             ));
      end
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        check_count++;
        if (trace_bus.fin_post[bank][lane] !== POST_W'(trace_post[bank][lane]) ||
            trace_bus.fin_hd[bank][lane] !== (trace_post[bank][lane] < 0)) begin
          fail($sformatf(
               "finalized M of slot %0d lane %0d: %0d, expected %0d",
               bank,
               lane,
               post_int(
                   trace_bus.fin_post[bank][lane]
               ),
               trace_post[bank][lane]
               ));
        end
      end
    end

    check_count++;
    if (post_bus.w_valid === 1'b1) begin
      report_t report;
      if (reports.size() == 0) begin
        fail($sformatf(
             "unexpected weight report W %0d iteration %0d epoch %0d",
             post_bus.w_value,
             post_bus.w_iter,
             post_bus.w_epoch
             ));
      end
      report = reports.pop_front();
      if (cycle < int'(report.earliest)) fail("weight report before its pass ended");
      if (post_bus.w_value !== WEIGHT_W'(report.value) ||
          post_bus.w_iter !== ITER_W'(report.iter) ||
          post_bus.w_epoch !== EPOCH_W'(report.epoch)) begin
        fail($sformatf(
             "weight report W %0d iteration %0d epoch %0d, expected %0d, %0d and %0d",
             post_bus.w_value,
             post_bus.w_iter,
             post_bus.w_epoch,
             report.value,
             report.iter,
             report.epoch
             ));
      end
      report_count++;
    end else if (post_bus.w_valid !== 1'b0) begin
      fail("weight valid is unknown");
    end
    if (reports.size() > 0 && cycle >= int'(reports[0].latest)) begin
      fail($sformatf("weight report of iteration %0d missing", reports[0].iter));
    end
  endtask

  // Message store and bank manager of this cycle
  task automatic drive_inputs();
    int issue = cycle - STG_C2V_VAR;
    int response = cycle - TBL_RD_LAT;

    cmd_bus.cmd = drive_cmd;
    cmd_bus.sweep = drive_sweep;
    cmd_bus.epoch = epoch;
    cmd_bus.ctx = ctx;
    cmd_bus.colmap = colmap;

    // A stale command may come back with its valid bit, which the message store never does
    if (issued_cmd.exists(issue)) begin
      sum_bus.cmd = issued_cmd[issue];
      sum_bus.c2v = issued_c2v[issue];
      if (issued_changes[issue] != epoch_changes && below(100) >= stale_keep_percent) begin
        sum_bus.cmd.valid = 1'b0;
        for (int bank = 0; bank < SLOTS; bank++) begin
          sum_bus.cmd.slot[bank].valid = 1'b0;
        end
      end
    end else begin
      sum_bus.cmd = idle_cmd();
      for (int bank = 0; bank < SLOTS; bank++) begin
        sum_bus.cmd.slot[bank].valid = 1'b0;
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          sum_bus.c2v[bank][lane] = MSG_W'(rand32());
        end
      end
    end

    for (int bank = 0; bank < SLOTS; bank++) begin
      bit answer = request_valid.exists(response) && request_valid[response][bank];
      int table_bank = answer ? int'(request_bank[response]) : 0;
      int table_slot = answer ? int'(request_slot[response]) : 0;
      int word = answer ? int'(request_word[response][bank]) : 0;
      int leg = answer ? int'(request_leg[response][bank]) : 0;
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        if (answer && word < BANK_WORDS) begin
          prior_bus.prior[bank][lane] = PRIOR_W'(prior_table[table_bank][table_slot][bank][word][lane]);
          prior_bus.strength[bank][lane] =
              STR_W'(strength_table[table_bank][table_slot][leg][bank][word][lane]);
        end else begin
          prior_bus.prior[bank][lane] = PRIOR_W'(rand32());
          prior_bus.strength[bank][lane] = STR_W'(rand32());
        end
      end
    end
    request_valid.delete(response);
    request_word.delete(response);
    request_leg.delete(response);
    request_bank.delete(response);
    request_slot.delete(response);

    // Posterior reads at random once the state is defined
    post_bus.rd_valid = state_known && below(4) == 0;
    post_bus.rd_word = WORD_W'(below(BANK_WORDS));
    post_bus.rd_parity = below(2) == 1;

    rst_n = reset_cycles_left == 0;
  endtask

  // Every cycle: drive, let the inputs settle, follow the reference and compare. The stimulus
  // sets the drive of a cycle while it waits for cycle_done, so this is the only copy of the
  // per-cycle work, which Verilator would otherwise inline at every call of tick.
  event cycle_done;

  always @(negedge clk) begin
    #0.1;
    drive_inputs();
    #0.1;
    if (reset_cycles_left == 0) begin
      record_reads();
      stage_a();
      stage_b();
      check_outputs();
    end else if (cycle > reset_start) begin
      check_count++;
      if (post_bus.w_valid !== 1'b0 || trace_bus.fin_valid !== '0) begin
        fail("weight report or finalize in reset");
      end
    end
    if (drive_cmd.valid) last_issue_cycle = cycle;
    cycle++;
    if (reset_cycles_left > 0) reset_cycles_left--;
    drive_cmd   = idle_cmd();
    drive_sweep = '0;
    ->cycle_done;
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Epoch change in the coming cycle, noting what was still in flight
  task automatic change_epoch(pass_end_e kind);
    bit in_flight = cycle - last_issue_cycle <= STG_C2V_VAR + 1;
    epoch = epoch + EPOCH_W'(1);
    epoch_changes++;
    change_cycle = cycle;
    if (last_accept_cycle == cycle - 1) sum_before++;
    if (last_write_cycle == cycle - 1) fin_kept_before++;
    if (last_report_cycle == cycle - 1) report_kept_before++;
    if (in_flight) begin
      case (kind)
        END_START: start_in_flight++;
        END_STOP: stop_in_flight++;
        END_RESTART: restart_in_flight++;
        default: ;
      endcase
    end
  endtask

  // Reset in mid-traffic: the array forgets its state until the next initialization sweep
  task automatic apply_reset(int cycles);
    issued_cmd.delete();
    issued_c2v.delete();
    issued_changes.delete();
    issued_sweep.delete();
    request_valid.delete();
    request_word.delete();
    request_leg.delete();
    request_bank.delete();
    request_slot.delete();
    reports.delete();
    for (int index = 0; index < 2; index++) begin
      pipe_active[index]   = 1'b0;
      var_expected[index]  = 1'b0;
      post_expected[index] = 1'b0;
    end
    state_known = 1'b0;
    epoch = '0;
    epoch_changes++;
    reset_count++;
    reset_cycles_left = cycles;
    reset_start = cycle;
    drive_cmd = '0;
    while (reset_cycles_left > 0) begin
      drive_cmd = '0;
      tick();
    end
  endtask

  // New code, context, tables and column map for the coming decode
  task automatic generate_code();
    int style = below(5);
    int position[SLOTS*BANK_WORDS];
    logic [NB_MAX-1:0] col_used;

    case (below(
        8
    ))
      0: code_z = 1;
      1: code_z = ZMAX > 1 ? ZMAX - 1 : 1;
      2, 3: code_z = ZMAX;
      default: code_z = 1 + below(ZMAX);
    endcase
    code_nb  = (style == 1) ? NB_MAX : 1 + below(NB_MAX);

    col_used = '0;
    for (int col = 0; col < NB_MAX; col++) begin
      case (style)
        1: col_weight[col] = COL_WEIGHT_MAX;
        2: col_weight[col] = below(3) == 0 ? 1 : 0;
        3: col_weight[col] = below(2) == 0 ? 0 : between(4, COL_WEIGHT_MAX);
        default: col_weight[col] = below(COL_WEIGHT_MAX + 1);
      endcase
      if (col >= code_nb) col_weight[col] = 0;
      col_used[col] = col_weight[col] > 0;
    end

    // Column map: the columns take random places among the 24 bank words
    for (int place = 0; place < SLOTS * BANK_WORDS; place++) begin
      position[place] = place;
    end
    for (int place = SLOTS * BANK_WORDS - 1; place > 0; place--) begin
      int other = below(place + 1);
      int keep = position[place];
      position[place] = position[other];
      position[other] = keep;
    end
    for (int bank = 0; bank < SLOTS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        word_col[bank][word] = NONE;
        colmap.col_of[bank][word].valid = 1'b0;
        colmap.col_of[bank][word].col = COL_W'(rand32());
      end
    end
    for (int col = 0; col < NB_MAX; col++) begin
      col_bank[col] = position[col] % SLOTS;
      col_word[col] = position[col] / SLOTS;
      colmap.place[col].bank = BANK_W'(col_bank[col]);
      colmap.place[col].word = WORD_W'(col_word[col]);
      if (col < code_nb) begin
        word_col[col_bank[col]][col_word[col]] = col;
        colmap.col_of[col_bank[col]][col_word[col]].valid = 1'b1;
        colmap.col_of[col_bank[col]][col_word[col]].col = COL_W'(col);
      end
    end

    ctx = cbp_ctx_t'({rand32(), rand32(), rand32(), rand32()});
    ctx.code.z = Z_W'(code_z);
    ctx.code.nb = COL_W'(code_nb);
    ctx.code.col_used = col_used;

    // Priors and strengths of the decode's table slot
    begin
      int prior_mode = below(4);
      int strength_mode = below(4);
      for (int bank = 0; bank < SLOTS; bank++) begin
        for (int word = 0; word < BANK_WORDS; word++) begin
          /* verilator unroll_disable */
          for (int lane = 0; lane < ZMAX; lane++) begin
            int value;
            case (prior_mode)
              0: value = between(-20, 20);
              1: value = below(2) == 0 ? 127 : -128 + below(2);
              2: value = below(3) == 0 ? between(-128, 127) : between(-6, 6);
              default: value = between(-128, 127);
            endcase
            prior_table[ctx.bank][ctx.slot][bank][word][lane] = value;
            for (int leg = 0; leg < LEGS_MAX; leg++) begin
              strength_table[ctx.bank][ctx.slot][leg][bank][word][lane] =
                  (strength_mode == 0) ? STRENGTH_OFFSET :
                  (strength_mode == 1) ? 15 * below(2) : below(16);
            end
          end
        end
      end
    end
  endtask

  // Decode start: epoch change, new context and the initialization sweep
  task automatic start_decode();
    generate_code();
    change_epoch(END_START);
    decode_count++;
    for (int word = 0; word < BANK_WORDS; word++) begin
      drive_sweep = '0;
      drive_sweep.valid = 1'b1;
      drive_sweep.kind = SWEEP_INIT;
      drive_sweep.word = WORD_W'(word);
      drive_sweep.epoch = epoch;
      drive_sweep.last = word == BANK_WORDS - 1;
      issued_sweep[cycle] = drive_sweep;
      tick();
    end
  endtask

  task automatic restart_sweep(int leg, int source);
    change_epoch(END_RESTART);
    restart_count++;
    for (int word = 0; word < BANK_WORDS; word++) begin
      drive_sweep = '0;
      drive_sweep.valid = 1'b1;
      drive_sweep.kind = SWEEP_RESTART;
      drive_sweep.word = WORD_W'(word);
      drive_sweep.epoch = epoch;
      drive_sweep.leg = LEG_W'(leg);
      drive_sweep.src_parity = source == 1;
      drive_sweep.last = word == BANK_WORDS - 1;
      issued_sweep[cycle] = drive_sweep;
      tick();
    end
  endtask

  // Check-node pass: reads of totals and hard decisions, random slots and words
  task automatic cn_pass(int parity);
    int commands = between(1, 12);
    for (int beat = 0; beat < commands; beat++) begin
      if (below(10) == 0) tick();
      drive_cmd = random_cmd();
      drive_cmd.valid = 1'b1;
      drive_cmd.pass = PASS_CN;
      drive_cmd.epoch = epoch;
      drive_cmd.rd_parity = parity == 1;
      drive_cmd.pass_last = beat == commands - 1;
      for (int bank = 0; bank < SLOTS; bank++) begin
        drive_cmd.slot[bank].valid = below(3) != 0;
        drive_cmd.slot[bank].word  = WORD_W'(below(BANK_WORDS));
      end
      tick();
    end
  endtask

  function automatic int c2v_value(data_mode_e mode, int sign);
    case (mode)
      DATA_BIASED: return sign * between(MSG_MAX - 11, MSG_MAX);
      DATA_SMALL: return between(-3, 3);
      DATA_MIXED: return below(3) == 0 ? sign * MSG_MAX : between(-MSG_MAX, MSG_MAX);
      default: return between(-MSG_MAX, MSG_MAX);
    endcase
  endfunction

  // Variable-node pass. Each column bank issues its blocks in a random order and a column's
  // last block carries col_last. The pass ends complete, or is cut by an epoch change or a
  // reset after command cut_after, gap cycles after that command's issue.
  task automatic vn_pass(int iter, int leg, bit leg_switch, pass_end_e ending, int cut_after,
                         int gap);
    int blocks[SLOTS][$];
    int sign[NB_MAX];
    data_mode_e mode = data_mode_e'(below(4));

    for (int col = 0; col < NB_MAX; col++) begin
      sign[col] = below(2) == 0 ? 1 : -1;
    end
    for (int bank = 0; bank < SLOTS; bank++) begin
      blocks[bank].delete();
    end
    for (int col = 0; col < code_nb; col++) begin
      for (int block = 0; block < col_weight[col]; block++) begin
        blocks[col_bank[col]].push_back(col);
      end
    end
    for (int bank = 0; bank < SLOTS; bank++) begin
      blocks[bank].shuffle();
    end

    for (int beat = 0;; beat++) begin
      cbp_cmd_t   command;
      msg_block_t c2v;
      bit         remaining = 1'b0;

      if (below(12) == 0) tick();
      command = random_cmd();
      command.valid = 1'b1;
      command.pass = PASS_VN;
      command.epoch = epoch;
      command.iter = ITER_W'(iter);
      command.wr_parity = iter % 2 == 1;
      command.leg_switch = leg_switch;
      command.leg = LEG_W'(leg_switch ? leg + 1 : leg);
      for (int bank = 0; bank < SLOTS; bank++) begin
        command.slot[bank].valid = 1'b0;
        command.slot[bank].col_last = 1'b0;
        if (blocks[bank].size() > 0 && below(8) != 0) begin
          int col = blocks[bank].pop_front();
          bit last = 1'b1;
          foreach (blocks[bank][n]) begin
            if (blocks[bank][n] == col) last = 1'b0;
          end
          command.slot[bank].valid = 1'b1;
          command.slot[bank].col_last = last;
          command.slot[bank].col = COL_W'(col);
          command.slot[bank].word = WORD_W'(col_word[col]);
          /* verilator unroll_disable */
          for (int lane = 0; lane < ZMAX; lane++) begin
            int value = lane < code_z ? c2v_value(mode, sign[col]) : between(-MSG_MAX, MSG_MAX);
            c2v[bank][lane] = MSG_W'(value);
          end
        end else begin
          /* verilator unroll_disable */
          for (int lane = 0; lane < ZMAX; lane++) begin
            c2v[bank][lane] = MSG_W'(rand32());
          end
        end
        remaining |= blocks[bank].size() > 0;
      end
      command.pass_last = !remaining;

      drive_cmd = command;
      issued_cmd[cycle] = command;
      issued_c2v[cycle] = c2v;
      issued_changes[cycle] = epoch_changes;
      tick();

      // A cut drawn past the end of the pass lands after its last command
      if (ending != END_COMPLETE && (beat == cut_after || !remaining)) begin
        idle(gap - 1);
        if (ending == END_RESET) apply_reset(between(1, 4));
        return;
      end
      if (!remaining) break;
    end
    if (leg_switch) switch_count++;
  endtask

  // One decode, which ends in a stop, a cut that starts the next decode, or a reset
  task automatic run_decode(output pass_end_e ending);
    int iterations = between(1, 6);
    int leg = 0;
    int parity = 0;
    int iter = 0;

    start_decode();
    idle(D_INIT - 1 - BANK_WORDS + below(3));
    cn_pass(parity);

    forever begin
      pass_end_e pass_end = END_COMPLETE;
      bit        leg_switch;
      int        draw = below(100);

      iter++;
      if (draw < 9) pass_end = END_START;
      else if (draw < 18) pass_end = END_STOP;
      else if (draw < 21) pass_end = END_RESET;
      else if (draw < 31 && RELAY && leg < LEGS_MAX - 1) pass_end = END_RESTART;
      leg_switch = RELAY && leg < LEGS_MAX - 1 && below(5) == 0;

      idle(below(3));
      vn_pass(iter, leg, leg_switch, pass_end, below(14), between(1, 6));

      case (pass_end)
        END_START, END_RESET: begin
          ending = pass_end;
          return;
        end
        END_STOP: begin
          change_epoch(END_STOP);
          idle(between(1, 12));
          ending = END_STOP;
          return;
        end
        END_RESTART: begin
          leg++;
          restart_sweep(leg, below(2));
          idle(D_RESTART - 1 - BANK_WORDS + below(3));
          cn_pass(parity);
        end
        default: begin
          if (leg_switch) leg++;
          parity = iter % 2;
          idle(L_VN - 1 + below(3));
          cn_pass(parity);
          if (iter >= iterations) begin
            idle(L_CHK + below(3));
            change_epoch(END_STOP);
            idle(between(1, 12));
            ending = END_STOP;
            return;
          end
          if (RELAY && leg < LEGS_MAX - 1 && below(8) == 0) begin
            idle(L_CHK + below(3));
            leg++;
            restart_sweep(leg, below(2));
            idle(D_RESTART - 1 - BANK_WORDS + below(3));
            cn_pass(parity);
          end
        end
      endcase
    end
  endtask

  initial begin
    int decodes;
    int seed;
    pass_end_e ending;

    // Reset holds from time zero, before the cycle process first drives it
    rst_n = 1'b0;
    done  = 1'b0;
    if (!$value$plusargs("decodes=%d", decodes)) decodes = DECODES_DEFAULT;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed + SEED_OFFSET);
    void'(rand32());
    stale_keep_percent = 50;

    cycle = 0;
    epoch = '0;
    epoch_changes = 0;
    change_cycle = -100;
    last_issue_cycle = -100;
    last_accept_cycle = -100;
    last_write_cycle = -100;
    last_report_cycle = -100;
    state_known = 1'b0;
    reset_cycles_left = 0;
    reset_start = 0;
    check_count = 0;
    decode_count = 0;
    pass_count = 0;
    report_count = 0;
    post_read_count = 0;
    stale_kept = '{0, 0, 0};
    stale_cleared = 0;
    fin_dropped_b = 0;
    fin_kept_before = 0;
    sum_before = 0;
    report_dropped = 0;
    report_kept_before = 0;
    start_in_flight = 0;
    stop_in_flight = 0;
    restart_in_flight = 0;
    restart_count = 0;
    switch_count = 0;
    saturated_count = 0;
    reset_count = 0;
    for (int index = 0; index < 2; index++) begin
      pipe_active[index]   = 1'b0;
      var_expected[index]  = 1'b0;
      post_expected[index] = 1'b0;
    end
    for (int table_bank = 0; table_bank < 2; table_bank++) begin
      for (int table_slot = 0; table_slot < 2; table_slot++) begin
        for (int bank = 0; bank < SLOTS; bank++) begin
          for (int word = 0; word < BANK_WORDS; word++) begin
            /* verilator unroll_disable */
            for (int lane = 0; lane < ZMAX; lane++) begin
              prior_table[table_bank][table_slot][bank][word][lane] = between(-128, 127);
              for (int leg = 0; leg < LEGS_MAX; leg++) begin
                strength_table[table_bank][table_slot][leg][bank][word][lane] = below(16);
              end
            end
          end
        end
      end
    end
    generate_code();
    drive_cmd   = '0;
    drive_sweep = '0;
    apply_reset(3);

    ending = END_STOP;
    for (int decode = 0; decode < decodes; decode++) begin
      if (ending == END_STOP) idle(below(4));
      run_decode(ending);
    end
    if (ending == END_START) start_decode();
    idle(L_VN + L_CHK + D_INIT);

    if (reports.size() != 0) fail($sformatf("%0d weight reports never came", reports.size()));
    $display("tb_vn_array %s: %0d checks, %0d decodes, %0d passes, %0d weight reports, %0d cycles",
             NAME, check_count, decode_count, pass_count, report_count, cycle);
    $display("tb_vn_array %s: stale sums kept valid at stage A offsets 0/1/2: %0d/%0d/%0d", NAME,
             stale_kept[0], stale_kept[1], stale_kept[2]);
    $display("tb_vn_array %s: stale sums cleared by the store: %0d", NAME, stale_cleared);
    $display("tb_vn_array %s: finalizes dropped in stage B: %0d", NAME, fin_dropped_b);
    $display("tb_vn_array %s: one cycle before a change, sums %0d, finalizes %0d, reports %0d",
             NAME, sum_before, fin_kept_before, report_kept_before);
    $display("tb_vn_array %s: pass reports dropped: %0d", NAME, report_dropped);
    $display("tb_vn_array %s: commands in flight at %0d starts, %0d stops, %0d restarts", NAME,
             start_in_flight, stop_in_flight, restart_in_flight);
    $display("tb_vn_array %s: %0d restarts, %0d leg switches, %0d saturated M, %0d resets", NAME,
             restart_count, switch_count, saturated_count, reset_count);
    $display("tb_vn_array %s: %0d posterior reads", NAME, post_read_count);
    if (stale_kept[0] == 0 || stale_kept[1] == 0 || stale_kept[2] == 0 || stale_cleared == 0 ||
        fin_dropped_b == 0 || fin_kept_before == 0 || sum_before == 0 || report_dropped == 0 ||
        report_kept_before == 0 || start_in_flight == 0 || stop_in_flight == 0 ||
        (RELAY && (restart_in_flight == 0 || switch_count == 0)) || saturated_count == 0 ||
        reset_count < 2) begin
      fail("the stimulus missed a case counted above");
    end
    final_check_count = check_count;
    done = 1'b1;
  end

endmodule
