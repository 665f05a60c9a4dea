// Message store and shift network. Each slot owns one c2v bank and one modulo-Z rotator. In a
// check-node pass we read the stored c2v word at issue, form v2c = sat6(T - c2v) against the
// totals from the VN array, rotate v2c and hd into check alignment and hand them to the CN
// array. In a variable-node pass we rotate the CN array's c2v back into variable alignment,
// write it over the stored word and pass it on to the VN array. The rotator is shared by both
// passes because their commands never meet in one pipeline stage.
module cbp_msg_store
  import cbp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          cbp_cmd_if.unit cmd,
          cbp_var_if.msg  var_in,
          cbp_v2c_if.msg  v2c,
          cbp_c2v_if.msg  c2v,
          cbp_sum_if.msg  sum
);

  localparam int unsigned LANE_BITS = MSG_W + 1;
  localparam int unsigned HD_BIT = MSG_W;
  localparam int unsigned WORD_BITS = ZMAX * MSG_W;
  localparam int unsigned DIFF_W = POST_W + 1;
  localparam logic [LANE_BITS-1:0] V2C_NEUTRAL = {1'b0, MSG_W'(MSG_MAX)};
  localparam logic [LANE_BITS-1:0] SUM_NEUTRAL = '0;

  typedef logic [ZMAX-1:0][LANE_BITS-1:0] lane_word_t;

  // Command in the issue cycle k and its copies for cycles k+1, k+2 and k+3
  cbp_cmd_t                                  issue_cmd;
  cbp_cmd_t                                  var_cmd;
  cbp_cmd_t                                  rot_cmd;
  cbp_cmd_t                                  out_cmd;
  logic       [  EPOCH_W-1:0]                current_epoch;
  logic       [      Z_W-1:0]                code_z;

  logic                                      out_current;
  cbp_cmd_t                                  v2c_cmd;
  cbp_cmd_t                                  sum_cmd;

  logic       [    SLOTS-1:0]                read_req;
  logic       [    SLOTS-1:0]                write_req;
  logic       [    SLOTS-1:0][WORD_BITS-1:0] ram_rdata;
  logic       [    SLOTS-1:0][WORD_BITS-1:0] ram_wdata;
  logic       [    SLOTS-1:0][   ADDR_W-1:0] ram_addr;

  lane_word_t [    SLOTS-1:0]                var_word;
  lane_word_t [    SLOTS-1:0]                var_word_q;
  logic       [    SLOTS-1:0][  SHIFT_W-1:0] amount_q;
  logic       [    SLOTS-1:0][      Z_W-1:0] rot_z_q;
  lane_word_t [    SLOTS-1:0]                rot_in;
  lane_word_t [    SLOTS-1:0]                rot_out;
  logic       [LANE_BITS-1:0]                rot_neutral;
  lane_word_t [    SLOTS-1:0]                out_word_q;

  assign issue_cmd = cmd.cmd;
  assign current_epoch = cmd.epoch;
  assign code_z = cmd.ctx.code.z;

  // Command pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      var_cmd <= '0;
      rot_cmd <= '0;
      out_cmd <= '0;
    end else begin
      var_cmd <= issue_cmd;
      rot_cmd <= var_cmd;
      out_cmd <= rot_cmd;
    end
  end

  assign rot_neutral = (rot_cmd.pass == PASS_CN) ? V2C_NEUTRAL : SUM_NEUTRAL;

  // Variable-node writes of a dropped pass must leave no trace, so a stale epoch is checked in
  // the write cycle itself.
  assign out_current = (out_cmd.epoch == current_epoch);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [SHIFT_W-1:0] var_shift;
    logic [SHIFT_W-1:0] return_amount;

    // Bank access
    assign read_req[slot] = issue_cmd.valid && (issue_cmd.pass == PASS_CN) &&
        issue_cmd.slot[slot].valid && !issue_cmd.c2v_zero;
    assign write_req[slot] = out_cmd.valid && (out_cmd.pass == PASS_VN) &&
        out_cmd.slot[slot].valid && out_current;
    assign ram_addr[slot] = write_req[slot] ? out_cmd.slot[slot].addr : issue_cmd.slot[slot].addr;

    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_wdata
      assign ram_wdata[slot][lane*MSG_W+:MSG_W] = out_word_q[slot][lane][MSG_W-1:0];
    end

    cbp_ram_1p #(
        .DEPTH(MSG_WORDS),
        .WIDTH(WORD_BITS)
    ) u_bank (
        .clk(clk),
        .en(read_req[slot] || write_req[slot]),
        .we(write_req[slot]),
        .addr(ram_addr[slot]),
        .wdata(ram_wdata[slot]),
        .rdata(ram_rdata[slot])
    );

    // v2c in variable alignment, cycle k+1
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_v2c
      logic        [ MSG_W-1:0] stored;
      logic signed [DIFF_W-1:0] difference;

      assign stored = var_cmd.c2v_zero ? '0 : ram_rdata[slot][lane*MSG_W+:MSG_W];
      assign difference = DIFF_W'($signed(var_in.total[slot][lane])) - DIFF_W'($signed(stored));
      assign var_word[slot][lane] = {var_in.hd[slot][lane], sat_msg(SAT_IN_W'(difference))};
    end

    always_ff @(posedge clk) begin
      if (var_cmd.valid && (var_cmd.pass == PASS_CN)) begin
        var_word_q[slot] <= var_word[slot];
      end
    end

    // Rotation control for cycle k+2. The return amount is (Z - s) mod Z, which is 0 for s = 0.
    assign var_shift = var_cmd.slot[slot].shift;
    assign return_amount = (var_shift == '0) ? '0 : SHIFT_W'(code_z - Z_W'(var_shift));

    // An idle or invalid slot rotates with Z = 0, which turns every lane neutral.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        amount_q[slot] <= '0;
        rot_z_q[slot]  <= '0;
      end else begin
        amount_q[slot] <= (var_cmd.pass == PASS_VN) ? return_amount : var_shift;
        rot_z_q[slot]  <= (var_cmd.valid && var_cmd.slot[slot].valid) ? code_z : '0;
      end
    end

    // Shared rotator, cycle k+2
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_rot_in
      assign rot_in[slot][lane] = (rot_cmd.pass == PASS_CN) ?
          var_word_q[slot][lane] : {1'b0, c2v.c2v[slot][lane]};
    end

    cbp_rotator #(
        .W(LANE_BITS)
    ) u_rotator (
        .in_lanes(rot_in[slot]),
        .amount(amount_q[slot]),
        .z(rot_z_q[slot]),
        .neutral(rot_neutral),
        .out_lanes(rot_out[slot])
    );

    always_ff @(posedge clk) begin
      if (rot_cmd.valid) begin
        out_word_q[slot] <= rot_out[slot];
      end
    end

    // Outputs, cycle k+3
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_out
      assign v2c.v2c[slot][lane] = out_word_q[slot][lane][MSG_W-1:0];
      assign v2c.hd[slot][lane]  = out_word_q[slot][lane][HD_BIT];
      assign sum.c2v[slot][lane] = out_word_q[slot][lane][MSG_W-1:0];
    end
  end

  // Each output sees only the commands of its own pass, and the sum output drops stale ones.
  // A dropped or idle command has valid and every slot valid cleared.
  always_comb begin
    v2c_cmd = out_cmd;
    sum_cmd = out_cmd;
    if (!out_cmd.valid || out_cmd.pass != PASS_CN) begin
      v2c_cmd.valid = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        v2c_cmd.slot[slot].valid = 1'b0;
      end
    end
    if (!out_cmd.valid || out_cmd.pass != PASS_VN || !out_current) begin
      sum_cmd.valid = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        sum_cmd.slot[slot].valid = 1'b0;
      end
    end
  end

  assign v2c.cmd = v2c_cmd;
  assign sum.cmd = sum_cmd;

endmodule
