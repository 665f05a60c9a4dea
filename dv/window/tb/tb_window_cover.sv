// Cover points of the window test plan, bound into cbp_window_top by tb_window_cover_bind.sv
module tb_window_cover
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     irq,

    // Streams
    input logic                  s_rnd_tvalid,
    input logic                  s_rnd_tready,
    input logic                  s_rnd_tlast,
    input logic [RND_USER_W-1:0] s_rnd_tuser,
    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic                  m_syn_tlast,
    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic                  s_cor_tlast,
    input logic [     SEQ_W-1:0] s_cor_seq,
    input logic                  m_commit_tvalid,
    input logic                  m_commit_tready,
    input logic                  m_commit_tlast,
    input logic [    AXIS_W-1:0] m_commit_tdata,

    // Settings and register events
    input logic                       enabled,
    input logic [WIN_W-1:0]           geom_w,
    input logic [WIN_W-1:0]           geom_c,
    input logic [TYPES-1:0][RB_W-1:0] geom_rb,
    input logic                       draining,
    input logic                       sending,
    input logic [TYPES-1:0]           in_flight,
    input logic                       commit_busy,
    input logic                       egress_busy,
    input logic                       ev_no_final,
    input logic                       ev_no_first,
    input logic                       ev_timeout,
    input logic                       ev_rejected,
    input logic                       ev_skipped,
    input logic                       ev_unmatched,
    input logic                       ev_malformed,
    input logic                       ev_drained,

    // Ring occupancy and the final round
    input logic [ROUNDS_W-1:0] rounds,
    input logic                final_valid,
    input logic [ ROUND_W-1:0] final_round,

    // Windows handed to the commit engine
    input logic               flight_push,
    input logic               flight_type,
    input logic [ROUND_W-1:0] flight_base,

    // Windows in flight in the commit engine, one per type, with its correction buffer
    input logic [TYPES-1:0][1:0] buffer_state,
    input logic [TYPES-1:0]      buffer_lost
);

  localparam int unsigned COR_BEATS = 25;
  localparam int unsigned LOST_KEPT = 4;
  localparam int unsigned STATUS_LOST = 19;
  localparam int unsigned RING_ROWS_PER_TYPE = 32;
  localparam int unsigned ERROR_ENABLE_REFUSED = 0;
  localparam int unsigned CONTROL_CLEAR = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [AXIL_ADDR_W-1:0] TABLE_X_FIRST = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] TABLE_X_LAST = 12'h57C;
  localparam logic [AXIL_ADDR_W-1:0] TABLE_Z_FIRST = 12'h800;
  localparam logic [AXIL_ADDR_W-1:0] TABLE_Z_LAST = 12'h97C;
  localparam logic [AXIL_ADDR_W-1:0] TABLE_Z_SPAN = 12'h400;
  localparam int unsigned STATUS_CHECKING = 1;

  // A window's entry in the commit engine is storing its correction or holds all of it
  localparam logic [1:0] ENTRY_STORE = 2'd2;
  localparam logic [1:0] ENTRY_DECIDED = 2'd3;

  // Reset edges
  logic rst_n_q;
  initial rst_n_q = 1'b0;
  always @(posedge clk) rst_n_q <= rst_n;

  logic reset_start;
  assign reset_start = rst_n_q && !rst_n;

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic rnd_fire;
  logic syn_fire;
  logic cor_fire;
  logic commit_fire;

  assign aw_fire     = s_axil_awvalid && s_axil_awready;
  assign w_fire      = s_axil_wvalid && s_axil_wready;
  assign b_fire      = s_axil_bvalid && s_axil_bready;
  assign ar_fire     = s_axil_arvalid && s_axil_arready;
  assign r_fire      = s_axil_rvalid && s_axil_rready;
  assign rnd_fire    = s_rnd_tvalid && s_rnd_tready;
  assign syn_fire    = m_syn_tvalid && m_syn_tready;
  assign cor_fire    = s_cor_tvalid && s_cor_tready;
  assign commit_fire = m_commit_tvalid && m_commit_tready;

  // Register accesses, taken at their response
  logic [  AXIL_ADDR_W-1:0] write_addr_q;
  logic [  AXIL_DATA_W-1:0] write_data_q;
  logic [AXIL_DATA_W/8-1:0] write_strb_q;
  logic [  AXIL_ADDR_W-1:0] read_addr_q;

  always @(posedge clk) begin
    if (aw_fire) write_addr_q <= s_axil_awaddr;
    if (w_fire) begin
      write_data_q <= s_axil_wdata;
      write_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) read_addr_q <= s_axil_araddr;
  end

  function automatic logic is_table(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= TABLE_X_FIRST && addr <= TABLE_X_LAST) ||
        (addr >= TABLE_Z_FIRST && addr <= TABLE_Z_LAST);
  endfunction

  // Offsets from past entry 95 of a table up to the start of the next one
  function automatic logic past_table(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr > TABLE_X_LAST && addr < TABLE_Z_FIRST) ||
        (addr > TABLE_Z_LAST && addr < TABLE_Z_FIRST + TABLE_Z_SPAN);
  endfunction

  // Writes between their address and their response, and a CHECKING bit that the host read
  logic [3:0] writes_open_q;
  logic       checking_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open_q   <= '0;
      checking_seen_q <= 1'b0;
    end else begin
      writes_open_q <= writes_open_q + 4'(aw_fire) - 4'(b_fire);
      if (r_fire && read_addr_q == REG_STATUS) checking_seen_q <= s_axil_rdata[STATUS_CHECKING];
    end
  end

  logic table_write;
  logic geometry_write;
  logic block_busy;

  assign table_write = b_fire && ((write_addr_q >= TABLE_X_FIRST && write_addr_q <= TABLE_X_LAST)
      || (write_addr_q >= TABLE_Z_FIRST && write_addr_q <= TABLE_Z_LAST));
  assign geometry_write = b_fire && (write_addr_q == REG_GEOMETRY || write_addr_q == REG_MODES
      || write_addr_q == REG_TABLE_LEN);
  assign block_busy = sending || (|in_flight) || commit_busy || egress_busy;

  // Packets in progress on each stream
  logic       round_open_q;
  logic       syn_open_q;
  logic       cor_open_q;
  logic [4:0] round_beats_q;
  logic [5:0] cor_beats_q;
  logic [5:0] cor_length_q;
  logic       flush_q;
  logic       draining_q;
  logic       commit_offered_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_open_q  <= 1'b0;
      syn_open_q    <= 1'b0;
      cor_open_q    <= 1'b0;
      round_beats_q <= '0;
      cor_beats_q   <= '0;
      cor_length_q  <= 6'(COR_BEATS);
      flush_q       <= 1'b1;
    end else begin
      if (rnd_fire) begin
        round_open_q  <= !s_rnd_tlast;
        round_beats_q <= s_rnd_tlast ? '0 : round_beats_q + 5'd1;
      end
      if (syn_fire) begin
        syn_open_q <= !m_syn_tlast;
        if (m_syn_tlast) flush_q <= 1'b0;
      end
      if (cor_fire) begin
        cor_open_q  <= !s_cor_tlast;
        cor_beats_q <= s_cor_tlast ? '0 : cor_beats_q + 6'd1;
        if (s_cor_tlast) cor_length_q <= cor_beats_q + 6'd1;
      end
    end
    draining_q <= draining;
  end

  // A reset request drops every valid output before the edge that starts the reset, so the
  // commit beat on offer is taken at the falling edge before it. Its ready is that of the
  // edge itself.
  always @(negedge clk) commit_offered_n <= rst_n && m_commit_tvalid;

  // Rounds of the wrong length
  logic [3:0] round_rows;
  logic       round_end;
  assign round_rows = 4'(geom_rb[0]) + 4'(geom_rb[1]);
  assign round_end  = rnd_fire && s_rnd_tlast;

  // Sequence numbers of the last windows committed as lost, so a correction that comes after
  // its window was lost can be told apart from one that matches nothing
  logic [LOST_KEPT-1:0][SEQ_W-1:0] lost_seq_q;
  logic [LOST_KEPT-1:0]            lost_valid_q;
  logic                            late_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_valid_q <= '0;
    end else if (commit_fire && m_commit_tlast && m_commit_tdata[STATUS_LOST]) begin
      lost_seq_q   <= {lost_seq_q[LOST_KEPT-2:0], m_commit_tdata[SEQ_W-1:0]};
      lost_valid_q <= {lost_valid_q[LOST_KEPT-2:0], 1'b1};
    end
  end

  always_comb begin
    late_seq = 1'b0;
    for (int k = 0; k < LOST_KEPT; k++) begin
      if (lost_valid_q[k] && lost_seq_q[k] == s_cor_seq) late_seq = 1'b1;
    end
  end

  // Correction buffers that hold a correction, whole or in part
  logic [TYPES-1:0] buffer_held;
  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      buffer_held[t] = (buffer_state[t] == ENTRY_STORE || buffer_state[t] == ENTRY_DECIDED)
          && !buffer_lost[t];
    end
  end

  // Ring capacity of the geometry
  logic [RB_W-1:0] rb_max;
  int unsigned capacity;
  assign rb_max   = geom_rb[0] > geom_rb[1] ? geom_rb[0] : geom_rb[1];
  assign capacity = rb_max == 0 ? 0 : RING_ROWS_PER_TYPE / int'(rb_max);

  // Place of the final round in a window as it is handed over
  logic [ROUND_W-1:0] final_offset;
  logic               final_in_window;
  assign final_offset    = final_round - flight_base;
  assign final_in_window = rst_n && flight_push && final_valid && final_offset < ROUND_W'(geom_w);

  // Errors of the specification. Every point waits for rst_n, because the testbench starts
  // the registers from random values and an event can look set before the first reset edge.
  cover_correction_rejected :
  cover property (@(posedge clk) rst_n && ev_rejected);
  cover_correction_skipped :
  cover property (@(posedge clk) rst_n && ev_skipped);
  cover_correction_timeout :
  cover property (@(posedge clk) rst_n && ev_timeout);
  cover_correction_late :
  cover property (@(posedge clk) rst_n && cor_fire && !cor_open_q && !draining && late_seq);
  cover_correction_unmatched :
  cover property (@(posedge clk) rst_n && ev_unmatched);
  cover_correction_short :
  cover property (@(posedge clk) rst_n && ev_malformed && cor_length_q < 6'(COR_BEATS));
  cover_correction_long :
  cover property (@(posedge clk) rst_n && ev_malformed && cor_length_q > 6'(COR_BEATS));
  cover_round_short :
  cover property (@(posedge clk) rst_n && round_end && 4'(round_beats_q) + 4'd1 < round_rows);
  cover_round_long :
  cover property (@(posedge clk) rst_n && round_end && 5'(round_beats_q) + 5'd1 > 5'(round_rows));
  cover_no_final :
  cover property (@(posedge clk) rst_n && ev_no_final);
  cover_no_first :
  cover property (@(posedge clk) rst_n && ev_no_first);
  cover_enable_refused :
  cover property (@(posedge clk) rst_n && r_fire && s_axil_rresp == RESP_OKAY && read_addr_q == REG_ERROR
                  && s_axil_rdata[ERROR_ENABLE_REFUSED]);
  cover_write_refused_enabled :
  cover property (@(posedge clk) rst_n && (table_write || geometry_write) && enabled);
  cover_table_write_refused_busy :
  cover property (@(posedge clk) rst_n && table_write && !enabled && block_busy);

  // Register port
  cover_table_write_strobed :
  cover property (@(posedge clk) rst_n && table_write && write_strb_q != '0 && write_strb_q != '1);
  cover_table_past_end :
  cover property (@(posedge clk) rst_n && r_fire && s_axil_rresp != RESP_OKAY && past_table(
      read_addr_q
  ));
  cover_table_read_during_write :
  cover property (@(posedge clk) rst_n && ar_fire && is_table(
      s_axil_araddr
  ) && ((writes_open_q != 0 && s_axil_araddr == write_addr_q) ||
        (aw_fire && s_axil_awaddr == s_axil_araddr)));
  cover_write_response_stall :
  cover property (@(posedge clk) rst_n && s_axil_bvalid && !s_axil_bready);
  cover_read_response_stall :
  cover property (@(posedge clk) rst_n && s_axil_rvalid && !s_axil_rready);

  // Storage limits
  cover_ring_full :
  cover property (@(posedge clk) rst_n && capacity != 0 && int'(rounds) == capacity);
  cover_ring_full_stall :
  cover property (@(posedge clk) rst_n && enabled && capacity != 0 && int'(rounds) == capacity
                  && s_rnd_tvalid && !s_rnd_tready && !round_open_q);
  cover_both_in_flight :
  cover property (@(posedge clk) rst_n && in_flight == 2'b11);
  cover_both_buffers :
  cover property (@(posedge clk) rst_n && buffer_held == 2'b11);

  // Geometries, taken when a window is handed over
  cover_c_w_minus_1 :
  cover property (@(posedge clk) rst_n && flight_push && geom_c == geom_w - 1'b1);
  cover_w_rb_12 :
  cover property (@(posedge clk) rst_n && flight_push && int'(geom_w) * int'(geom_rb[flight_type]) == 12);
  cover_only_x :
  cover property (@(posedge clk) rst_n && flight_push && geom_rb[1] == 0);
  cover_only_z :
  cover property (@(posedge clk) rst_n && flight_push && geom_rb[0] == 0);
  cover_first_final_round :
  cover property (@(posedge clk) rst_n && rnd_fire && !round_open_q && s_rnd_tuser == 2'b11);

  // Resets in each phase of the block
  cover_reset_in_flush :
  cover property (@(posedge clk) reset_start && flush_q);
  cover_reset_in_drain :
  cover property (@(posedge clk) reset_start && !flush_q && draining_q);
  cover_reset_in_run :
  cover property (@(posedge clk) reset_start && !flush_q && !draining_q);
  cover_reset_commit_held :
  cover property (@(posedge clk) reset_start && commit_offered_n && !m_commit_tready);
  cover_reset_mid_round :
  cover property (@(posedge clk) reset_start && round_open_q);
  cover_reset_mid_window :
  cover property (@(posedge clk) reset_start && syn_open_q && !flush_q);
  cover_reset_mid_correction :
  cover property (@(posedge clk) reset_start && cor_open_q);
  cover_reset_mid_table_write :
  cover property (@(posedge clk) reset_start && writes_open_q != 0 && is_table(write_addr_q));
  cover_reset_in_check :
  cover property (@(posedge clk) reset_start && checking_seen_q);
  cover_drained_after_reset :
  cover property (@(posedge clk) rst_n && ev_drained && draining);

  // Streams and control
  cover_syndrome_backpressure :
  cover property (@(posedge clk) rst_n && m_syn_tvalid && !m_syn_tready);
  cover_commit_backpressure :
  cover property (@(posedge clk) rst_n && m_commit_tvalid && !m_commit_tready);
  cover_disabled_in_flight :
  cover property (@(posedge clk) rst_n && !enabled && in_flight != 0);
  cover_counter_clear :
  cover property (@(posedge clk) rst_n && b_fire && write_addr_q == REG_CONTROL
                  && write_data_q[CONTROL_CLEAR]);
  cover_irq :
  cover property (@(posedge clk) rst_n && irq);

  // The covergroup samples registered copies, so that every value of one sample comes from the
  // same cycle whichever side of the clock edge it is evaluated on. The copies hold random
  // values before the first edge, so sampling starts after it.
  logic armed_q;
  logic final_in_window_q;
  logic [3:0] final_offset_q;
  initial armed_q = 1'b0;

  always @(posedge clk) begin
    armed_q <= 1'b1;
    final_in_window_q <= final_in_window;
    final_offset_q <= final_offset[3:0];
  end

  // Covergroups generate members that Verilator reports as unused
  // verilator lint_off UNUSEDSIGNAL

  covergroup cg_final @(posedge clk);
    final_position: coverpoint final_offset_q iff (armed_q && final_in_window_q) {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p5 = {5};
      bins p6 = {6};
      bins p7 = {7};
      bins p8 = {8};
      bins p9 = {9};
      bins p10 = {10};
      bins p11 = {11};
    }
  endgroup

  cg_final final_cover = new();

  // verilator lint_on UNUSEDSIGNAL

endmodule
