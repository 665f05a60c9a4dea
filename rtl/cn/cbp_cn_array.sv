// Check-node array. In a check-node pass each row tag reduces its slots' v2c magnitudes to
// min1, min2 and the column of min1 in cycle k + 3 and merges the result into the row's state
// in cycle k + 4, folding the syndrome bit into the sign and hd parities at the row's first
// piece. A row is marked ready one cycle before a variable-node beat may read it, and the
// variable-node pass forms c2v from the row state and the stored edge signs.
module cbp_cn_array
  import cbp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          cbp_cmd_if.unit cmd,
          cbp_syn_if.cn   syn,
          cbp_v2c_if.cn   v2c,
          cbp_c2v_if.cn   c2v,
          cbp_check_if.cn check
);

  localparam int unsigned TAGS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_SLOTS = SLOTS / HALVES;

  cbp_cmd_t                                                 issue_cmd;
  // The command copy also carries fields for the other units
  /* verilator lint_off UNUSEDSIGNAL */
  cbp_cmd_t                                                 arrive_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     issue_cn_live;
  logic                                                     issue_vn_live;
  logic                                                     arrive_live;

  logic     [ MB_MAX-1:0][  ZMAX-1:0]                       syndrome_q;
  logic     [   ZMAX-1:0]                                   lane_mask_q;
  logic     [ MB_MAX-1:0]                                   ready_q;
  logic     [ MB_MAX-1:0]                                   ready_set;
  logic     [ MB_MAX-1:0]                                   ready_clear;

  // Reduction stage, cycle k + 3
  logic     [  SLOTS-1:0][  ZMAX-1:0][MAG_W-1:0]            magnitude;
  logic     [  SLOTS-1:0][  ZMAX-1:0]                       sign;
  logic     [   TAGS-1:0][ SLOTS-1:0]                       take;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][MAG_W-1:0] half_min1;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][MAG_W-1:0] half_min2;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][COL_W-1:0] half_idx;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       sign_xor;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       hd_xor;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       syndrome_row;
  logic     [   TAGS-1:0][MB_MAX-1:0]                       row_sel;

  // Merge stage, cycle k + 4
  logic     [   TAGS-1:0]                                   merge_en_q;
  logic     [   TAGS-1:0]                                   merge_first_q;
  logic     [   TAGS-1:0]                                   merge_last_q;
  logic     [   TAGS-1:0][MB_MAX-1:0]                       row_sel_q;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][MAG_W-1:0] half_min1_q;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][MAG_W-1:0] half_min2_q;
  logic     [   TAGS-1:0][HALVES-1:0][ ZMAX-1:0][COL_W-1:0] half_idx_q;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       sign_xor_q;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       hd_xor_q;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       syndrome_row_q;
  logic                                                     live_q;
  logic                                                     pass_last_q;
  logic     [ ITER_W-1:0]                                   iter_q;
  logic     [EPOCH_W-1:0]                                   epoch_q;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       merged_hd_parity;

  // Variable-node reads, cycle k
  logic     [   TAGS-1:0][ ROW_W-1:0]                       read_row;
  logic     [   TAGS-1:0][  ZMAX-1:0][MAG_W-1:0]            read_min1;
  logic     [   TAGS-1:0][  ZMAX-1:0][MAG_W-1:0]            read_min2;
  logic     [   TAGS-1:0][  ZMAX-1:0][COL_W-1:0]            read_idx;
  logic     [   TAGS-1:0][  ZMAX-1:0]                       read_parity;
  logic     [  SLOTS-1:0][  ZMAX-1:0]                       read_sign;

  assign issue_cmd = cmd.cmd;
  assign arrive_cmd = v2c.cmd;

  // Only commands of the current epoch take effect
  assign issue_cn_live = issue_cmd.valid && (issue_cmd.pass == PASS_CN) &&
      (issue_cmd.epoch == cmd.epoch);
  assign issue_vn_live = issue_cmd.valid && (issue_cmd.pass == PASS_VN) &&
      (issue_cmd.epoch == cmd.epoch);
  assign arrive_live = arrive_cmd.valid && (arrive_cmd.pass == PASS_CN) &&
      (arrive_cmd.epoch == cmd.epoch);

  // Syndrome of the decode in flight
  always_ff @(posedge clk) begin
    if (syn.take) begin
      syndrome_q <= syn.syndrome;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ZMAX; lane++) begin
      lane_mask_q[lane] <= Z_W'(lane) < cmd.ctx.code.z;
    end
  end

  // Row ready
  always_comb begin
    ready_set   = '0;
    ready_clear = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int row = 0; row < MB_MAX; row++) begin
        if (issue_cn_live && issue_cmd.row_valid[tag] && issue_cmd.first[tag] &&
            (issue_cmd.row[tag] == ROW_W'(row))) begin
          ready_clear[row] = 1'b1;
        end
        if (arrive_live && arrive_cmd.row_valid[tag] && arrive_cmd.last[tag] &&
            (arrive_cmd.row[tag] == ROW_W'(row))) begin
          ready_set[row] = 1'b1;
        end
      end
    end
  end

  // The last piece arrives in cycle x + 3, so ready shows from x + 4 and the row state is
  // written at the end of x + 4, in time for a variable-node read in x + 5.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= (ready_q | ready_set) & ~ready_clear;
    end
  end

  assign check.row_ready = ready_q;

  // Magnitudes and signs
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_lane
      logic [MSG_W-1:0] message;
      logic [MAG_W-1:0] negated;

      assign message = v2c.v2c[slot][lane];
      assign negated = MAG_W'(~message + MSG_W'(1));
      assign sign[slot][lane] = message[MSG_W-1];
      assign magnitude[slot][lane] = message[MSG_W-1] ? negated[MAG_W-1:0] : message[MAG_W-1:0];
    end

    cbp_cn_sign_store u_sign_store (
        .clk(clk),
        .write_en(arrive_live && arrive_cmd.slot[slot].valid),
        .write_addr(arrive_cmd.slot[slot].addr),
        .write_sign(sign[slot]),
        .read_addr(issue_cmd.slot[slot].addr),
        .read_sign(read_sign[slot])
    );
  end

  // Reduction per row tag
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_take
      assign take[tag][slot] = arrive_live && arrive_cmd.slot[slot].valid &&
          (arrive_cmd.slot[slot].tag == tag[0]);
    end

    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_lane
      logic [SLOTS-1:0] lane_sign;
      logic [SLOTS-1:0] lane_hd;

      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_bits
        assign lane_sign[slot] = sign[slot][lane];
        assign lane_hd[slot]   = v2c.hd[slot][lane];
      end

      assign sign_xor[tag][lane] = ^(lane_sign & take[tag]);
      assign hd_xor[tag][lane]   = ^(lane_hd & take[tag]);

      for (genvar half = 0; half < HALVES; half++) begin : g_half
        logic [HALF_SLOTS-1:0][MAG_W-1:0] half_mag;
        logic [HALF_SLOTS-1:0][COL_W-1:0] half_col;

        for (genvar n = 0; n < HALF_SLOTS; n++) begin : g_leaf
          assign half_mag[n] = magnitude[half*HALF_SLOTS+n][lane];
          assign half_col[n] = arrive_cmd.slot[half*HALF_SLOTS+n].col;
        end

        cbp_cn_quad_tree u_tree (
            .take(take[tag][half*HALF_SLOTS+:HALF_SLOTS]),
            .mag (half_mag),
            .col (half_col),
            .min1(half_min1[tag][half][lane]),
            .min2(half_min2[tag][half][lane]),
            .idx (half_idx[tag][half][lane])
        );
      end
    end

    always_comb begin
      syndrome_row[tag] = '0;
      for (int row = 0; row < MB_MAX; row++) begin
        row_sel[tag][row] = arrive_cmd.row[tag] == ROW_W'(row);
        syndrome_row[tag] = syndrome_row[tag] | (syndrome_q[row] & {ZMAX{row_sel[tag][row]}});
      end
    end
  end

  // Reduction registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_en_q    <= '0;
      merge_first_q <= '0;
      merge_last_q  <= '0;
      live_q        <= 1'b0;
      pass_last_q   <= 1'b0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        merge_en_q[tag] <= arrive_live && arrive_cmd.row_valid[tag];
      end
      merge_first_q <= arrive_cmd.first;
      merge_last_q  <= arrive_cmd.last;
      live_q        <= arrive_live;
      pass_last_q   <= arrive_live && arrive_cmd.pass_last;
    end
  end

  always_ff @(posedge clk) begin
    row_sel_q      <= row_sel;
    half_min1_q    <= half_min1;
    half_min2_q    <= half_min2;
    half_idx_q     <= half_idx;
    sign_xor_q     <= sign_xor;
    hd_xor_q       <= hd_xor;
    syndrome_row_q <= syndrome_row;
    iter_q         <= arrive_cmd.iter;
    epoch_q        <= arrive_cmd.epoch;
  end

  // Row states
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_read
    assign read_row[tag] = issue_cmd.row[tag];
  end

  cbp_cn_row_state #(
      .PORTS(TAGS)
  ) u_row_state (
      .clk(clk),
      .merge_en(merge_en_q),
      .merge_first(merge_first_q),
      .merge_row_sel(row_sel_q),
      .half_min1(half_min1_q),
      .half_min2(half_min2_q),
      .half_idx(half_idx_q),
      .sign_xor(sign_xor_q),
      .hd_xor(hd_xor_q),
      .syndrome_row(syndrome_row_q),
      .hd_parity(merged_hd_parity),
      .read_row(read_row),
      .read_min1(read_min1),
      .read_min2(read_min2),
      .read_idx(read_idx),
      .read_parity(read_parity)
  );

  // Check result
  cbp_cn_unsat #(
      .TAGS(TAGS)
  ) u_unsat (
      .clk(clk),
      .rst_n(rst_n),
      .piece_live(live_q),
      .piece_pass_last(pass_last_q),
      .piece_iter(iter_q),
      .piece_epoch(epoch_q),
      .row_done(merge_en_q & merge_last_q),
      .hd_parity(merged_hd_parity),
      .epoch(cmd.epoch),
      .lane_mask(lane_mask_q),
      .syndrome(syndrome_q),
      .mb(cmd.ctx.code.mb),
      .row_used(cmd.ctx.code.row_used),
      .check_valid(check.valid),
      .check_unsat(check.unsat),
      .check_iter(check.iter),
      .check_epoch(check.epoch)
  );

  // c2v forming
  cbp_cn_c2v #(
      .TAGS(TAGS)
  ) u_c2v (
      .clk(clk),
      .rst_n(rst_n),
      .issue_cmd(issue_cmd),
      .issue_live(issue_vn_live),
      .row_min1(read_min1),
      .row_min2(read_min2),
      .row_idx(read_idx),
      .row_parity(read_parity),
      .edge_sign(read_sign),
      .alpha(cmd.ctx.settings.alpha),
      .lane_mask(lane_mask_q),
      .c2v_cmd(c2v.cmd),
      .c2v_msg(c2v.c2v)
  );

endmodule
