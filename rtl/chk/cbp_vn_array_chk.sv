// Assertions on the variable-node array, bound into cbp_vn_array
module cbp_vn_array_chk
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cbp_cmd_t                                       cmd_cmd,
    input cbp_sweep_t                                     cmd_sweep,
    input logic       [EPOCH_W-1:0]                       cmd_epoch,
    input logic       [    Z_W-1:0]                       code_z,
    input cbp_cmd_t                                       sum_cmd,
    input logic       [  SLOTS-1:0][ZMAX-1:0][ MSG_W-1:0] sum_c2v,
    input cbp_cmd_t                                       var_cmd,
    input logic       [  SLOTS-1:0][ZMAX-1:0][POST_W-1:0] var_total,
    input logic       [  SLOTS-1:0][ZMAX-1:0]             var_hd,

    input logic                                       sweep_request,
    input logic [  SLOTS-1:0]                         request,
    input logic [  SLOTS-1:0]                         a_sum,
    input logic [  SLOTS-1:0]                         a_fin,
    input logic                                       a_sweep,
    input logic [  SLOTS-1:0][WORD_W-1:0]             a_word,
    input logic                                       a_init,
    input logic [  SLOTS-1:0]                         a_present,
    input logic [   ZMAX-1:0]                         next_lane_mask,
    input logic [  SLOTS-1:0]                         next_sum,
    input logic [  SLOTS-1:0]                         next_fin,
    input logic                                       next_sweep,
    input logic                                       next_init,
    input logic [  SLOTS-1:0]                         next_present,
    input logic [  SLOTS-1:0][WORD_W-1:0]             next_word,
    input logic [  SLOTS-1:0]                         b_fin_write,
    input logic                                       b_sweep_write,
    input logic [  SLOTS-1:0][WORD_W-1:0]             b_word,
    input logic [EPOCH_W-1:0]                         b_epoch,
    input logic [  SLOTS-1:0][  ZMAX-1:0][POST_W-1:0] b_post
);

  localparam int unsigned COUNT_W = 4;

  logic unused_fields;
  assign unused_fields = ^{cmd_sweep, sum_cmd, var_cmd, b_epoch};
  localparam int unsigned DELAY = STG_C2V_VAR;

  // The most negative codes lie outside the symmetric saturation
  localparam logic [MSG_W-1:0] MSG_OUT = {1'b1, {(MSG_W - 1) {1'b0}}};
  localparam logic [POST_W-1:0] POST_OUT = {1'b1, {(POST_W - 1) {1'b0}}};

  // Sweep words in order
  property p_sweep_next(logic [WORD_W-1:0] word);
    @(posedge clk) disable iff (!rst_n)
    cmd_sweep.valid && cmd_sweep.word == word
    |=> cmd_sweep.valid && cmd_sweep.word == word + 1'b1
        && cmd_sweep.kind == $past(
        cmd_sweep.kind
    ) && cmd_sweep.epoch == $past(
        cmd_sweep.epoch
    );
  endproperty

  a_sweep_word1 :
  assert property (p_sweep_next(2'd0))
  else $error("sweep word 1 does not follow word 0");

  a_sweep_word2 :
  assert property (p_sweep_next(2'd1))
  else $error("sweep word 2 does not follow word 1");

  a_sweep_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sweep.valid && cmd_sweep.word != '0 |-> $past(
      cmd_sweep.valid
  ))
  else $error("sweep starts at a word other than 0");

  a_sweep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sweep.valid |-> cmd_sweep.last == (cmd_sweep.word == WORD_W'(BANK_WORDS - 1)))
  else $error("sweep last flag not on the last word");

  a_sweep_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sweep.valid |-> cmd_sweep.kind == SWEEP_INIT || cmd_sweep.kind == SWEEP_RESTART)
  else $error("sweep of unknown kind");

  a_sweep_idle_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_sweep.valid |-> cmd_sweep.kind == SWEEP_NONE)
  else $error("idle sweep carries a kind");

  // The prior port is never asked by a sweep and a finalize at once
  a_prior_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_request |-> request == '0)
  else $error("finalize prior request meets a sweep");

  // The returned command is the issued one, three cycles later
  cbp_cmd_t cmd_delay[DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) begin
        cmd_delay[i] <= '0;
      end
    end else begin
      cmd_delay[0] <= cmd_cmd;
      for (int i = 1; i < DELAY; i++) begin
        cmd_delay[i] <= cmd_delay[i-1];
      end
    end
  end

  logic sum_matches;

  always_comb begin
    sum_matches = sum_cmd.valid == cmd_delay[DELAY-1].valid
        && sum_cmd.pass == cmd_delay[DELAY-1].pass
        && sum_cmd.epoch == cmd_delay[DELAY-1].epoch
        && sum_cmd.iter == cmd_delay[DELAY-1].iter
        && sum_cmd.wr_parity == cmd_delay[DELAY-1].wr_parity
        && sum_cmd.leg_switch == cmd_delay[DELAY-1].leg_switch
        && sum_cmd.pass_last == cmd_delay[DELAY-1].pass_last;
    for (int k = 0; k < SLOTS; k++) begin
      sum_matches = sum_matches
          && sum_cmd.slot[k].valid == cmd_delay[DELAY-1].slot[k].valid
          && sum_cmd.slot[k].word == cmd_delay[DELAY-1].slot[k].word
          && sum_cmd.slot[k].col_last == cmd_delay[DELAY-1].slot[k].col_last;
    end
  end

  // A stale command may come back without its valid bit, a current one always comes back
  a_sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_cmd.valid && sum_cmd.pass == PASS_VN |-> sum_matches)
  else $error("sum command is not the variable-node command issued %0d cycles before", DELAY);

  a_sum_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_delay[DELAY-1].valid && cmd_delay[DELAY-1].pass == PASS_VN
      && cmd_delay[DELAY-1].epoch == cmd_epoch |-> sum_matches)
  else $error("current variable-node command issued %0d cycles before has no sum", DELAY);

  // Early stage-A decode against the late one
  // The banks take their stage-A controls from flops loaded a cycle early. Each one must equal
  // the decode of sweep_q3 and sum.cmd in stage A, and the lane mask must match the Z of every
  // stage-A cycle that uses it.
  logic sum_live;
  logic [ZMAX-1:0] lane_mask;
  logic [ZMAX-1:0] early_lane_mask;
  logic [SLOTS-1:0] early_sum;
  logic [SLOTS-1:0] early_fin;
  logic early_sweep;
  logic early_init;
  logic [SLOTS-1:0] early_present;
  logic [SLOTS-1:0][WORD_W-1:0] early_word;

  assign sum_live = sum_cmd.valid && sum_cmd.pass == PASS_VN && sum_cmd.epoch == cmd_epoch;

  always_comb begin
    for (int j = 0; j < ZMAX; j++) begin
      lane_mask[j] = j < int'(code_z);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_lane_mask <= '0;
      early_sum <= '0;
      early_fin <= '0;
      early_sweep <= 1'b0;
      early_init <= 1'b0;
      early_present <= '0;
      early_word <= '0;
    end else begin
      early_lane_mask <= next_lane_mask;
      early_sum <= next_sum;
      early_fin <= next_fin;
      early_sweep <= next_sweep;
      early_init <= next_init;
      early_present <= next_present;
      early_word <= next_word;
    end
  end

  a_early_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_sweep == a_sweep && early_init == a_init)
  else $error("early sweep decode differs from stage A");

  a_early_lane_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_sweep || a_sum != '0 |-> early_lane_mask == lane_mask)
  else $error("registered lane mask differs from Z = %0d in stage A", code_z);

  for (genvar k = 0; k < SLOTS; k++) begin : g_early
    a_early_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        a_sum[k] == (sum_live && early_sum[k]) && a_fin[k] == (sum_live && early_fin[k]))
    else $error("early sum decode of slot %0d differs from stage A", k);

    a_early_select :
    assert property (@(posedge clk) disable iff (!rst_n)
        a_sweep || a_sum[k] |-> early_word[k] == a_word[k] && early_present[k] == a_present[k])
    else $error("early word or present of slot %0d differs from stage A", k);
  end

  // Any lane of a slot holding the code outside the symmetric range
  function automatic logic msg_out(input logic [ZMAX-1:0][MSG_W-1:0] lanes);
    for (int j = 0; j < ZMAX; j++) begin
      if (lanes[j] == MSG_OUT) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic post_out(input logic [ZMAX-1:0][POST_W-1:0] lanes);
    for (int j = 0; j < ZMAX; j++) begin
      if (lanes[j] == POST_OUT) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Any lane at or above Z that is not zero
  function automatic logic idle_lane_set(input logic [ZMAX-1:0][POST_W-1:0] total,
                                         input logic [ZMAX-1:0] hd, input logic [Z_W-1:0] z);
    for (int j = 0; j < ZMAX; j++) begin
      if (Z_W'(j) >= z && (total[j] != '0 || hd[j])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Epoch changes seen by each command in flight, for the sum stage and stage B after it
  logic [EPOCH_W-1:0] epoch_previous_q;
  logic               epoch_change;
  logic [    DELAY:0] stale_q;
  logic [    DELAY:0] stale_now;

  assign epoch_change = cmd_epoch != epoch_previous_q;
  assign stale_now = stale_q | {(DELAY + 1) {epoch_change}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_previous_q <= '0;
      stale_q          <= '0;
    end else begin
      epoch_previous_q <= cmd_epoch;
      stale_q          <= {stale_now[DELAY-1:0], 1'b0};
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    a_c2v_range :
    assert property (@(posedge clk) disable iff (!rst_n) a_sum[k] |-> !msg_out(sum_c2v[k]))
    else $error("c2v of slot %0d outside +-%0d", k, MSG_MAX);

    a_post_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_fin_write[k] || b_sweep_write |-> !post_out(
        b_post[k]
    ))
    else $error("posterior of slot %0d outside +-%0d", k, POST_MAX);

    a_total_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        var_cmd.valid && var_cmd.pass == PASS_CN |-> !post_out(
        var_total[k]
    ))
    else $error("total of slot %0d outside +-%0d", k, POST_MAX);

    a_idle_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        var_cmd.valid && var_cmd.pass == PASS_CN |-> !idle_lane_set(
        var_total[k], var_hd[k], code_z
    ))
    else $error("idle lane of slot %0d is not zero", k);

    // Epoch rule
    a_stale_sum :
    assert property (@(posedge clk) disable iff (!rst_n) stale_now[DELAY-1] |-> !a_sum[k])
    else $error("stale sum accepted in slot %0d", k);

    a_stale_fin :
    assert property (@(posedge clk) disable iff (!rst_n) stale_now[DELAY] |-> !b_fin_write[k])
    else $error("stale finalize written in slot %0d", k);

    a_fin_follows_sum :
    assert property (@(posedge clk) disable iff (!rst_n) b_fin_write[k] |-> $past(
        a_fin[k]
    ) && $past(
        a_word[k]
    ) == b_word[k])
    else $error("finalize in slot %0d without its last sum", k);

    a_fin_not_sweep :
    assert property (@(posedge clk) disable iff (!rst_n)
        sum_cmd.valid && sum_cmd.pass == PASS_VN && sum_cmd.slot[k].valid && !stale_now[DELAY-1]
        |-> a_sum[k])
    else $error("current sum in slot %0d not accepted, lost to a sweep or dropped", k);

    // Sums since the last finalize of each column: at least one, at most the column weight
    logic [BANK_WORDS-1:0][COUNT_W-1:0] sums;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sums <= '0;
      end else begin
        for (int w = 0; w < BANK_WORDS; w++) begin
          if (a_sweep && a_word[k] == WORD_W'(w)) begin
            sums[w] <= '0;
          end else if (a_sum[k] && a_word[k] == WORD_W'(w)) begin
            sums[w] <= a_fin[k] ? '0 : sums[w] + 1'b1;
          end
        end
      end
    end

    for (genvar w = 0; w < BANK_WORDS; w++) begin : g_word
      a_column_weight :
      assert property (@(posedge clk) disable iff (!rst_n)
          a_sum[k] && a_word[k] == WORD_W'(w) |-> sums[w] < COUNT_W'(COL_WEIGHT_MAX))
      else $error("slot %0d word %0d summed more than %0d blocks", k, w, COL_WEIGHT_MAX);

      a_column_weight_armed :
      cover property (@(posedge clk) disable iff (!rst_n) a_sum[k] && a_word[k] == WORD_W'(w));
    end
  end

  // Antecedents
  a_sweep_word1_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_sweep.valid && cmd_sweep.word == 2'd0);
  a_sweep_word2_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_sweep.valid && cmd_sweep.word == 2'd1);
  a_sweep_start_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_sweep.valid && cmd_sweep.word != '0);
  a_sweep_last_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_sweep.valid);
  a_sweep_kind_armed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_sweep.valid);
  a_sweep_idle_kind_armed :
  cover property (@(posedge clk) disable iff (!rst_n) !cmd_sweep.valid);
  a_prior_owner_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_request);
  a_sum_aligned_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sum_cmd.valid && sum_cmd.pass == PASS_VN);
  a_sum_present_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_delay[DELAY-1].valid && cmd_delay[DELAY-1].pass == PASS_VN
      && cmd_delay[DELAY-1].epoch == cmd_epoch);
  a_early_lane_mask_armed :
  cover property (@(posedge clk) disable iff (!rst_n) a_sweep || a_sum != '0);

  for (genvar k = 0; k < SLOTS; k++) begin : g_armed
    a_early_select_armed :
    cover property (@(posedge clk) disable iff (!rst_n) a_sweep || a_sum[k]);
    a_c2v_range_armed :
    cover property (@(posedge clk) disable iff (!rst_n) a_sum[k]);
    a_post_range_armed :
    cover property (@(posedge clk) disable iff (!rst_n) b_fin_write[k] || b_sweep_write);
    a_total_range_armed :
    cover property (@(posedge clk) disable iff (!rst_n) var_cmd.valid && var_cmd.pass == PASS_CN);
    a_idle_lane_armed :
    cover property (@(posedge clk) disable iff (!rst_n) var_cmd.valid && var_cmd.pass == PASS_CN);
    a_stale_sum_armed :
    cover property (@(posedge clk) disable iff (!rst_n) stale_now[DELAY-1]);
    a_stale_fin_armed :
    cover property (@(posedge clk) disable iff (!rst_n) stale_now[DELAY]);
    a_fin_follows_sum_armed :
    cover property (@(posedge clk) disable iff (!rst_n) b_fin_write[k]);
    a_fin_not_sweep_armed :
    cover property (@(posedge clk) disable iff (!rst_n)
        sum_cmd.valid && sum_cmd.pass == PASS_VN && sum_cmd.slot[k].valid && !stale_now[DELAY-1]);
  end

endmodule
