// Single-port RAM wrapper, one read or write per cycle, registered read data
module cbp_ram_1p #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  // Arrays up to this size stay in flops, larger ones go to the ASAP7 register-file macros
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Macro geometry by depth
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else if (DEPTH <= 64) begin : g_macro
    logic [    PADDED_W-1:0] wdata_padded;
    // The padding bits of the last macro column are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [    PADDED_W-1:0] rdata_padded;
    // verilator lint_on UNUSEDSIGNAL
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic                    read_enable;
    logic                    write_enable;

    assign wdata_padded = PADDED_W'(wdata);
    assign macro_addr   = MACRO_ADDR_W'(addr);
    assign read_enable  = en && !we;
    assign write_enable = en && we;
    assign rdata        = rdata_padded[WIDTH-1:0];

    // Both macro ports share one address, which gives single-port behaviour
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (DEPTH <= 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(read_enable),
            .raddr_in(macro_addr),
            .rdata_out(rdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(clk),
            .wen_in(write_enable),
            .waddr_in(macro_addr),
            .wdata_in(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(read_enable),
            .raddr_in(macro_addr),
            .rdata_out(rdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(clk),
            .wen_in(write_enable),
            .waddr_in(macro_addr),
            .wdata_in(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end else begin : g_unsupported
    $error("cbp_ram_1p: no macro mapping for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`endif

endmodule
