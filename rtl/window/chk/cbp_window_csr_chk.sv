// Assertions on the window register file, bound into cbp_window_csr
module cbp_window_csr_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     awvalid,
    input logic                     awready,
    input logic [  AXIL_ADDR_W-1:0] awaddr,
    input logic                     wvalid,
    input logic                     wready,
    input logic [  AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_DATA_W/8-1:0] wstrb,
    input logic                     bvalid,
    input logic                     bready,
    input logic [              1:0] bresp,
    input logic                     arvalid,
    input logic                     arready,
    input logic [  AXIL_ADDR_W-1:0] araddr,
    input logic                     rvalid,
    input logic                     rready,
    input logic [  AXIL_DATA_W-1:0] rdata,
    input logic [              1:0] rresp,
    input logic                     irq,

    input logic                         enabled,
    input logic                         checking,
    input logic                         idle,
    input logic [     ERRORS-1:0]       error,
    input logic [AXIL_DATA_W-1:0]       geometry,
    input logic [AXIL_DATA_W-1:0]       modes,
    input logic [AXIL_DATA_W-1:0]       table_len,
    input logic [  TIMEOUT_W-1:0]       timeout,
    input logic [   COUNTERS-1:0][31:0] counter,
    input logic                         table_we,
    input logic                         host_read,
    input logic                         port_read,

    input logic                          table_re,
    input logic                          table_type,
    input logic              [LEN_W-1:0] table_index,
    input cbp_window_entry_t             table_entry,

    input logic [  ERRORS-1:0]      error_event,
    input logic [COUNTERS-1:0][1:0] increment
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Offsets the specification lists, decoded here without the register file's helpers
  function automatic logic listed(input logic [AXIL_ADDR_W-1:0] addr);
    int unsigned value;
    value = int'(addr);
    if (value % 4 != 0) return 1'b0;
    if (value <= 'h30) return 1'b1;
    if (value >= 'h40 && value <= 'h64) return 1'b1;
    if (value >= 'h400 && value < 'h400 + 4 * TABLE_MAX) return 1'b1;
    if (value >= 'h800 && value < 'h800 + 4 * TABLE_MAX) return 1'b1;
    return 1'b0;
  endfunction

  // Requests accepted and not yet answered
  logic                     aw_open;
  logic                     w_open;
  logic                     ar_open;
  logic                     reset_seen;
  logic [  AXIL_ADDR_W-1:0] write_addr;
  logic [  AXIL_DATA_W-1:0] write_data;
  logic [AXIL_DATA_W/8-1:0] write_strb;
  logic                     bvalid_q;
  logic [  AXIL_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (awvalid && awready) aw_open <= 1'b1;
      if (wvalid && wready) w_open <= 1'b1;
      if (bvalid && bready) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (arvalid && arready) ar_open <= 1'b1;
      if (rvalid && rready) ar_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (awvalid && awready) write_addr <= awaddr;
    if (wvalid && wready) begin
      write_data <= wdata;
      write_strb <= wstrb;
    end
    bvalid_q <= bvalid;
    if (arvalid && arready) read_addr <= araddr;
  end

  // A write acts in the first cycle of its response
  logic write_now;
  logic control_write;
  logic clear_now;
  logic disable_now;
  logic geometry_write;

  // Sampled values of the first cycle after reset can still be those from before it
  logic settled;

  assign settled = rst_n && !reset_seen;
  assign write_now = rst_n && bvalid && !bvalid_q && (bresp == RESP_OKAY);
  assign control_write = write_now && (write_addr == REG_CONTROL) && write_strb[0];
  assign clear_now = control_write && write_data[1];
  assign disable_now = control_write && !write_data[0];
  assign geometry_write = write_now && ((write_addr == REG_GEOMETRY) || (write_addr == REG_MODES)
      || (write_addr == REG_TABLE_LEN) || (write_addr >= REG_TABLE_X));

  // Table contents as the port transfers make them. Every entry is 0 after reset, and a write
  // that is not refused merges its bytes into the entry.
  typedef logic [TYPES-1:0][TABLE_MAX-1:0][20:0] tables_t;

  function automatic logic table_entry_at(input logic [AXIL_ADDR_W-1:0] addr);
    return listed(addr) && addr >= REG_TABLE_X;
  endfunction

  tables_t table_image;
  logic    table_write;
  logic    write_type;
  int      write_index;

  assign table_write = write_now && table_entry_at(write_addr) && !error_event[ERR_WRITE_REFUSED];
  assign write_type  = write_addr >= REG_TABLE_Z;
  assign write_index = (int'(write_addr) % 'h400) / 4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_image <= '0;
    end else if (table_write) begin
      for (int b = 0; b < 3; b++) begin
        for (int i = 0; i < 8 && 8 * b + i < 21; i++) begin
          if (write_strb[b]) table_image[write_type][write_index][8*b+i] <= write_data[8*b+i];
        end
      end
    end
  end

  // Geometry rules and table ranges, evaluated from the stored values

  // The function takes the register images whole. Their unused bits are checked by
  // a_unused_bits_zero instead.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic settings_ok(input logic [AXIL_DATA_W-1:0] geometry_value,
                                       input logic [AXIL_DATA_W-1:0] len_value,
                                       input tables_t tables);
    int w = int'(geometry_value[3:0]);
    int c = int'(geometry_value[7:4]);
    int z = int'(geometry_value[22:16]);
    int rb[TYPES];
    int len[TYPES];
    rb[TYPE_X]  = int'(geometry_value[10:8]);
    rb[TYPE_Z]  = int'(geometry_value[14:12]);
    len[TYPE_X] = int'(len_value[6:0]);
    len[TYPE_Z] = int'(len_value[14:8]);
    if (w < 2 || w > 12 || c < 1 || c >= w || rb[TYPE_X] + rb[TYPE_Z] < 1) return 1'b0;
    if (z < 1 || z > LANES) return 1'b0;
    for (int t = 0; t < TYPES; t++) begin
      if (rb[t] > 6 || w * rb[t] > 12) return 1'b0;
      if (rb[t] > 0 && len[t] > TABLE_MAX) return 1'b0;
      for (int i = 0; i < TABLE_MAX; i++) begin
        int source = int'(tables[t][i][4:0]);
        int round = int'(tables[t][i][8:5]);
        int shift = int'(tables[t][i][14:9]);
        int target = int'(tables[t][i][20:16]);
        if (rb[t] > 0 && i < len[t]) begin
          if (source > 23 || round >= c || shift >= z) return 1'b0;
          if (tables[t][i][15] && target > 23) return 1'b0;
          if (!tables[t][i][15] && (target < c * rb[t] || target >= w * rb[t])) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic settings_valid;

  assign settings_valid = settings_ok(geometry, table_len, table_image);

  // Entry the read port must return two cycles after the request
  logic [20:0] requested_entry;
  logic [20:0] expected_entry;

  always_ff @(posedge clk) begin
    if (table_re) requested_entry <= table_image[table_type][table_index];
    expected_entry <= requested_entry;
  end

  // Entry a register read must return, its value in the cycle after the address is accepted
  logic        read_accepted;
  logic [20:0] read_expected;

  always_ff @(posedge clk) begin
    read_accepted <= rst_n && arvalid && arready;
    if (read_accepted) begin
      read_expected <= table_image[read_addr>=REG_TABLE_Z][(int'(read_addr)%'h400)/4];
    end
  end

  // Cycles of an enable check since the block was first idle in it
  logic [8:0] check_cycles;
  logic       check_idle_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !checking) begin
      check_cycles <= '0;
      check_idle_seen <= 1'b0;
    end else begin
      if (idle) check_idle_seen <= 1'b1;
      if (idle || check_idle_seen) check_cycles <= check_cycles + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Reset and the first cycle after it
  a_ready_low_in_reset :
  assert property (!rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid && !irq);
  a_ready_after_reset :
  assert property (rst_n && reset_seen |-> awready && wready && arready);

  // Slave outputs hold until accepted
  a_bvalid_held :
  assert property (disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp));
  a_rvalid_held :
  assert property (disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // Master inputs hold until accepted
  a_awvalid_held :
  assert property (disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(awaddr));
  a_wvalid_held :
  assert property (disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ));
  a_arvalid_held :
  assert property (disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(araddr));

  // One response per request
  a_one_write :
  assert property (disable iff (!rst_n) awvalid && awready |-> !aw_open);
  a_one_wdata :
  assert property (disable iff (!rst_n) wvalid && wready |-> !w_open);
  a_one_read :
  assert property (disable iff (!rst_n) arvalid && arready |-> !ar_open);
  a_b_answers_write :
  assert property (disable iff (!rst_n) bvalid |-> aw_open && w_open);
  a_r_answers_read :
  assert property (disable iff (!rst_n) rvalid |-> ar_open);
  a_b_not_repeated :
  assert property (disable iff (!rst_n) bvalid && bready |=> !bvalid);
  a_r_not_repeated :
  assert property (disable iff (!rst_n) rvalid && rready |=> !rvalid);

  // Responses follow the register map
  a_bresp_by_offset :
  assert property (disable iff (!rst_n) bvalid |-> bresp == (listed(
      write_addr
  ) ? RESP_OKAY : RESP_SLVERR));
  a_rresp_by_offset :
  assert property (disable iff (!rst_n) rvalid |-> rresp == (listed(
      read_addr
  ) ? RESP_OKAY : RESP_SLVERR));
  a_slverr_reads_zero :
  assert property (disable iff (!rst_n) rvalid && rresp == RESP_SLVERR |-> rdata == '0);
  a_id_value :
  assert property (disable iff (!rst_n) rvalid && read_addr == REG_ID |-> rdata == ID_VALUE);
  a_clear_reads_zero :
  assert property (disable iff (!rst_n) rvalid && read_addr == REG_CONTROL |-> !rdata[1]);

  // Settings
  a_timeout_floor :
  assert property (disable iff (!rst_n) timeout >= TIMEOUT_MIN);
  a_geometry_class_write :
  assert property (disable iff (!settled) !$stable(
      geometry
  ) || !$stable(
      modes
  ) || !$stable(
      table_len
  ) |-> $past(
      geometry_write
  ));
  a_table_write_class :
  assert property (disable iff (!rst_n) table_we |-> geometry_write && table_entry_at(write_addr));
  a_unused_bits_zero :
  assert property (disable iff (!rst_n) geometry[31:23] == '0 && !geometry[15] && !geometry[11]
                   && modes[31:6] == '0 && table_len[31:15] == '0 && !table_len[7]);
  a_geometry_frozen :
  assert property (disable iff (!rst_n) enabled || checking |=> $stable(
      geometry
  ) && $stable(
      modes
  ) && $stable(
      table_len
  ));
  a_table_frozen :
  assert property (disable iff (!rst_n) enabled || checking |-> !table_we);
  a_table_write_alone :
  assert property (disable iff (!rst_n) table_we |-> !host_read && !port_read);

  // Enable check
  a_enable_after_check :
  assert property (disable iff (!settled) $rose(enabled) |-> $past(checking) && settings_valid);
  a_check_outcome :
  assert property (disable iff (!settled) $fell(
      checking
  ) && !$past(
      disable_now
  ) |-> enabled == settings_valid);
  a_refused_flag :
  assert property (disable iff (!settled) $fell(
      checking
  ) && !enabled && !$past(
      disable_now
  ) |-> error[ERR_ENABLE_REFUSED]);
  a_check_bounded :
  assert property (disable iff (!rst_n) check_cycles <= 9'd200);
  a_enable_exclusive :
  assert property (disable iff (!rst_n) !(enabled && checking));
  a_port_free_in_check :
  assert property (disable iff (!rst_n) checking && check_idle_seen |-> !table_re);
  a_table_read :
  assert property (disable iff (!rst_n) table_re |=> ##1 32'(table_entry) == 32'(expected_entry));
  a_table_read_back :
  assert property (disable iff (!rst_n) rvalid && table_entry_at(
      read_addr
  ) |-> rdata == 32'(read_expected));

  // Sticky errors
  for (genvar i = 0; i < ERRORS; i++) begin : g_error
    logic cleared;
    assign cleared = write_now && (write_addr == REG_ERROR) && write_data[i] && write_strb[i/8];

    a_error_set :
    assert property (disable iff (!rst_n) error_event[i] |=> error[i]);
    a_error_sticky :
    assert property (disable iff (!rst_n) error[i] && !cleared |=> error[i]);
    a_error_cause :
    assert property (disable iff (!settled) $rose(error[i]) |-> $past(error_event[i]));

    // The coverage data merges the instances of a cover, so a hit means some bit
    a_error_sticky_antecedent :
    cover property (disable iff (!rst_n) error[i] && !cleared);
    a_error_cause_antecedent :
    cover property (disable iff (!settled) $rose(error[i]));
  end

  // Counters
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    a_counter_clear :
    assert property (disable iff (!rst_n) clear_now |=> counter[i] == '0);
    a_counter_monotone :
    assert property (disable iff (!rst_n) !clear_now |=> counter[i] >= $past(counter[i]));
    a_counter_saturates :
    assert property (disable iff (!rst_n) counter[i] == '1 && !clear_now |=> counter[i] == '1);
    a_counter_steps :
    assert property (disable iff (!rst_n) !clear_now |=> counter[i] == '1 || counter[i] == $past(
        counter[i]
    ) + 32'($past(
        increment[i]
    )));

    a_counter_clear_antecedent :
    cover property (disable iff (!rst_n) clear_now);
    a_counter_monotone_antecedent :
    cover property (disable iff (!rst_n) !clear_now);
    a_counter_saturates_antecedent :
    cover property (disable iff (!rst_n) counter[i] == '1 && !clear_now);
    a_counter_steps_antecedent :
    cover property (disable iff (!rst_n) !clear_now);
  end

  // Antecedents
  a_ready_low_in_reset_antecedent :
  cover property (!rst_n);
  a_ready_after_reset_antecedent :
  cover property (rst_n && reset_seen);
  a_bvalid_held_antecedent :
  cover property (disable iff (!rst_n) bvalid && !bready);
  a_rvalid_held_antecedent :
  cover property (disable iff (!rst_n) rvalid && !rready);
  a_awvalid_held_antecedent :
  cover property (disable iff (!rst_n) awvalid && !awready);
  a_wvalid_held_antecedent :
  cover property (disable iff (!rst_n) wvalid && !wready);
  a_arvalid_held_antecedent :
  cover property (disable iff (!rst_n) arvalid && !arready);
  a_one_write_antecedent :
  cover property (disable iff (!rst_n) awvalid && awready);
  a_one_wdata_antecedent :
  cover property (disable iff (!rst_n) wvalid && wready);
  a_one_read_antecedent :
  cover property (disable iff (!rst_n) arvalid && arready);
  a_b_answers_write_antecedent :
  cover property (disable iff (!rst_n) bvalid);
  a_r_answers_read_antecedent :
  cover property (disable iff (!rst_n) rvalid);
  a_b_not_repeated_antecedent :
  cover property (disable iff (!rst_n) bvalid && bready);
  a_r_not_repeated_antecedent :
  cover property (disable iff (!rst_n) rvalid && rready);
  a_bresp_by_offset_antecedent :
  cover property (disable iff (!rst_n) bvalid);
  a_rresp_by_offset_antecedent :
  cover property (disable iff (!rst_n) rvalid);
  a_slverr_reads_zero_antecedent :
  cover property (disable iff (!rst_n) rvalid && rresp == RESP_SLVERR);
  a_id_value_antecedent :
  cover property (disable iff (!rst_n) rvalid && read_addr == REG_ID);
  a_clear_reads_zero_antecedent :
  cover property (disable iff (!rst_n) rvalid && read_addr == REG_CONTROL);
  a_geometry_class_write_antecedent :
  cover property (disable iff (!settled) !$stable(
      geometry
  ) || !$stable(
      modes
  ) || !$stable(
      table_len
  ));
  a_table_write_class_antecedent :
  cover property (disable iff (!rst_n) table_we);
  a_geometry_frozen_antecedent :
  cover property (disable iff (!rst_n) enabled || checking);
  a_table_frozen_antecedent :
  cover property (disable iff (!rst_n) enabled || checking);
  a_table_write_alone_antecedent :
  cover property (disable iff (!rst_n) table_we);
  a_enable_after_check_antecedent :
  cover property (disable iff (!settled) $rose(enabled));
  a_check_outcome_antecedent :
  cover property (disable iff (!settled) $fell(checking) && !$past(disable_now));
  a_refused_flag_antecedent :
  cover property (disable iff (!settled) $fell(checking) && !enabled && !$past(disable_now));
  a_port_free_in_check_antecedent :
  cover property (disable iff (!rst_n) checking && check_idle_seen);
  a_table_read_back_antecedent :
  cover property (disable iff (!rst_n) rvalid && table_entry_at(read_addr));
  a_table_read_antecedent :
  cover property (disable iff (!rst_n) table_re);

  // Events of each error bit
  a_error_set_enable_refused_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_ENABLE_REFUSED]);
  a_error_set_write_refused_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_WRITE_REFUSED]);
  a_error_set_round_length_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_ROUND_LENGTH]);
  a_error_set_no_final_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_NO_FINAL]);
  a_error_set_no_first_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_NO_FIRST]);
  a_error_set_timeout_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_TIMEOUT]);
  a_error_set_rejected_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_REJECTED]);
  a_error_set_skipped_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_SKIPPED]);
  a_error_set_unmatched_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_UNMATCHED]);
  a_error_set_malformed_antecedent :
  cover property (disable iff (!rst_n) error_event[ERR_MALFORMED]);

endmodule
