// Random reads and writes on one RAM wrapper, compared with a plain array
module cbp_ram_map_check #(
    parameter bit DUAL = 1'b0,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OPERATIONS = 4000,
    parameter int unsigned FLOP_BITS_MAX = 4096,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] reference     [DEPTH];
  logic [ DEPTH-1:0] written;
  logic [ WIDTH-1:0] expected;
  logic              check_pending;
  int                operation;

  if (DUAL) begin : g_dual
    cbp_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .FLOP_BITS_MAX(FLOP_BITS_MAX)
    ) u_ram (
        .clk(clk),
        .re(en),
        .raddr(raddr),
        .rdata(rdata),
        .we(we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_single
    cbp_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .en(en || we),
        .we(we),
        .addr(we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    // The last chunk is cut to the word width
    // verilator lint_off UNUSEDSIGNAL
    logic [CHUNKS*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < CHUNKS; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Half of the reads in the dual-port case hit the address written in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en            <= 1'b0;
      we            <= 1'b0;
      raddr         <= '0;
      waddr         <= '0;
      wdata         <= '0;
      written       <= '0;
      expected      <= '0;
      check_pending <= 1'b0;
      operation     <= 0;
      errors        <= 0;
      reads         <= 0;
      done          <= 1'b0;
    end else begin
      if (check_pending) begin
        reads <= reads + 1;
        if (rdata !== expected) begin
          errors <= errors + 1;
          $display("%m: read mismatch, got %h expected %h", rdata, expected);
        end
      end

      check_pending <= 1'b0;
      if (en && written[raddr] && (DUAL || !we)) begin
        expected      <= reference[raddr];
        check_pending <= 1'b1;
      end
      if (we) begin
        reference[waddr] <= wdata;
        written[waddr]   <= 1'b1;
      end

      if (operation < OPERATIONS) begin
        operation <= operation + 1;
        we        <= ($urandom % 2) == 0;
        en        <= ($urandom % 3) != 0;
        waddr     <= ADDR_W'($urandom % DEPTH);
        raddr     <= ADDR_W'($urandom % DEPTH);
        wdata     <= random_word();
        if (DUAL && ($urandom % 4) == 0) begin
          raddr <= waddr;
          waddr <= waddr;
        end
      end else begin
        we   <= 1'b0;
        en   <= 1'b0;
        done <= !check_pending;
      end
    end
  end

endmodule
