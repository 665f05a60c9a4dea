// Two-port RAM wrapper, one read and one write per cycle, registered read data.
// A read of the address written in the same cycle returns the old word.
module cbp_ram_1r1w #(
    parameter  int unsigned DEPTH         = 32,
    parameter  int unsigned WIDTH         = 64,
    // Arrays of up to this many bits stay in flops under SYNTHESIS, larger ones go to the
    // register-file macros. A value of 0 puts every array on the macros.
    // Read only in the synthesis branch, so simulation leaves it unused
    // verilator lint_off UNUSEDPARAM
    parameter  int unsigned FLOP_BITS_MAX = 4096,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef SYNTHESIS

  // Macro geometry by depth
  // Arrays deeper than 64 words stack rows of 64-word macros. The address bits above the macro
  // address pick the row.
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= wdata;
      end
    end
  end else begin : g_macro
    logic [    PADDED_W-1:0]               wdata_padded;
    // The padding bits of the last macro column are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [        ROWS-1:0][PADDED_W-1:0] rdata_rows;
    // verilator lint_on UNUSEDSIGNAL
    logic [MACRO_ADDR_W-1:0]               macro_raddr;
    logic [MACRO_ADDR_W-1:0]               macro_waddr;
    logic [        ROWS-1:0]               row_re;
    logic [        ROWS-1:0]               row_we;

    assign wdata_padded = PADDED_W'(wdata);
    assign macro_raddr  = MACRO_ADDR_W'(raddr);
    assign macro_waddr  = MACRO_ADDR_W'(waddr);

    if (ROWS == 1) begin : g_one_row
      assign row_re = re;
      assign row_we = we;
      assign rdata  = rdata_rows[0][WIDTH-1:0];
    end else begin : g_rows
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      // Keep the row of the last read so that the read data holds while re is low, as the
      // macros do
      logic [ROW_W-1:0] read_row_q;

      assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);

      for (genvar r = 0; r < ROWS; r++) begin : g_row_enable
        assign row_re[r] = re && read_row == ROW_W'(r);
        assign row_we[r] = we && write_row == ROW_W'(r);
      end

      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = rdata_rows[read_row_q][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(row_re[r]),
              .raddr_in(macro_raddr),
              .rdata_out(rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_we[r]),
              .waddr_in(macro_waddr),
              .wdata_in(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_re[r]),
              .raddr_in(macro_raddr),
              .rdata_out(rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_we[r]),
              .waddr_in(macro_waddr),
              .wdata_in(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

`endif

endmodule
