// Register file and commit tables of the window front end. A write is applied at the end of the
// first cycle of its B response, and a read takes the value of the cycle after its address is
// accepted. The commit tables sit in two register-file RAMs written together, one for the
// commit engine's read port and one for register reads and the old word of a write, with a
// flag per word so that words not written since reset read 0. Setting ENABLE starts a check
// that waits for the block to go idle, walks the used entries through the engine's read port and
// then sets ENABLED or refuses.
module cbp_window_csr
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     irq,

    cbp_window_cfg_if.csr   cfg,
    cbp_window_table_if.csr table_port
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned STORED_W = $bits(cbp_window_entry_t) - $bits(logic [10:0]);
  localparam int unsigned INDEX_W = 8;

  typedef enum logic [2:0] {
    EN_OFF,
    EN_WAIT,
    EN_WALK,
    EN_SETTLE,
    EN_DECIDE,
    EN_ON
  } enable_state_e;

  // AXI4-Lite channel state
  logic          [  AXIL_ADDR_W-1:0] aw_addr;
  logic                              aw_full;
  logic                              w_full;
  logic          [  AXIL_DATA_W-1:0] w_data;
  logic          [AXIL_DATA_W/8-1:0] w_strb;
  logic                              read_table_now;
  logic                              read_pending;
  logic                              bvalid;
  logic          [              1:0] bresp;
  logic                              ar_full;
  logic          [  AXIL_ADDR_W-1:0] ar_addr;
  logic                              rvalid;
  logic          [  AXIL_DATA_W-1:0] rdata;
  logic          [              1:0] rresp;
  logic                              aw_take;
  logic                              w_take;
  logic                              ar_take;
  logic                              write_fire;
  logic                              write_apply;
  logic                              write_listed;
  logic                              read_listed;
  logic          [  AXIL_DATA_W-1:0] byte_mask;

  // Registers
  logic          [       ERRORS-1:0] error;
  logic          [       ERRORS-1:0] irq_enable;
  logic          [  AXIL_DATA_W-1:0] geometry;
  logic          [  AXIL_DATA_W-1:0] modes;
  logic          [  AXIL_DATA_W-1:0] table_len;
  logic          [    TIMEOUT_W-1:0] timeout;
  enable_state_e                     enable_state;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign write_fire = aw_full && w_full && !bvalid && !read_table_now;

  // Readies and valids are gated with rst_n so they are low in every reset cycle, including
  // the first one.
  assign s_axil_awready = rst_n && !aw_full && !bvalid;
  assign s_axil_wready = rst_n && !w_full && !bvalid;
  assign s_axil_arready = rst_n && !ar_full && !read_pending && !rvalid && !write_fire;
  assign s_axil_bvalid = rst_n && bvalid;
  assign s_axil_bresp = bresp;
  assign s_axil_rvalid = rst_n && rvalid;
  assign s_axil_rdata = rdata;
  assign s_axil_rresp = rresp;

  // Address decode
  localparam logic [1:0] PAGE_X = REG_TABLE_X[AXIL_ADDR_W-1:10];
  localparam logic [1:0] PAGE_Z = REG_TABLE_Z[AXIL_ADDR_W-1:10];

  function automatic logic table_offset(input logic [AXIL_ADDR_W-1:2] word, input logic [1:0] page);
    return (word[AXIL_ADDR_W-1:10] == page) && (word[9:2] < INDEX_W'(TABLE_MAX));
  endfunction

  function automatic logic offset_listed(input logic [AXIL_ADDR_W-1:0] addr);
    logic listed;
    listed = (addr <= REG_ROUND_NEXT)
        || ((addr >= REG_COUNTERS) && (addr < REG_COUNTERS + AXIL_ADDR_W'(4 * COUNTERS)))
        || table_offset(addr[AXIL_ADDR_W-1:2], PAGE_X) ||
        table_offset(addr[AXIL_ADDR_W-1:2], PAGE_Z);
    return listed && (addr[1:0] == 2'b00);
  endfunction

  function automatic logic geometry_class(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr == REG_GEOMETRY) || (addr == REG_MODES) || (addr == REG_TABLE_LEN) ||
        table_offset(addr[AXIL_ADDR_W-1:2], PAGE_X) || table_offset(addr[AXIL_ADDR_W-1:2], PAGE_Z);
  endfunction

  assign write_listed = offset_listed(aw_addr);
  assign read_listed  = offset_listed(ar_addr);

  always_comb begin
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = w_strb[b] ? 8'hFF : 8'h00;
    end
  end

  // Write channel holding registers. Address and data stay put while bvalid is high, so the
  // write is applied from them one cycle after the fire.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      write_apply <= 1'b0;
      aw_addr <= '0;
      w_full <= 1'b0;
      w_data <= '0;
      w_strb <= '0;
      bvalid <= 1'b0;
      bresp <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end
      if (w_take) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      write_apply <= write_fire && write_listed;
      if (write_fire) begin
        aw_full <= 1'b0;
        w_full  <= 1'b0;
        bvalid  <= 1'b1;
        bresp   <= write_listed ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid && s_axil_bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  // Block state seen by the enable check and the geometry class
  logic idle;
  logic enabled;
  logic checking;
  logic geometry_open;
  logic geometry_write;
  logic write_refused;

  // The flush packet does not start in the first cycle after reset, so the block is not idle
  // until the first packet has gone. No window is in flight during the drain, so a correction
  // received then is only drained and does not make the block busy.
  logic flush_pending;
  logic sending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= 1'b1;
      sending_q <= 1'b0;
    end else begin
      sending_q <= cfg.sending;
      if (sending_q && !cfg.sending) begin
        flush_pending <= 1'b0;
      end
    end
  end

  assign idle = !flush_pending && !cfg.sending && (cfg.in_flight == '0)
      && (cfg.draining || !cfg.commit_busy) && !cfg.egress_busy;
  assign enabled = enable_state == EN_ON;
  assign checking = (enable_state != EN_OFF) && (enable_state != EN_ON);
  assign geometry_open = (enable_state == EN_OFF) && idle && (cfg.rounds == '0)
      && !cfg.round_active;
  assign geometry_write = write_apply && geometry_class(aw_addr) && geometry_open;
  assign write_refused = write_apply && geometry_class(aw_addr) && !geometry_open;

  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] old_value,
                                                   input logic [AXIL_DATA_W-1:0] new_value,
                                                   input logic [AXIL_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Settings. Unused bits are masked on the way in, so they read 0.
  localparam logic [AXIL_DATA_W-1:0] GEOMETRY_BITS = 32'h007F_77FF;
  localparam logic [AXIL_DATA_W-1:0] MODES_BITS = 32'h0000_003F;
  localparam logic [AXIL_DATA_W-1:0] TABLE_LEN_BITS = 32'h0000_7F7F;

  logic [TIMEOUT_W-1:0] timeout_merged;
  logic [   ERRORS-1:0] irq_enable_merged;

  assign timeout_merged = TIMEOUT_W'(merge(32'(timeout), w_data, byte_mask));
  assign irq_enable_merged = ERRORS'(merge(32'(irq_enable), w_data, byte_mask));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geometry   <= GEOMETRY_RESET;
      modes      <= MODES_RESET;
      table_len  <= '0;
      timeout    <= TIMEOUT_RESET;
      irq_enable <= '0;
    end else if (write_apply) begin
      if (geometry_write && (aw_addr == REG_GEOMETRY)) begin
        geometry <= merge(geometry, w_data, byte_mask) & GEOMETRY_BITS;
      end
      if (geometry_write && (aw_addr == REG_MODES)) begin
        modes <= merge(modes, w_data, byte_mask) & MODES_BITS;
      end
      if (geometry_write && (aw_addr == REG_TABLE_LEN)) begin
        table_len <= merge(table_len, w_data, byte_mask) & TABLE_LEN_BITS;
      end
      if (aw_addr == REG_TIMEOUT) begin
        timeout <= (timeout_merged < TIMEOUT_MIN) ? TIMEOUT_MIN : timeout_merged;
      end
      if (aw_addr == REG_IRQ_ENABLE) begin
        irq_enable <= irq_enable_merged;
      end
    end
  end

  // Commit tables
  // Entry i of a type sits in slot i / 32 of word i % 32, so the 2 x 96 entries fill the 64
  // words of one macro. The macro has no reset, so a flag per word marks the words written since
  // reset, and a word without it reads as zeros.
  localparam int unsigned WORD_ENTRIES = 3;
  localparam int unsigned WORD_W = WORD_ENTRIES * STORED_W;
  localparam int unsigned WORDS = 64;
  localparam int unsigned WORD_ADDR_W = 6;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned PLACE_W = WORD_ADDR_W - 1;
  // Both copies go on macros. In flops they were most of the unit's cells.
  localparam int unsigned TABLE_FLOP_BITS_MAX = 0;

  // Slot 3 does not occur, because an index is below 96
  function automatic logic [STORED_W-1:0] entry_in(input logic [WORD_W-1:0] word,
                                                   input logic [SLOT_W-1:0] slot);
    return slot[1] ? word[2*STORED_W+:STORED_W] :
        (slot[0] ? word[STORED_W+:STORED_W] : word[0+:STORED_W]);
  endfunction

  logic [       WORDS-1:0]               word_written;
  logic                                  table_write_type;
  logic [       LEN_W-1:0]               table_write_index;
  logic [ WORD_ADDR_W-1:0]               table_write_word;
  logic                                  table_write_hit;
  logic                                  table_we;
  logic [      WORD_W-1:0]               host_word;
  logic [      WORD_W-1:0]               new_word;
  logic [WORD_ENTRIES-1:0][STORED_W-1:0] old_entries;

  assign table_write_type = aw_addr[11];
  assign table_write_index = aw_addr[LEN_W+1:2];
  assign table_write_word = {table_write_type, table_write_index[PLACE_W-1:0]};
  assign table_write_hit = table_offset(
      aw_addr[AXIL_ADDR_W-1:2], PAGE_X
  ) || table_offset(
      aw_addr[AXIL_ADDR_W-1:2], PAGE_Z
  );
  assign table_we = geometry_write && table_write_hit;

  // Byte merge into the old word, which the host copy returns in the cycle the write is applied.
  // Slots of a word not yet written merge with zeros.
  assign old_entries = word_written[table_write_word] ? host_word : '0;

  always_comb begin
    for (int k = 0; k < WORD_ENTRIES; k++) begin
      if (SLOT_W'(k) == table_write_index[LEN_W-1:PLACE_W]) begin
        new_word[k*STORED_W+:STORED_W] = STORED_W'(merge(32'(old_entries[k]), w_data, byte_mask));
      end else begin
        new_word[k*STORED_W+:STORED_W] = old_entries[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_written <= '0;
    end else if (table_we) begin
      word_written[table_write_word] <= 1'b1;
    end
  end

  // Host copy, for register reads and the old word of a write. A table read uses it in the cycle
  // after its address is accepted, a write waits a cycle for such a read, and no address is
  // accepted while a write fires. The port copy is written only while disabled and idle, when
  // nothing reads it. So no copy is read in a cycle it is written, and we do not rely on what a
  // macro returns then.
  logic                   read_table;
  logic [WORD_ADDR_W-1:0] read_word;
  logic                   host_re;
  logic [WORD_ADDR_W-1:0] host_raddr;

  assign read_table = table_offset(
      ar_addr[AXIL_ADDR_W-1:2], PAGE_X
  ) || table_offset(
      ar_addr[AXIL_ADDR_W-1:2], PAGE_Z
  );
  assign read_table_now = ar_full && read_table && (ar_addr[1:0] == 2'b00);
  assign read_word = {ar_addr[11], ar_addr[PLACE_W+1:2]};
  assign host_re = read_table_now || (write_fire && table_write_hit);
  assign host_raddr = read_table_now ? read_word : table_write_word;

  cbp_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W),
      .FLOP_BITS_MAX(TABLE_FLOP_BITS_MAX)
  ) u_host_table (
      .clk(clk),
      .re(host_re),
      .raddr(host_raddr),
      .rdata(host_word),
      .we(table_we),
      .waddr(table_write_word),
      .wdata(new_word)
  );

  // Geometry fields
  logic [WIN_W-1:0] w_field;
  logic [WIN_W-1:0] c_field;
  logic [TYPES-1:0][RB_W-1:0] rb_field;
  logic [Z_W-1:0] z_field;
  logic [TYPES-1:0][LEN_W-1:0] len_field;

  assign w_field = geometry[3:0];
  assign c_field = geometry[7:4];
  assign rb_field[TYPE_X] = geometry[10:8];
  assign rb_field[TYPE_Z] = geometry[14:12];
  assign z_field = geometry[22:16];
  assign len_field[TYPE_X] = table_len[6:0];
  assign len_field[TYPE_Z] = table_len[14:8];

  always_comb begin
    cfg.geom.w = w_field;
    cfg.geom.c = c_field;
    cfg.geom.rb = rb_field;
    cfg.geom.z = z_field;
    cfg.geom.first_mask = modes[1:0];
    cfg.geom.final_mask = modes[3:2];
    cfg.geom.slot = modes[5:4];
    cfg.geom.len = len_field;
  end

  assign cfg.enabled = enabled;
  assign cfg.timeout = timeout;

  // Geometry rules other than the table entries
  localparam int unsigned PRODUCT_W = WIN_W + RB_W;

  logic [TYPES-1:0][PRODUCT_W-1:0] commit_rows;
  logic [TYPES-1:0][PRODUCT_W-1:0] window_rows;
  logic [TYPES-1:0] type_ok;
  logic geometry_ok;
  logic geometry_ok_q;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      commit_rows[t] = PRODUCT_W'(c_field) * PRODUCT_W'(rb_field[t]);
      window_rows[t] = PRODUCT_W'(w_field) * PRODUCT_W'(rb_field[t]);
      type_ok[t] = (rb_field[t] <= RB_W'(RB_MAX)) && (window_rows[t] <= PRODUCT_W'(SYN_BEATS))
          && ((rb_field[t] == '0) || (len_field[t] <= LEN_W'(TABLE_MAX)));
    end
    geometry_ok = (w_field >= 4'd2) && (w_field <= WIN_W'(W_MAX)) && (c_field >= 4'd1)
        && (c_field < w_field) && ((rb_field[TYPE_X] != '0) || (rb_field[TYPE_Z] != '0))
        && (z_field >= 7'd1) && (z_field <= Z_W'(LANES)) && (&type_ok);
  end

  // Table walk of the enable check. The commit engine is idle while it runs, so it borrows
  // the engine's read port.
  logic                                     walk_type;
  logic              [LEN_W-1:0]            walk_index;
  logic              [TYPES-1:0][LEN_W-1:0] walk_len;
  logic                                     walk_read;
  logic                                     walk_last;
  logic                                     walk_pending;
  logic                                     walk_pending_type;
  logic                                     check_valid;
  logic                                     check_type;
  logic                                     walk_bad;
  logic                                     entry_ok;
  cbp_window_entry_t                        entry;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      walk_len[t] = (rb_field[t] != '0) && (len_field[t] <= LEN_W'(TABLE_MAX)) ? len_field[t] : '0;
    end
  end

  assign walk_read = (enable_state == EN_WALK) && (walk_index < walk_len[walk_type]);
  assign walk_last = !walk_read || (walk_index + 1'b1 >= walk_len[walk_type]);

  // Range of one entry, read two cycles after its request
  assign entry = table_port.entry;

  always_comb begin
    entry_ok = (entry.zero == '0) && (entry.source < COL_W'(COR_COLS)) && (entry.round < c_field)
        && (Z_W'(entry.shift) < z_field);
    if (entry.kind == KIND_FRAME) begin
      entry_ok = entry_ok && (entry.target < TARGET_W'(FRAME_BLOCKS));
    end else begin
      entry_ok = entry_ok && (PRODUCT_W'(entry.target) >= commit_rows[check_type])
          && (PRODUCT_W'(entry.target) < window_rows[check_type]);
    end
  end

  // Enable state
  logic control_write;
  logic enable_one;
  logic enable_zero;
  logic enable_refused;
  logic clear_counters;

  assign control_write = write_apply && (aw_addr == REG_CONTROL) && w_strb[0];
  assign enable_one = control_write && w_data[0];
  assign enable_zero = control_write && !w_data[0];
  assign clear_counters = control_write && w_data[1];
  assign enable_refused = (enable_state == EN_DECIDE) && !enable_zero
      && !(geometry_ok_q && !walk_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_state      <= EN_OFF;
      walk_type         <= 1'b0;
      walk_index        <= '0;
      walk_pending      <= 1'b0;
      walk_pending_type <= 1'b0;
      check_valid       <= 1'b0;
      check_type        <= 1'b0;
      walk_bad          <= 1'b0;
      geometry_ok_q     <= 1'b0;
    end else begin
      geometry_ok_q     <= geometry_ok;
      walk_pending      <= walk_read;
      walk_pending_type <= walk_type;
      check_valid       <= walk_pending;
      check_type        <= walk_pending_type;
      if (check_valid && !entry_ok) begin
        walk_bad <= 1'b1;
      end

      unique case (enable_state)
        EN_OFF: begin
          if (enable_one) begin
            enable_state <= EN_WAIT;
          end
        end
        EN_WAIT: begin
          if (enable_zero) begin
            enable_state <= EN_OFF;
          end else if (idle) begin
            enable_state <= EN_WALK;
            walk_type    <= 1'(TYPE_X);
            walk_index   <= '0;
            walk_bad     <= 1'b0;
          end
        end
        EN_WALK: begin
          if (enable_zero) begin
            enable_state <= EN_OFF;
          end else if (!walk_last) begin
            walk_index <= walk_index + 1'b1;
          end else if (walk_type == 1'(TYPE_X)) begin
            walk_type  <= 1'(TYPE_Z);
            walk_index <= '0;
          end else begin
            enable_state <= EN_SETTLE;
          end
        end
        EN_SETTLE: begin
          if (enable_zero) begin
            enable_state <= EN_OFF;
          end else if (!walk_pending) begin
            enable_state <= EN_DECIDE;
          end
        end
        EN_DECIDE: begin
          if (enable_zero || enable_refused) begin
            enable_state <= EN_OFF;
          end else begin
            enable_state <= EN_ON;
          end
        end
        EN_ON: begin
          if (enable_zero) begin
            enable_state <= EN_OFF;
          end
        end
        default: enable_state <= EN_OFF;
      endcase
    end
  end

  // Table read port, shared by the walk and the commit engine. The entry is registered after
  // the macro, so it arrives two cycles after the request.
  logic                   port_type;
  logic [      LEN_W-1:0] port_index;
  logic                   port_read;
  logic [WORD_ADDR_W-1:0] port_word;
  logic [     WORD_W-1:0] port_data;
  logic                   port_pending;
  logic                   port_written;
  logic [     SLOT_W-1:0] port_slot;

  assign port_read  = walk_read || table_port.re;
  assign port_type  = walk_read ? walk_type : table_port.win_type;
  assign port_index = walk_read ? walk_index : table_port.index;
  assign port_word  = {port_type, port_index[PLACE_W-1:0]};

  cbp_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W),
      .FLOP_BITS_MAX(TABLE_FLOP_BITS_MAX)
  ) u_port_table (
      .clk(clk),
      .re(port_read),
      .raddr(port_word),
      .rdata(port_data),
      .we(table_we),
      .waddr(table_write_word),
      .wdata(new_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_pending <= 1'b0;
      port_written <= 1'b0;
      port_slot <= '0;
      table_port.entry <= '0;
    end else begin
      port_pending <= port_read;
      if (port_read) begin
        port_written <= word_written[port_word];
        port_slot <= port_index[LEN_W-1:PLACE_W];
      end
      if (port_pending) begin
        table_port.entry <=
            cbp_window_entry_t'(ENTRY_W'(port_written ? entry_in(port_data, port_slot) : '0));
      end
    end
  end

  // Events of the emitter, the commit engine and the egress. They are registered here because
  // the emitter's and egress's events and the commit engine's lost window follow m_syn_tready
  // and m_commit_tready in the same cycle. The intake registers its own.
  typedef struct packed {
    logic       window;
    logic       commit;
    logic [1:0] lost;
    logic       drained;
    logic       timeout;
    logic       store_timeout;
    logic       rejected;
    logic       skipped;
    logic       unmatched;
    logic       malformed;
  } unit_events_t;

  unit_events_t events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.window        <= cfg.ev_window;
      events_q.commit        <= cfg.ev_commit;
      events_q.lost          <= cfg.ev_lost;
      events_q.drained       <= cfg.ev_drained;
      events_q.timeout       <= cfg.ev_timeout;
      events_q.store_timeout <= cfg.ev_store_timeout;
      events_q.rejected      <= cfg.ev_rejected;
      events_q.skipped       <= cfg.ev_skipped;
      events_q.unmatched     <= cfg.ev_unmatched;
      events_q.malformed     <= cfg.ev_malformed;
    end
  end

  // Sticky errors, a set in the cycle of a clear wins
  logic [ERRORS-1:0] error_set;
  logic [ERRORS-1:0] error_clear;

  always_comb begin
    error_set = '0;
    error_set[ERR_ENABLE_REFUSED] = enable_refused;
    error_set[ERR_WRITE_REFUSED] = write_refused;
    error_set[ERR_ROUND_LENGTH] = cfg.ev_round_length;
    error_set[ERR_NO_FINAL] = cfg.ev_no_final;
    error_set[ERR_NO_FIRST] = cfg.ev_no_first;
    error_set[ERR_TIMEOUT] = events_q.timeout | events_q.store_timeout;
    error_set[ERR_REJECTED] = events_q.rejected;
    error_set[ERR_SKIPPED] = events_q.skipped;
    error_set[ERR_UNMATCHED] = events_q.unmatched;
    error_set[ERR_MALFORMED] = events_q.malformed;
  end

  assign error_clear = (write_apply && (aw_addr == REG_ERROR)) ?
      (w_data[ERRORS-1:0] & byte_mask[ERRORS-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
    end else begin
      error <= (error & ~error_clear) | error_set;
    end
  end

  assign irq = rst_n && |(error & irq_enable);

  // Saturating event counters
  logic [COUNTERS-1:0][CNT_W-1:0] counter;
  logic [COUNTERS-1:0][1:0] increment;

  always_comb begin
    increment = '0;
    increment[CNT_ROUNDS] = 2'(cfg.ev_round);
    increment[CNT_STALL] = 2'(cfg.ev_stall);
    increment[CNT_ROUND_LENGTH] = 2'(cfg.ev_round_length);
    increment[CNT_NO_FINAL] = 2'(cfg.ev_no_final);
    increment[CNT_WINDOWS] = 2'(events_q.window);
    increment[CNT_COMMITS] = 2'(events_q.commit);
    increment[CNT_LOST] = events_q.lost;
    increment[CNT_DRAINED] = 2'(events_q.drained);
    increment[CNT_TIMEOUT] = 2'(events_q.timeout) + 2'(events_q.store_timeout);
    increment[CNT_NO_FIRST] = 2'(cfg.ev_no_first);
  end

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [CNT_W:0] sum;

    assign sum = {1'b0, counter[i]} + (CNT_W + 1)'(increment[i]);

    always_ff @(posedge clk) begin
      if (!rst_n || clear_counters) begin
        counter[i] <= '0;
      end else if (sum[CNT_W]) begin
        counter[i] <= '1;
      end else begin
        counter[i] <= sum[CNT_W-1:0];
      end
    end
  end

  // Read mux
  logic [AXIL_DATA_W-1:0] read_value;
  logic [AXIL_DATA_W-1:0] status;
  logic [AXIL_DATA_W-1:0] counter_value;

  assign status = {
    18'h0,
    cfg.rounds,
    cfg.final_seen,
    cfg.experiment_open,
    cfg.in_flight[TYPE_Z],
    cfg.in_flight[TYPE_X],
    cfg.draining,
    idle,
    checking,
    enabled
  };

  assign counter_value = counter[ar_addr[5:2]];

  always_comb begin
    read_value = '0;
    if (ar_addr[AXIL_ADDR_W-1:6] == REG_COUNTERS[AXIL_ADDR_W-1:6]) begin
      read_value = counter_value;
    end else begin
      unique case (ar_addr)
        REG_ID: read_value = ID_VALUE;
        REG_CONTROL: read_value = {31'h0, enabled || checking};
        REG_STATUS: read_value = status;
        REG_ERROR: read_value = 32'(error);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable);
        REG_GEOMETRY: read_value = geometry;
        REG_MODES: read_value = modes;
        REG_TABLE_LEN: read_value = table_len;
        REG_TIMEOUT: read_value = 32'(timeout);
        REG_NEXT_SEQ: read_value = 32'(cfg.next_seq);
        REG_BASE_X: read_value = 32'(cfg.base[TYPE_X]);
        REG_BASE_Z: read_value = 32'(cfg.base[TYPE_Z]);
        REG_ROUND_NEXT: read_value = 32'(cfg.round_next);
        default: read_value = '0;
      endcase
    end
  end

  // Read channel. A table read spends one more cycle waiting for the host copy.
  logic              read_written;
  logic [SLOT_W-1:0] read_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full      <= 1'b0;
      ar_addr      <= '0;
      read_pending <= 1'b0;
      read_written <= 1'b0;
      read_slot    <= '0;
      rvalid       <= 1'b0;
      rdata        <= '0;
      rresp        <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_full <= 1'b1;
        ar_addr <= s_axil_araddr;
      end
      if (read_table_now) begin
        ar_full      <= 1'b0;
        read_pending <= 1'b1;
        read_written <= word_written[read_word];
        read_slot    <= ar_addr[LEN_W+1:PLACE_W+2];
      end else if (ar_full) begin
        ar_full <= 1'b0;
        rvalid  <= 1'b1;
        rdata   <= read_listed ? read_value : '0;
        rresp   <= read_listed ? RESP_OKAY : RESP_SLVERR;
      end else if (read_pending) begin
        read_pending <= 1'b0;
        rvalid       <= 1'b1;
        rdata        <= read_written ? 32'(entry_in(host_word, read_slot)) : '0;
        rresp        <= RESP_OKAY;
      end else if (rvalid && s_axil_rready) begin
        rvalid <= 1'b0;
      end
    end
  end

  // Protection bits carry nothing here
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot};

endmodule
