// Assertions for cbp_msg_store, bound in by cbp_msg_store_bind.sv
module cbp_msg_store_chk
  import cbp_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input cbp_cmd_t                                    issue_cmd,
    input logic     [EPOCH_W-1:0]                      current_epoch,
    input logic     [    Z_W-1:0]                      code_z,
    input cbp_cmd_t                                    var_cmd_in,
    input cbp_cmd_t                                    c2v_cmd_in,
    input logic     [  SLOTS-1:0]                      read_req,
    input logic     [  SLOTS-1:0]                      write_req,
    input logic     [  SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] ram_rdata,
    input cbp_cmd_t                                    v2c_cmd,
    input logic     [  SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] v2c_msg,
    input logic     [  SLOTS-1:0][ZMAX-1:0]            v2c_hd,
    input cbp_cmd_t                                    sum_cmd,
    input logic     [  SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] sum_msg
);

  localparam int unsigned DEPTH = STG_V2C;
  localparam logic [MSG_W-1:0] MSG_NEUTRAL = MSG_W'(MSG_MAX);
  localparam logic [MSG_W-1:0] MSG_NEGATIVE_LIMIT = {1'b1, {(MSG_W - 1) {1'b0}}};

  // Own copy of the issued commands and their Z, index d holds cycle k-d
  cbp_cmd_t [DEPTH:1] history;
  logic [DEPTH:1][Z_W-1:0] z_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history   <= '0;
      z_history <= '0;
    end else begin
      history[1]   <= issue_cmd;
      z_history[1] <= code_z;
      for (int unsigned d = 2; d <= DEPTH; d++) begin
        history[d]   <= history[d-1];
        z_history[d] <= z_history[d-1];
      end
    end
  end

  // Copy of the c2v banks, kept from the sum output
  // The opening pass of a leg marks its words unwritten, because their c2v counts as zero there.
  localparam int unsigned ADDRS = 1 << ADDR_W;

  logic [SLOTS-1:0][ADDRS-1:0][ZMAX-1:0][MSG_W-1:0] c2v_copy;
  logic [SLOTS-1:0][ADDRS-1:0]                      c2v_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2v_written <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (issue_cmd.valid && issue_cmd.pass == PASS_CN && issue_cmd.slot[slot].valid
            && issue_cmd.c2v_zero) begin
          c2v_written[slot][issue_cmd.slot[slot].addr] <= 1'b0;
        end
        if (sum_cmd.valid && sum_cmd.slot[slot].valid) begin
          c2v_written[slot][sum_cmd.slot[slot].addr] <= 1'b1;
          c2v_copy[slot][sum_cmd.slot[slot].addr] <= sum_msg[slot];
        end
      end
    end
  end

  // Lane contents of the outputs
  logic [SLOTS-1:0] v2c_lanes_ok;
  logic [SLOTS-1:0] sum_lanes_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      v2c_lanes_ok[slot] = 1'b1;
      sum_lanes_ok[slot] = 1'b1;
      for (int unsigned lane = 0; lane < ZMAX; lane++) begin
        if (!v2c_cmd.slot[slot].valid || Z_W'(lane) >= z_history[DEPTH]) begin
          if (v2c_msg[slot][lane] != MSG_NEUTRAL || v2c_hd[slot][lane]) begin
            v2c_lanes_ok[slot] = 1'b0;
          end
        end else if (v2c_msg[slot][lane] == MSG_NEGATIVE_LIMIT) begin
          v2c_lanes_ok[slot] = 1'b0;
        end
        if (!sum_cmd.slot[slot].valid || Z_W'(lane) >= z_history[DEPTH]) begin
          if (sum_msg[slot][lane] != '0) begin
            sum_lanes_ok[slot] = 1'b0;
          end
        end
      end
    end
  end

  // Issued commands
  a_issue_z_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_cmd.valid |-> (code_z != '0) && (code_z <= Z_W'(ZMAX)));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_issue_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid |->
        (Z_W'(issue_cmd.slot[slot].shift) < code_z) &&
        (issue_cmd.slot[slot].addr < ADDR_W'(MSG_WORDS)));

    // One access per bank and cycle
    a_bank_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_req[slot] && write_req[slot]));

    // A check-node block reads back what the last current variable-node pass wrote
    a_read_returns_last_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        history[1].valid && (history[1].pass == PASS_CN) && history[1].slot[slot].valid &&
        !history[1].c2v_zero |-> c2v_written[slot][history[1].slot[slot].addr] &&
        (ram_rdata[slot] == c2v_copy[slot][history[1].slot[slot].addr]));

    a_write_only_current_vn :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_req[slot] |-> history[DEPTH].valid && (history[DEPTH].pass == PASS_VN) &&
        history[DEPTH].slot[slot].valid && (history[DEPTH].epoch == current_epoch));

    a_v2c_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) v2c_cmd.valid |-> v2c_lanes_ok[slot]);

    a_sum_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) sum_cmd.valid |-> sum_lanes_ok[slot]);

    // An idle or dropped output command carries no block
    a_v2c_idle_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !v2c_cmd.valid |-> !v2c_cmd.slot[slot].valid);

    a_sum_idle_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sum_cmd.valid |-> !sum_cmd.slot[slot].valid);

    // Antecedents
    a_issue_entry_range_armed :
    cover property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid);
    a_read_returns_last_write_armed :
    cover property (@(posedge clk) disable iff (!rst_n)
        history[1].valid && (history[1].pass == PASS_CN) && history[1].slot[slot].valid &&
        !history[1].c2v_zero);
    a_write_only_current_vn_armed :
    cover property (@(posedge clk) disable iff (!rst_n) write_req[slot]);
    a_v2c_lanes_armed :
    cover property (@(posedge clk) disable iff (!rst_n) v2c_cmd.valid);
    a_sum_lanes_armed :
    cover property (@(posedge clk) disable iff (!rst_n) sum_cmd.valid);
    a_v2c_idle_slot_armed :
    cover property (@(posedge clk) disable iff (!rst_n) !v2c_cmd.valid);
    a_sum_idle_slot_armed :
    cover property (@(posedge clk) disable iff (!rst_n) !sum_cmd.valid);
  end

  // Copies of the command presented by the node arrays
  a_var_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      var_cmd_in.valid |-> (var_cmd_in == history[STG_VAR]));

  a_var_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      history[STG_VAR].valid && (history[STG_VAR].pass == PASS_CN) |-> var_cmd_in.valid);

  a_c2v_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2v_cmd_in.valid |-> (c2v_cmd_in == history[STG_C2V_CHK]));

  a_c2v_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      history[STG_C2V_CHK].valid && (history[STG_C2V_CHK].pass == PASS_VN) &&
      (history[STG_C2V_CHK].epoch == current_epoch) |-> c2v_cmd_in.valid);

  // Outputs keep the pass of their command
  a_v2c_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      v2c_cmd.valid |-> (history[DEPTH].pass == PASS_CN) && (v2c_cmd == history[DEPTH]));

  a_v2c_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      history[DEPTH].valid && (history[DEPTH].pass == PASS_CN) |-> v2c_cmd.valid);

  a_sum_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_cmd.valid |-> (history[DEPTH].pass == PASS_VN) &&
      (history[DEPTH].epoch == current_epoch) && (sum_cmd == history[DEPTH]));

  a_sum_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      history[DEPTH].valid && (history[DEPTH].pass == PASS_VN) &&
      (history[DEPTH].epoch == current_epoch) |-> sum_cmd.valid);

  // Antecedents
  a_issue_z_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cmd.valid);
  a_var_aligned_armed :
  cover property (@(posedge clk) disable iff (!rst_n) var_cmd_in.valid);
  a_var_present_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      history[STG_VAR].valid && (history[STG_VAR].pass == PASS_CN));
  a_c2v_aligned_armed :
  cover property (@(posedge clk) disable iff (!rst_n) c2v_cmd_in.valid);
  a_c2v_present_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      history[STG_C2V_CHK].valid && (history[STG_C2V_CHK].pass == PASS_VN) &&
      (history[STG_C2V_CHK].epoch == current_epoch));
  a_v2c_pass_armed :
  cover property (@(posedge clk) disable iff (!rst_n) v2c_cmd.valid);
  a_v2c_present_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      history[DEPTH].valid && (history[DEPTH].pass == PASS_CN));
  a_sum_pass_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sum_cmd.valid);
  a_sum_present_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      history[DEPTH].valid && (history[DEPTH].pass == PASS_VN) &&
      (history[DEPTH].epoch == current_epoch));

endmodule
