// Variable-node array: the column state of all eight column banks and its update.
// Check-node commands read totals and hard decisions, variable-node commands add the returned
// c2v into the column sums and finalize a column at its last block over two cycles. Sweeps
// initialize or restart the state word by word, and the weight of every finalized pass is summed
// over the banks and reported to the selector.
module cbp_vn_array
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1
) (
    input logic           clk,
    input logic           rst_n,
          cbp_cmd_if.unit cmd,
          cbp_prior_if.vn prior,
          cbp_var_if.vn   var_out,
          cbp_sum_if.vn   sum,
          cbp_post_if.vn  post,
          cbp_trace_if.vn trace
);

  localparam int unsigned BANK_SHARE_W = PRIOR_W + $clog2(ZMAX);
  localparam int unsigned CYCLE_SHARE_W = BANK_SHARE_W + $clog2(SLOTS);

  // Lanes and columns of the code
  logic [ZMAX-1:0] next_lane_mask;
  logic [SLOTS-1:0][BANK_WORDS-1:0] present;

  always_comb begin
    for (int j = 0; j < ZMAX; j++) begin
      next_lane_mask[j] = Z_W'(j) < cmd.ctx.code.z;
    end
    for (int k = 0; k < SLOTS; k++) begin
      for (int w = 0; w < BANK_WORDS; w++) begin
        present[k][w] = cmd.colmap.col_of[k][w].valid
                        && cmd.colmap.col_of[k][w].col < cmd.ctx.code.nb;
      end
    end
  end

  // Prior requests, one cycle after issue
  logic                               cmd_live;
  logic       [SLOTS-1:0]             request_q;
  logic       [SLOTS-1:0][WORD_W-1:0] request_word_q;
  logic       [LEG_W-1:0]             request_leg_q;
  cbp_sweep_t                         sweep_q1;
  cbp_sweep_t                         sweep_q2;
  cbp_sweep_t                         sweep_q3;
  logic       [SLOTS-1:0]             sum_slot_q1;
  logic       [SLOTS-1:0]             sum_slot_q2;
  logic       [SLOTS-1:0]             sum_last_q1;
  logic       [SLOTS-1:0]             sum_last_q2;
  logic       [SLOTS-1:0][WORD_W-1:0] sum_word_q2;

  assign cmd_live = cmd.cmd.valid && cmd.cmd.pass == PASS_VN && cmd.cmd.epoch == cmd.epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
      request_word_q <= '0;
      request_leg_q <= '0;
      sweep_q1 <= '0;
      sweep_q2 <= '0;
      sweep_q3 <= '0;
      sum_slot_q1 <= '0;
      sum_slot_q2 <= '0;
      sum_last_q1 <= '0;
      sum_last_q2 <= '0;
      sum_word_q2 <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        request_q[k] <= cmd_live && cmd.cmd.slot[k].valid && cmd.cmd.slot[k].col_last;
        request_word_q[k] <= cmd.cmd.slot[k].word;
        sum_slot_q1[k] <= cmd.cmd.slot[k].valid;
        sum_last_q1[k] <= cmd.cmd.slot[k].col_last;
      end
      request_leg_q <= cmd.cmd.leg;
      sweep_q1 <= cmd.sweep;
      sweep_q2 <= sweep_q1;
      sweep_q3 <= sweep_q2;
      sum_slot_q2 <= sum_slot_q1;
      sum_last_q2 <= sum_last_q1;
      sum_word_q2 <= request_word_q;
    end
  end

  logic sweep_request;

  assign sweep_request = sweep_q1.valid
      && (sweep_q1.kind == SWEEP_INIT || sweep_q1.kind == SWEEP_RESTART);

  assign prior.rd_bank = cmd.ctx.bank;
  assign prior.rd_slot = cmd.ctx.slot;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      prior.rd_valid[k] = sweep_request || request_q[k];
      prior.rd_word[k]  = sweep_request ? sweep_q1.word : request_word_q[k];
      if (RELAY) begin
        prior.rd_leg[k] = sweep_request ? sweep_q1.leg : request_leg_q;
      end else begin
        prior.rd_leg[k] = '0;
      end
    end
  end

  // Stage A control, a cycle early
  // We decode the stage-A controls from sweep_q2 and our own copy of the command, which equals
  // sum.cmd a cycle later, and every bank registers its own copy. This keeps the Z comparators
  // and the sweep decode out of stage A, where they fanned out to all eight banks. The epoch
  // test stays in stage A because the epoch can move in between. The lane mask and present
  // bits are good from the first sweep on, because the context is loaded with the init sweep.
  logic                         next_sweep;
  logic                         next_init;
  logic [SLOTS-1:0]             next_sum;
  logic [SLOTS-1:0]             next_fin;
  logic [SLOTS-1:0]             next_present;
  logic [SLOTS-1:0][WORD_W-1:0] next_word;

  assign next_sweep = sweep_q2.valid
      && (sweep_q2.kind == SWEEP_INIT || sweep_q2.kind == SWEEP_RESTART);
  assign next_init = next_sweep && sweep_q2.kind == SWEEP_INIT;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      next_sum[k] = sum_slot_q2[k] && !next_sweep;
      next_fin[k] = next_sum[k] && sum_last_q2[k];
      if (next_sweep) begin
        next_word[k] = sweep_q2.word;
        next_present[k] = present[k][sweep_q2.word];
      end else begin
        next_word[k] = sum_word_q2[k];
        next_present[k] = 1'b1;
      end
    end
  end

  // Stage A, three cycles after issue
  // The banks run on the early decode, and this one feeds stage B, the trace and the checker
  logic                         sum_live;
  logic                         a_sweep;
  logic                         a_init;
  logic [SLOTS-1:0]             a_sum;
  logic [SLOTS-1:0]             a_fin;
  logic [SLOTS-1:0]             a_present;
  logic [SLOTS-1:0][WORD_W-1:0] a_word;
  logic [SLOTS-1:0][ COL_W-1:0] a_col;

  assign sum_live = sum.cmd.valid && sum.cmd.pass == PASS_VN && sum.cmd.epoch == cmd.epoch;
  assign a_sweep = sweep_q3.valid
      && (sweep_q3.kind == SWEEP_INIT || sweep_q3.kind == SWEEP_RESTART);
  assign a_init = a_sweep && sweep_q3.kind == SWEEP_INIT;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      // A sweep owns the bank in its cycle, so a sum that meets it is dropped
      a_sum[k] = sum_live && sum.cmd.slot[k].valid && !a_sweep;
      a_fin[k] = a_sum[k] && sum.cmd.slot[k].col_last;
      if (a_sweep) begin
        a_word[k] = sweep_q3.word;
        a_present[k] = present[k][sweep_q3.word];
        a_col[k] = cmd.colmap.col_of[k][sweep_q3.word].col;
      end else begin
        a_word[k] = sum.cmd.slot[k].word;
        a_present[k] = 1'b1;
        a_col[k] = sum.cmd.slot[k].col;
      end
    end
  end

  // Stage B control
  logic [  SLOTS-1:0]             b_fin_q;
  logic [  SLOTS-1:0]             b_present_q;
  logic [  SLOTS-1:0]             b_unused_q;
  logic [  SLOTS-1:0][WORD_W-1:0] b_word_q;
  logic [  SLOTS-1:0][ COL_W-1:0] b_col_q;
  logic                           b_sweep_q;
  logic                           b_init_q;
  logic                           b_first_q;
  logic                           b_last_q;
  logic                           b_parity_q;
  logic                           b_mu_only_q;
  logic [EPOCH_W-1:0]             b_epoch_q;
  logic [ ITER_W-1:0]             b_iter_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_fin_q <= '0;
      b_present_q <= '0;
      b_unused_q <= '0;
      b_word_q <= '0;
      b_col_q <= '0;
      b_sweep_q <= 1'b0;
      b_init_q <= 1'b0;
      b_first_q <= 1'b0;
      b_last_q <= 1'b0;
      b_parity_q <= 1'b0;
      b_mu_only_q <= 1'b0;
      b_epoch_q <= '0;
      b_iter_q <= '0;
    end else begin
      b_fin_q <= a_fin;
      b_present_q <= a_present;
      for (int k = 0; k < SLOTS; k++) begin
        b_unused_q[k] <= a_init && a_present[k] &&
            !cmd.ctx.code.col_used[a_col[k][$clog2(NB_MAX)-1:0]];
      end
      b_word_q <= a_word;
      b_col_q <= a_col;
      b_sweep_q <= a_sweep;
      b_init_q <= a_init;
      b_first_q <= a_sweep && sweep_q3.word == '0;
      b_parity_q <= sum.cmd.wr_parity;
      if (a_sweep) begin
        b_last_q <= sweep_q3.last;
        b_mu_only_q <= 1'b1;
        b_epoch_q <= sweep_q3.epoch;
        b_iter_q <= '0;
      end else begin
        b_last_q <= sum_live && sum.cmd.pass_last;
        b_mu_only_q <= sum.cmd.leg_switch;
        b_epoch_q <= sum.cmd.epoch;
        b_iter_q <= sum.cmd.iter;
      end
    end
  end

  logic             b_live;
  logic [SLOTS-1:0] b_fin_write;
  logic [SLOTS-1:0] b_share;
  logic             b_report;

  // Stage B writes only while the command's epoch is still current, so a pass that is dropped
  // between its sum and its finalize leaves the state alone.
  assign b_live = b_epoch_q == cmd.epoch;
  assign b_fin_write = b_live ? b_fin_q : '0;
  assign b_share = b_fin_write | (b_init_q ? '1 : '0);
  assign b_report = b_last_q && (b_init_q || (!b_sweep_q && b_live));

  // Banks
  logic [SLOTS-1:0][ZMAX-1:0][POST_W-1:0] var_total;
  logic [SLOTS-1:0][ZMAX-1:0] var_hd;
  logic [SLOTS-1:0][ZMAX-1:0][POST_W-1:0] post_value;
  logic [SLOTS-1:0][ZMAX-1:0] post_hd;
  logic [SLOTS-1:0][ZMAX-1:0][POST_W-1:0] b_post;
  logic signed [SLOTS-1:0][BANK_SHARE_W-1:0] bank_share;

  for (genvar k = 0; k < SLOTS; k++) begin : g_bank
    cbp_vn_bank #(
        .RELAY(RELAY)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .next_lane_mask(next_lane_mask),
        .var_rd_valid(cmd.cmd.valid && cmd.cmd.pass == PASS_CN && cmd.cmd.slot[k].valid),
        .var_rd_word(cmd.cmd.slot[k].word),
        .var_rd_parity(cmd.cmd.rd_parity),
        .var_total(var_total[k]),
        .var_hd(var_hd[k]),
        .post_rd_valid(post.rd_valid),
        .post_rd_word(post.rd_word),
        .post_rd_parity(post.rd_parity),
        .post_value(post_value[k]),
        .post_hd(post_hd[k]),
        .next_sum(next_sum[k]),
        .next_fin(next_fin[k]),
        .next_sweep(next_sweep),
        .next_init(next_init),
        .next_src_parity(sweep_q2.src_parity),
        .next_present(next_present[k]),
        .next_word(next_word[k]),
        .a_live(sum_live),
        .a_c2v(sum.c2v[k]),
        .a_prior(prior.prior[k]),
        .a_strength(prior.strength[k]),
        .b_fin_write(b_fin_write[k]),
        .b_sweep_write(b_sweep_q),
        .b_mu_only(b_mu_only_q),
        .b_parity(b_parity_q),
        .b_word(b_word_q[k]),
        .b_share(b_share[k]),
        .b_post(b_post[k]),
        .share(bank_share[k])
    );
  end

  // Check-node pass outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      var_out.cmd <= '0;
    end else begin
      var_out.cmd <= cmd.cmd;
    end
  end

  assign var_out.total = var_total;
  assign var_out.hd = var_hd;

  assign post.post = post_value;
  assign post.hd = post_hd;

  // Weight control, aligned with the bank shares two cycles after stage B
  typedef struct packed {
    logic               share;
    logic               first;
    logic               report;
    logic               init;
    logic [SLOTS-1:0]   unused;
    logic [EPOCH_W-1:0] epoch;
    logic [ITER_W-1:0]  iter;
  } weight_ctl_t;

  weight_ctl_t weight_b;
  weight_ctl_t weight_q1;
  weight_ctl_t weight_q2;
  weight_ctl_t weight_q3;

  always_comb begin
    weight_b.share  = |b_share;
    weight_b.first  = b_sweep_q && b_first_q;
    weight_b.report = b_report;
    weight_b.init   = b_init_q;
    weight_b.unused = b_unused_q;
    weight_b.epoch  = b_epoch_q;
    weight_b.iter   = b_iter_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_q1 <= '0;
      weight_q2 <= '0;
      weight_q3 <= '0;
    end else begin
      weight_q1 <= weight_b;
      weight_q2 <= weight_q1;
      weight_q3 <= weight_q2;
    end
  end

  // Sum over the banks
  logic signed [CYCLE_SHARE_W-1:0] cycle_share;
  logic signed [CYCLE_SHARE_W-1:0] cycle_unused;
  logic signed [CYCLE_SHARE_W-1:0] cycle_share_q;
  logic signed [CYCLE_SHARE_W-1:0] cycle_unused_q;

  always_comb begin
    cycle_share  = '0;
    cycle_unused = '0;
    for (int k = 0; k < SLOTS; k++) begin
      cycle_share += CYCLE_SHARE_W'($signed(bank_share[k]));
      // Masking the operand keeps the adds a plain chain, without a multiplexer after each
      cycle_unused += weight_q2.unused[k] ? CYCLE_SHARE_W'($signed(bank_share[k])) : '0;
    end
  end

  always_ff @(posedge clk) begin
    cycle_share_q  <= cycle_share;
    cycle_unused_q <= cycle_unused;
  end

  // Pass accumulation and report
  logic signed [WEIGHT_W-1:0] weight_acc_q;
  logic signed [WEIGHT_W-1:0] unused_acc_q;
  logic signed [WEIGHT_W-1:0] weight_base;
  logic signed [WEIGHT_W-1:0] weight_addend;
  logic signed [WEIGHT_W-1:0] weight_next;
  logic signed [WEIGHT_W-1:0] unused_next;
  logic signed [WEIGHT_W-1:0] pass_weight;
  logic                       w_valid_q;
  logic signed [WEIGHT_W-1:0] w_value_q;
  logic        [  ITER_W-1:0] w_iter_q;
  logic        [ EPOCH_W-1:0] w_epoch_q;

  always_comb begin
    weight_base   = weight_q3.first ? '0 : weight_acc_q;
    weight_addend = weight_q3.share ? WEIGHT_W'(cycle_share_q) : '0;
    weight_next   = weight_base + weight_addend;

    // Columns without blocks never finalize and keep M equal to the prior, so their share from
    // the init sweep is added to every pass. One three-input add keeps it off a second carry.
    pass_weight   = weight_base + weight_addend + unused_acc_q;

    unused_next   = unused_acc_q;
    if (weight_q3.init) begin
      unused_next = (weight_q3.first ? '0 : unused_acc_q)
          + (weight_q3.share ? WEIGHT_W'(cycle_unused_q) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_acc_q <= '0;
      unused_acc_q <= '0;
      w_valid_q <= 1'b0;
      w_value_q <= '0;
      w_iter_q <= '0;
      w_epoch_q <= '0;
    end else begin
      unused_acc_q <= unused_next;
      w_valid_q <= weight_q3.report;
      if (weight_q3.report) begin
        weight_acc_q <= '0;
        w_value_q <= weight_q3.init ? weight_next : pass_weight;
        w_iter_q <= weight_q3.iter;
        w_epoch_q <= weight_q3.epoch;
      end else begin
        weight_acc_q <= weight_next;
      end
    end
  end

  // Fields the array has no use for, such as the settings and the row part of the commands
  logic unused_fields;
  assign unused_fields = ^{sweep_q3.leg, sweep_q3.src_parity, weight_q3.unused, cmd.ctx, cmd.colmap, sum.cmd};

  assign post.w_valid = w_valid_q;
  assign post.w_value = w_value_q;
  assign post.w_iter = w_iter_q;
  assign post.w_epoch = w_epoch_q;

  // Trace of every written posterior
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      trace.fin_valid[k] = b_fin_write[k] || (b_init_q && b_present_q[k]);
    end
    trace.fin_col  = b_col_q;
    trace.fin_iter = b_iter_q;
    trace.fin_post = b_post;
    for (int k = 0; k < SLOTS; k++) begin
      for (int j = 0; j < ZMAX; j++) begin
        trace.fin_hd[k][j] = b_post[k][j][POST_W-1];
      end
    end
  end

endmodule
