// Register file behind the AXI4-Lite slave port. Write address and write data are held
// independently. Once both are in, bvalid rises and the write is applied at the end of that
// first bvalid cycle, together with the CONTROL pulses, so a syndrome or a read in that cycle
// still sees the old values. Counters and ERROR bits are fed by the event pulses of the other
// units.
module cbp_csr
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1,
    parameter bit POSTERIOR_EXPORT = 1'b1
) (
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

    cbp_csr_if.csr csr
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_W-1:0] REG_LAST = REG_CNT_ITERATIONS;
  localparam logic [3:0] LEGS_LIMIT = RELAY ? 4'(LEGS_MAX) : 4'd1;

  localparam int unsigned CNT_W = 32;
  localparam int unsigned COUNTERS = 10;
  localparam int unsigned C_SYNDROMES = 0;
  localparam int unsigned C_CORRECTIONS = 1;
  localparam int unsigned C_CONVERGED = 2;
  localparam int unsigned C_REJECTED = 3;
  localparam int unsigned C_SEQ_GAP = 4;
  localparam int unsigned C_LATE = 5;
  localparam int unsigned C_EXPORT_SKIP = 6;
  localparam int unsigned C_SWAP_REFUSED = 7;
  localparam int unsigned C_CUTOFF = 8;
  localparam int unsigned C_ITERATIONS = 9;

  // AXI4-Lite channel state
  logic                                aw_full;
  logic [  AXIL_ADDR_W-1:0]            aw_addr;
  logic                                w_full;
  logic [  AXIL_DATA_W-1:0]            w_data;
  logic [AXIL_DATA_W/8-1:0]            w_strb;
  logic                                bvalid;
  logic [              1:0]            bresp;
  logic                                rvalid;
  logic [  AXIL_DATA_W-1:0]            rdata;
  logic [              1:0]            rresp;

  // Registers
  logic [             15:0]            budget;
  logic [             15:0]            queue_share;
  logic [              7:0]            iter_first;
  logic [              7:0]            iter_next;
  logic [              3:0]            legs;
  logic [              3:0]            solutions;
  logic [      ALPHA_W-1:0]            alpha;
  logic [     ERR_BITS-1:0]            error;
  logic [     ERR_BITS-1:0]            irq_enable;
  logic [              3:0]            load_code;
  logic                                load_slot;
  logic                                load_bank;
  logic                                load_seen;
  logic [              2:0]            tag_status;
  logic                                swap_req;
  logic [     COUNTERS-1:0][CNT_W-1:0] counter;

  logic                                aw_take;
  logic                                w_take;
  logic                                ar_take;
  logic                                write_fire;
  logic                                write_apply;
  logic                                write_listed;
  logic [             15:0]            byte_mask;
  logic [  AXIL_DATA_W-1:0]            read_value;
  logic                                read_listed;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign write_fire = aw_full && w_full && !bvalid;

  // Readies and valids are gated with rst_n so they are low in every reset cycle, including
  // the first one, and the readies are high in the first cycle after it.
  assign s_axil_awready = rst_n && !aw_full && !bvalid;
  assign s_axil_wready = rst_n && !w_full && !bvalid;
  assign s_axil_arready = rst_n && !rvalid;
  assign s_axil_bvalid = rst_n && bvalid;
  assign s_axil_bresp = bresp;
  assign s_axil_rvalid = rst_n && rvalid;
  assign s_axil_rdata = rdata;
  assign s_axil_rresp = rresp;

  function automatic logic offset_listed(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr[1:0] == 2'b00) && (addr <= REG_LAST);
  endfunction

  assign write_listed = offset_listed(aw_addr);
  assign read_listed  = offset_listed(s_axil_araddr);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      byte_mask[8*b+:8] = w_strb[b] ? 8'hFF : 8'h00;
    end
  end

  // Every writable field sits in the low 16 bits
  function automatic logic [15:0] merge(input logic [15:0] old_value, input logic [15:0] new_value,
                                        input logic [15:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Write channel holding registers. The address and data stay put while bvalid is high, so
  // the write can be applied from them one cycle after the fire.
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

  // Settings with clamping
  logic [15:0] merged;
  logic [3:0] legs_merged;
  logic [3:0] solutions_merged;
  logic [ALPHA_W-1:0] alpha_merged;

  always_comb begin
    merged = '0;
    unique case (aw_addr)
      REG_BUDGET: merged = merge(budget, w_data[15:0], byte_mask);
      REG_QUEUE_SHARE: merged = merge(queue_share, w_data[15:0], byte_mask);
      REG_ITER_FIRST: merged = merge({8'h0, iter_first}, w_data[15:0], byte_mask);
      REG_ITER_NEXT: merged = merge({8'h0, iter_next}, w_data[15:0], byte_mask);
      REG_LEGS: merged = merge({12'h0, legs}, w_data[15:0], byte_mask);
      REG_SOLUTIONS: merged = merge({12'h0, solutions}, w_data[15:0], byte_mask);
      REG_ALPHA: merged = merge({11'h0, alpha}, w_data[15:0], byte_mask);
      REG_IRQ_ENABLE: merged = merge({10'h0, irq_enable}, w_data[15:0], byte_mask);
      default: merged = '0;
    endcase
  end

  always_comb begin
    if (merged[3:0] == 4'd0) legs_merged = 4'd1;
    else if (merged[3:0] > LEGS_LIMIT) legs_merged = LEGS_LIMIT;
    else legs_merged = merged[3:0];

    if (merged[3:0] == 4'd0) solutions_merged = 4'd1;
    else if (merged[3:0] > 4'(LEGS_MAX)) solutions_merged = 4'(LEGS_MAX);
    else solutions_merged = merged[3:0];

    if (merged[ALPHA_W-1:0] > ALPHA_W'(ALPHA_MAX)) alpha_merged = ALPHA_W'(ALPHA_MAX);
    else alpha_merged = merged[ALPHA_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget      <= BUDGET_RESET;
      queue_share <= QUEUE_SHARE_RESET;
      iter_first  <= ITER_FIRST_RESET;
      iter_next   <= ITER_NEXT_RESET;
      legs        <= LEGS_RESET;
      solutions   <= SOLUTIONS_RESET;
      alpha       <= ALPHA_RESET;
      irq_enable  <= '0;
    end else if (write_apply) begin
      unique case (aw_addr)
        REG_BUDGET: budget <= merged[15:0];
        REG_QUEUE_SHARE:
        queue_share <= (merged[15:0] < 16'(QUEUE_SHARE_MIN)) ? 16'(QUEUE_SHARE_MIN) : merged[15:0];
        REG_ITER_FIRST: iter_first <= (merged[7:0] == 8'd0) ? 8'd1 : merged[7:0];
        REG_ITER_NEXT: iter_next <= (merged[7:0] == 8'd0) ? 8'd1 : merged[7:0];
        REG_LEGS: legs <= legs_merged;
        REG_SOLUTIONS: solutions <= solutions_merged;
        REG_ALPHA: alpha <= alpha_merged;
        REG_IRQ_ENABLE: irq_enable <= merged[ERR_BITS-1:0];
        default: ;
      endcase
    end
  end

  // Control pulses
  logic control_write;
  logic clear_counters;

  assign control_write = write_apply && (aw_addr == REG_CONTROL) && w_strb[0];
  assign clear_counters = control_write && w_data[1];
  assign swap_req = control_write && w_data[0];

  // Sticky errors, a set in the cycle of a clear wins
  logic [ERR_BITS-1:0] error_set;
  logic [ERR_BITS-1:0] error_clear;

  always_comb begin
    error_set = '0;
    error_set[ERR_SWAP_REFUSED] = csr.swap_refused;
    error_set[ERR_TABLE] = csr.load_done && (csr.load_code != 4'(TBL_OK));
    error_set[ERR_TAG] = csr.ev_tag;
    error_set[ERR_SEQ_GAP] = csr.ev_seq_gap;
    error_set[ERR_LATE] = csr.ev_late;
    error_set[ERR_EXPORT_SKIP] = csr.ev_export_skip;
  end

  assign error_clear = (write_apply && (aw_addr == REG_ERROR) && w_strb[0]) ?
      w_data[ERR_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
    end else begin
      error <= (error & ~error_clear) | error_set;
    end
  end

  assign irq = |(error & irq_enable);

  // Load and tag results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_code  <= '0;
      load_slot  <= 1'b0;
      load_bank  <= 1'b0;
      load_seen  <= 1'b0;
      tag_status <= '0;
    end else begin
      if (csr.load_done) begin
        load_code <= csr.load_code;
        load_slot <= csr.load_slot;
        load_bank <= csr.load_bank;
        load_seen <= 1'b1;
      end
      if (csr.ev_tag) begin
        tag_status <= csr.ev_tag_err;
      end
    end
  end

  // Saturating event counters
  logic [COUNTERS-1:0][ITER_W-1:0] increment;

  always_comb begin
    increment = '0;
    increment[C_SYNDROMES] = ITER_W'(csr.ev_syndrome);
    increment[C_CORRECTIONS] = ITER_W'(csr.ev_correction);
    increment[C_CONVERGED] = ITER_W'(csr.ev_converged);
    increment[C_REJECTED] = ITER_W'(csr.ev_rejected);
    increment[C_SEQ_GAP] = ITER_W'(csr.ev_seq_gap);
    increment[C_LATE] = ITER_W'(csr.ev_late);
    increment[C_EXPORT_SKIP] = ITER_W'(csr.ev_export_skip);
    increment[C_SWAP_REFUSED] = ITER_W'(csr.swap_refused);
    increment[C_CUTOFF] = ITER_W'(csr.ev_cut_off);
    increment[C_ITERATIONS] = csr.ev_iterations ? csr.ev_iterations_count : '0;
  end

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [CNT_W:0] sum;

    assign sum = {1'b0, counter[i]} + {{(CNT_W + 1 - ITER_W) {1'b0}}, increment[i]};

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
  logic [AXIL_DATA_W-1:0] capability;

  assign capability = {
    4'h0, 4'(MB_MAX), 3'h0, 5'(NB_MAX), 8'(ZMAX), LEGS_LIMIT, 2'b00, POSTERIOR_EXPORT, RELAY
  };

  always_comb begin
    read_value = '0;
    unique case (s_axil_araddr)
      REG_ID: read_value = ID_VALUE;
      REG_CAPABILITY: read_value = capability;
      REG_STATUS:
      read_value = {
        20'h0,
        csr.slot_valid,
        3'h0,
        csr.queued,
        csr.busy,
        csr.hold_off,
        csr.loading,
        csr.active_bank
      };
      REG_ERROR: read_value = 32'(error);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_LOAD_RESULT: read_value = {23'h0, load_seen, 2'b00, load_bank, load_slot, load_code};
      REG_SLOT_CODES: read_value = {16'h0, csr.slot_code};
      REG_BUDGET: read_value = {16'h0, budget};
      REG_QUEUE_SHARE: read_value = {16'h0, queue_share};
      REG_ITER_FIRST: read_value = {24'h0, iter_first};
      REG_ITER_NEXT: read_value = {24'h0, iter_next};
      REG_LEGS: read_value = {28'h0, legs};
      REG_SOLUTIONS: read_value = {28'h0, solutions};
      REG_ALPHA: read_value = {27'h0, alpha};
      REG_TAG_STATUS: read_value = {29'h0, tag_status};
      REG_CNT_SYNDROMES: read_value = counter[C_SYNDROMES];
      REG_CNT_CORRECTIONS: read_value = counter[C_CORRECTIONS];
      REG_CNT_CONVERGED: read_value = counter[C_CONVERGED];
      REG_CNT_REJECTED: read_value = counter[C_REJECTED];
      REG_CNT_SEQ_GAP: read_value = counter[C_SEQ_GAP];
      REG_CNT_LATE: read_value = counter[C_LATE];
      REG_CNT_EXPORT_SKIP: read_value = counter[C_EXPORT_SKIP];
      REG_CNT_SWAP_REFUSED: read_value = counter[C_SWAP_REFUSED];
      REG_CNT_CUTOFF: read_value = counter[C_CUTOFF];
      REG_CNT_ITERATIONS: read_value = counter[C_ITERATIONS];
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rdata  <= '0;
      rresp  <= RESP_OKAY;
    end else if (ar_take) begin
      rvalid <= 1'b1;
      rdata  <= read_value;
      rresp  <= read_listed ? RESP_OKAY : RESP_SLVERR;
    end else if (rvalid && s_axil_rready) begin
      rvalid <= 1'b0;
    end
  end

  // Settings seen by the ingress
  always_comb begin
    csr.settings = '0;
    csr.settings.budget = budget;
    csr.settings.queue_share = queue_share;
    csr.settings.iter_first = iter_first;
    csr.settings.iter_next = iter_next;
    csr.settings.legs = legs;
    csr.settings.solutions = solutions;
    csr.settings.alpha = alpha;
  end

  assign csr.swap_req = swap_req;

  // Protection bits and the upper write lanes carry nothing here
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, w_data[31:16], w_strb[3:2]};

endmodule
