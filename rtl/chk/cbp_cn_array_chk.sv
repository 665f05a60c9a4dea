// Assertions on the check-node array, bound into cbp_cn_array
module cbp_cn_array_chk
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Whole commands come in and only the fields under check are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cbp_cmd_t                                    issue_cmd,
    input logic     [EPOCH_W-1:0]                      epoch,
    input logic     [ALPHA_W-1:0]                      alpha,
    input cbp_cmd_t                                    arrive_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [  SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] arrive_v2c,

    input logic [MB_MAX-1:0] row_ready,
    input logic              check_valid,

    input logic [MB_MAX-1:0][ZMAX-1:0][MAG_W-1:0] state_min1,
    input logic [MB_MAX-1:0][ZMAX-1:0][MAG_W-1:0] state_min2
);

  localparam int unsigned TAGS = 2;
  localparam logic [MSG_W-1:0] MSG_MIN_CODE = {1'b1, {(MSG_W - 1) {1'b0}}};

  logic              issue_cn;
  logic              issue_vn;
  logic              arrive_cn;
  logic [MB_MAX-1:0] first_issue;
  logic [MB_MAX-1:0] last_issue;
  logic [MB_MAX-1:0] vn_read;
  logic [MB_MAX-1:0] rows_ordered;
  logic              arrive_in_range;

  assign issue_cn = issue_cmd.valid && (issue_cmd.pass == PASS_CN) && (issue_cmd.epoch == epoch);
  assign issue_vn = issue_cmd.valid && (issue_cmd.pass == PASS_VN) && (issue_cmd.epoch == epoch);
  assign arrive_cn = arrive_cmd.valid && (arrive_cmd.pass == PASS_CN) &&
      (arrive_cmd.epoch == epoch);

  always_comb begin
    first_issue = '0;
    last_issue  = '0;
    vn_read     = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int row = 0; row < MB_MAX; row++) begin
        if (issue_cmd.row_valid[tag] && (issue_cmd.row[tag] == ROW_W'(row))) begin
          first_issue[row] = first_issue[row] | (issue_cn && issue_cmd.first[tag]);
          last_issue[row]  = last_issue[row] | (issue_cn && issue_cmd.last[tag]);
          vn_read[row]     = vn_read[row] | issue_vn;
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < MB_MAX; row++) begin
      rows_ordered[row] = 1'b1;
      for (int lane = 0; lane < ZMAX; lane++) begin
        rows_ordered[row] = rows_ordered[row] && (state_min1[row][lane] <= state_min2[row][lane]);
      end
    end
  end

  // Messages saturate at +-31, so the code for -32 never arrives
  always_comb begin
    arrive_in_range = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < ZMAX; lane++) begin
        if (arrive_cmd.slot[slot].valid && (arrive_v2c[slot][lane] == MSG_MIN_CODE)) begin
          arrive_in_range = 1'b0;
        end
      end
    end
  end

  // Row-ready contract
  for (genvar row = 0; row < MB_MAX; row++) begin : g_row
    first_piece_clears_ready :
    assert property (@(posedge clk) disable iff (!rst_n) first_issue[row] |=> !row_ready[row])
    else $error("row %0d ready in the cycle after its first piece", row);

    last_piece_sets_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_issue[row] |-> ##(L_CN - 1) row_ready[row])
    else $error("row %0d not ready L_CN - 1 cycles after its last piece", row);

    ready_rises_after_last_piece :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        row_ready[row]
    ) |-> $past(
        last_issue[row], L_CN - 1
    ))
    else $error("row %0d ready at a cycle not set by a last piece", row);

    ready_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_ready[row] && !first_issue[row] |=> row_ready[row])
    else $error("row %0d lost ready without a first piece", row);

    vn_reads_ready_row :
    assert property (@(posedge clk) disable iff (!rst_n) vn_read[row] |-> row_ready[row] && $past(
        row_ready[row]
    ))
    else $error("variable-node read of row %0d before it was ready", row);

    ready_row_ordered :
    // The row state is written one cycle after its ready bit rises
    assert property (@(posedge clk) disable iff (!rst_n) row_ready[row] && $past(
        row_ready[row]
    ) |-> rows_ordered[row])
    else $error("row %0d holds min1 above min2", row);
  end

  // One check per check-node pass
  check_follows_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> $past(
      issue_cn && issue_cmd.pass_last, L_CHK
  ))
  else $error("check result without a pass end L_CHK cycles before");

  pass_end_gives_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_cn && issue_cmd.pass_last |-> ##L_CHK check_valid)
  else $error("pass end without a check result L_CHK cycles later");

  // Command and setting ranges
  tag_rows_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_cmd.valid && (&issue_cmd.row_valid) |-> issue_cmd.row[0] != issue_cmd.row[1])
  else $error("both row tags name one row");

  rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_cmd.valid |-> (!issue_cmd.row_valid[0] || (issue_cmd.row[0] < ROW_W'(MB_MAX))) &&
      (!issue_cmd.row_valid[1] || (issue_cmd.row[1] < ROW_W'(MB_MAX))))
  else $error("row number above the largest block row");

  alpha_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) alpha <= ALPHA_W'(ALPHA_MAX))
  else $error("ALPHA above 16");

  arrive_messages_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_cn |-> arrive_in_range)
  else $error("v2c message -32 on a valid slot");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    entry_has_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid |->
        issue_cmd.row_valid[issue_cmd.slot[slot].tag])
    else $error("slot %0d entry tagged with a row that is not valid", slot);

    entry_address_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid |->
        issue_cmd.slot[slot].addr < ADDR_W'(MSG_WORDS))
    else $error("slot %0d message address out of range", slot);
  end

  // Antecedents
  for (genvar row = 0; row < MB_MAX; row++) begin : g_row_armed
    first_piece_clears_ready_armed :
    cover property (@(posedge clk) disable iff (!rst_n) first_issue[row]);
    last_piece_sets_ready_armed :
    cover property (@(posedge clk) disable iff (!rst_n) last_issue[row]);
    ready_rises_after_last_piece_armed :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(row_ready[row]));
    ready_holds_armed :
    cover property (@(posedge clk) disable iff (!rst_n) row_ready[row] && !first_issue[row]);
    vn_reads_ready_row_armed :
    cover property (@(posedge clk) disable iff (!rst_n) vn_read[row]);
    ready_row_ordered_armed :
    cover property (@(posedge clk) disable iff (!rst_n) row_ready[row] && $past(row_ready[row]));
  end

  check_follows_pass_end_armed :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid);
  pass_end_gives_check_armed :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cn && issue_cmd.pass_last);
  tag_rows_distinct_armed :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cmd.valid && (&issue_cmd.row_valid));
  rows_in_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cmd.valid);
  arrive_messages_in_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) arrive_cn);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_armed
    entry_has_row_armed :
    cover property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid);
    entry_address_in_range_armed :
    cover property (@(posedge clk) disable iff (!rst_n)
        issue_cmd.valid && issue_cmd.slot[slot].valid);
  end

endmodule
