// Register file of the post-processor. Write address and data are held apart until both are in,
// and the write is applied at the end of the first cycle of its B response, so a read or a
// setting capture in that cycle still sees the old value. A read is taken from the read mux in
// the cycle its address is accepted and registered into the R channel. Counters and ERROR bits
// follow the event pulses of the other units in the cycle they arrive.
module cbp_lsd_csr
  import cbp_lsd_pkg::*;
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

    cbp_lsd_csr_if.csr csr
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CNT_W = 32;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTERS_LAST =
      REG_COUNTERS + AXIL_ADDR_W'(4 * (COUNTERS - 1));
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // AXI4-Lite channel state
  logic                     aw_full;
  logic [  AXIL_ADDR_W-1:0] aw_addr;
  logic                     w_full;
  logic [  AXIL_DATA_W-1:0] w_data;
  logic [AXIL_DATA_W/8-1:0] w_strb;
  logic                     bvalid;
  logic [              1:0] bresp;
  logic                     rvalid;
  logic [  AXIL_DATA_W-1:0] rdata;
  logic [              1:0] rresp;

  logic                     aw_take;
  logic                     w_take;
  logic                     ar_take;
  logic                     write_fire;
  logic                     write_apply;
  logic                     write_listed;
  logic                     read_listed;
  logic [             15:0] byte_mask;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign write_fire = aw_full && w_full && !bvalid;

  // Readies and valids are gated with rst_n so that they are low in the first reset cycle too
  assign s_axil_awready = rst_n && !aw_full && !bvalid;
  assign s_axil_wready = rst_n && !w_full && !bvalid;
  assign s_axil_arready = rst_n && !rvalid;
  assign s_axil_bvalid = rst_n && bvalid;
  assign s_axil_bresp = bresp;
  assign s_axil_rvalid = rst_n && rvalid;
  assign s_axil_rdata = rdata;
  assign s_axil_rresp = rresp;

  // Address decode
  function automatic logic offset_listed(input logic [AXIL_ADDR_W-1:0] addr);
    logic in_range;
    in_range = (addr <= REG_CAPABILITY) || ((addr >= REG_COUNTERS) && (addr <= REG_COUNTERS_LAST));
    return in_range && (addr[1:0] == 2'b00);
  endfunction

  assign write_listed = offset_listed(aw_addr);
  assign read_listed  = offset_listed(s_axil_araddr);

  // Every writable field sits in the low two bytes
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      byte_mask[8*b+:8] = w_strb[b] ? 8'hFF : 8'h00;
    end
  end

  // Write channel. Address and data stay put while bvalid is high, so the write is applied from
  // them in the cycle after the fire.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full     <= 1'b0;
      aw_addr     <= '0;
      w_full      <= 1'b0;
      w_data      <= '0;
      w_strb      <= '0;
      write_apply <= 1'b0;
      bvalid      <= 1'b0;
      bresp       <= RESP_OKAY;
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

  // Settings
  logic                     bypass;
  logic                     no_export;
  logic                     load_bank;
  logic [     BUDGET_W-1:0] post_budget;
  logic [LEVEL_SHIFT_W-1:0] level_shift;
  logic [   ERROR_BITS-1:0] irq_enable;
  logic [              2:0] control_value;
  logic [              2:0] control_merged;
  logic [     BUDGET_W-1:0] budget_merged;
  logic [LEVEL_SHIFT_W-1:0] shift_merged;
  logic [   ERROR_BITS-1:0] irq_enable_merged;

  assign control_value = {load_bank, no_export, bypass};
  assign control_merged = (control_value & ~byte_mask[2:0]) | (w_data[2:0] & byte_mask[2:0]);
  assign budget_merged = (post_budget & ~byte_mask[BUDGET_W-1:0])
      | (w_data[BUDGET_W-1:0] & byte_mask[BUDGET_W-1:0]);
  assign shift_merged = (level_shift & ~byte_mask[LEVEL_SHIFT_W-1:0])
      | (w_data[LEVEL_SHIFT_W-1:0] & byte_mask[LEVEL_SHIFT_W-1:0]);
  assign irq_enable_merged = (irq_enable & ~byte_mask[ERROR_BITS-1:0])
      | (w_data[ERROR_BITS-1:0] & byte_mask[ERROR_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass      <= 1'b0;
      no_export   <= 1'b0;
      load_bank   <= 1'b0;
      post_budget <= POST_BUDGET_RESET;
      level_shift <= LEVEL_SHIFT_RESET;
      irq_enable  <= '0;
    end else if (write_apply) begin
      unique case (aw_addr)
        REG_CONTROL: begin
          bypass    <= control_merged[CTRL_BYPASS];
          no_export <= control_merged[CTRL_NO_EXPORT];
          load_bank <= control_merged[CTRL_LOAD_BANK];
        end
        REG_POST_BUDGET: begin
          post_budget <= (budget_merged < POST_BUDGET_MIN) ? POST_BUDGET_MIN : budget_merged;
        end
        REG_LEVEL_SHIFT: level_shift <= shift_merged;
        REG_IRQ_ENABLE: irq_enable <= irq_enable_merged;
        default: ;
      endcase
    end
  end

  assign csr.bypass = bypass;
  assign csr.no_export = no_export;
  assign csr.load_bank = load_bank;
  assign csr.post_budget = post_budget;
  assign csr.level_shift = level_shift;

  // Counter clear, a byte-1 write of CONTROL
  logic clear_counters;

  assign clear_counters = write_apply && (aw_addr == REG_CONTROL) && w_strb[CTRL_CLEAR_COUNTERS/8]
      && w_data[CTRL_CLEAR_COUNTERS];

  // Sticky errors. A set in the cycle of its clear wins.
  logic [ERROR_BITS-1:0] error;
  logic [ERROR_BITS-1:0] error_set;
  logic [ERROR_BITS-1:0] error_clear;
  logic                  failure_outcome;

  assign failure_outcome = csr.outcome_valid && (csr.outcome >= OUT_SEEDS_FULL);

  always_comb begin
    error_set = '0;
    for (int n = 0; n <= ERR_NO_SYNDROME; n++) begin
      error_set[n] = failure_outcome && (csr.outcome == outcome_e'(n + int'(OUT_SEEDS_FULL)));
    end
    error_set[ERR_COR_CUT] = csr.cor_cut;
    error_set[ERR_POST_CUT] = csr.post_cut;
    error_set[ERR_SYN_BAD] = csr.syn_bad;
    error_set[ERR_SYN_DROPPED] = csr.syn_dropped && (csr.syn_dropped_count != '0);
    error_set[ERR_LOAD] = csr.load_done && (csr.load_code != CODE_OK);
  end

  assign error_clear = (write_apply && (aw_addr == REG_ERROR)) ?
      (w_data[ERROR_BITS-1:0] & byte_mask[ERROR_BITS-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
    end else begin
      error <= (error & ~error_clear) | error_set;
    end
  end

  // irq is combinational from the ERROR and IRQ_ENABLE flops
  assign irq = |(error & irq_enable);

  // Result of the last finished load
  logic [CODE_W-1:0] load_code;
  logic              load_slot;
  logic              load_result_bank;
  logic              load_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_code        <= CODE_OK;
      load_slot        <= 1'b0;
      load_result_bank <= 1'b0;
      load_seen        <= 1'b0;
    end else if (csr.load_done) begin
      load_code        <= csr.load_code;
      load_slot        <= csr.load_target_slot;
      load_result_bank <= csr.load_target_bank;
      load_seen        <= 1'b1;
    end
  end

  // Saturating counters
  logic [COUNTERS-1:0][      CNT_W-1:0] counter;
  logic [COUNTERS-1:0][SYN_COUNT_W-1:0] increment;

  always_comb begin
    increment = '0;
    for (int n = 0; n < OUTCOMES; n++) begin
      increment[n] = SYN_COUNT_W'(csr.outcome_valid && (csr.outcome == outcome_e'(n)));
    end
    increment[CNT_COR_CUT] = SYN_COUNT_W'(csr.cor_cut);
    increment[CNT_POST_CUT] = SYN_COUNT_W'(csr.post_cut);
    increment[CNT_SYN_BAD] = SYN_COUNT_W'(csr.syn_bad);
    increment[CNT_SYN_DROPPED] = csr.syn_dropped ? csr.syn_dropped_count : '0;
    increment[CNT_EXPORT_FREED] = SYN_COUNT_W'(csr.export_freed);
    increment[CNT_LOADS] = SYN_COUNT_W'(csr.load_done);
  end

  // A counter that steps by one adds and saturates in parallel with its event, and the event only
  // selects the result, which keeps m_cor_tready, the export release and the other late event
  // pulses off the carry chain and the saturation test. Only SYN_DROPPED adds a count.
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [CNT_W-1:0] next;

    if (i == CNT_SYN_DROPPED) begin : g_add
      logic [CNT_W:0] sum;

      assign sum  = {1'b0, counter[i]} + (CNT_W + 1)'(increment[i]);
      assign next = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    end else begin : g_step
      logic [CNT_W-1:0] stepped;

      assign stepped = (counter[i] == CNT_MAX) ? CNT_MAX : counter[i] + 1'b1;
      assign next = (increment[i] != '0) ? stepped : counter[i];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear_counters) begin
        counter[i] <= '0;
      end else begin
        counter[i] <= next;
      end
    end
  end

  // Read mux, registered into the R channel
  logic [AXIL_DATA_W-1:0] read_value;
  logic [AXIL_DATA_W-1:0] status_value;
  logic [AXIL_DATA_W-1:0] capability;
  logic [AXIL_DATA_W-1:0] load_result;
  logic [AXIL_DATA_W-1:0] counter_value;
  logic [AXIL_ADDR_W-3:0] counter_index;

  assign status_value = {
    10'h0, 6'(csr.syn_count), 2'h0, 6'(csr.cor_count), 6'h0, csr.engine_busy, csr.loading
  };
  assign capability = {8'(R_MAX / 2), 8'(K_MAX), 8'(SEEDS_MAX), 8'(LANES)};
  assign load_result = {23'h0, load_seen, 2'h0, load_result_bank, load_slot, load_code};
  assign counter_index = s_axil_araddr[AXIL_ADDR_W-1:2] - REG_COUNTERS[AXIL_ADDR_W-1:2];
  assign counter_value =
      (counter_index < (AXIL_ADDR_W - 2)'(COUNTERS)) ? counter[counter_index] : '0;

  always_comb begin
    read_value = '0;
    if (s_axil_araddr >= REG_COUNTERS) begin
      read_value = counter_value;
    end else begin
      unique case (s_axil_araddr)
        REG_ID: read_value = ID_VALUE;
        REG_CONTROL: read_value = AXIL_DATA_W'(control_value);
        REG_STATUS: read_value = status_value;
        REG_ERROR: read_value = AXIL_DATA_W'(error);
        REG_IRQ_ENABLE: read_value = AXIL_DATA_W'(irq_enable);
        REG_POST_BUDGET: read_value = AXIL_DATA_W'(post_budget);
        REG_LEVEL_SHIFT: read_value = AXIL_DATA_W'(level_shift);
        REG_SLOT_CODES: read_value = AXIL_DATA_W'(csr.slot_codes);
        REG_LOAD_RESULT: read_value = load_result;
        REG_CAPABILITY: read_value = capability;
        default: read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rdata  <= '0;
      rresp  <= RESP_OKAY;
    end else if (ar_take) begin
      rvalid <= 1'b1;
      rdata  <= read_listed ? read_value : '0;
      rresp  <= read_listed ? RESP_OKAY : RESP_SLVERR;
    end else if (rvalid && s_axil_rready) begin
      rvalid <= 1'b0;
    end
  end

  // Protection bits and the upper write lanes carry nothing here
  logic unused_bits;
  assign unused_bits = ^{
    s_axil_awprot, s_axil_arprot, w_data[31:16], w_strb[3:2], byte_mask[15:14]
  };

endmodule
