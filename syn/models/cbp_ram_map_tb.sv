// Mapped RAM wrappers against plain arrays, one instance per geometry used in the design
module cbp_ram_map_tb;

  localparam int unsigned CHECKS = 9;

  logic clk;
  logic rst_n = 1'b0;
  logic [CHECKS-1:0] done;
  int errors[CHECKS];
  int reads[CHECKS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Message banks, 18 x 384 on 32x46 macros
  cbp_ram_map_check #(
      .DUAL (1'b0),
      .DEPTH(18),
      .WIDTH(384)
  ) u_message (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0]),
      .reads(reads[0])
  );

  // Schedule, 32 x 355 on 32x46 macros
  cbp_ram_map_check #(
      .DUAL (1'b1),
      .DEPTH(32),
      .WIDTH(355)
  ) u_schedule (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1]),
      .reads(reads[1])
  );

  // Strengths with both table banks, 128 x 256 on two rows of 64x64 macros
  cbp_ram_map_check #(
      .DUAL(1'b1),
      .DEPTH(128),
      .WIDTH(256),
      .FLOP_BITS_MAX(0)
  ) u_strength (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2]),
      .reads(reads[2])
  );

  // Priors with both table banks, 16 x 512 on 32x46 macros
  cbp_ram_map_check #(
      .DUAL(1'b1),
      .DEPTH(16),
      .WIDTH(512),
      .FLOP_BITS_MAX(0)
  ) u_prior (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3]),
      .reads(reads[3])
  );

  // The same at 2 lanes, as in the bank_mgr layout run
  cbp_ram_map_check #(
      .DUAL(1'b1),
      .DEPTH(128),
      .WIDTH(8),
      .FLOP_BITS_MAX(0)
  ) u_strength_2 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4]),
      .reads(reads[4])
  );

  cbp_ram_map_check #(
      .DUAL(1'b1),
      .DEPTH(16),
      .WIDTH(16),
      .FLOP_BITS_MAX(0)
  ) u_prior_2 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .errors(errors[5]),
      .reads(reads[5])
  );

  // Small cases: a single-port 64x64 mapping, flops of both wrappers
  cbp_ram_map_check #(
      .DUAL (1'b0),
      .DEPTH(48),
      .WIDTH(100)
  ) u_single_64 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[6]),
      .errors(errors[6]),
      .reads(reads[6])
  );

  cbp_ram_map_check #(
      .DUAL (1'b0),
      .DEPTH(16),
      .WIDTH(40)
  ) u_single_flops (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[7]),
      .errors(errors[7]),
      .reads(reads[7])
  );

  cbp_ram_map_check #(
      .DUAL (1'b1),
      .DEPTH(64),
      .WIDTH(32)
  ) u_dual_flops (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[8]),
      .errors(errors[8]),
      .reads(reads[8])
  );

  // Name signals of the wrapper's macro branch for the table geometries. The build then fails
  // if a table falls back to flops.
  // Never read, it exists only to make these references
  // verilator lint_off UNUSEDSIGNAL
  logic on_macros;
  // verilator lint_on UNUSEDSIGNAL
  assign on_macros = ^{
    u_strength.g_dual.u_ram.g_macro.g_rows.read_row_q,
    u_prior.g_dual.u_ram.g_macro.row_re,
    u_strength_2.g_dual.u_ram.g_macro.g_rows.read_row_q,
    u_prior_2.g_dual.u_ram.g_macro.row_re
  };

  initial begin
    int total_errors;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&done);
      begin
        repeat (20000) @(posedge clk);
        $fatal(1, "ram map: time-out");
      end
    join_any
    total_errors = 0;
    for (int i = 0; i < CHECKS; i++) begin
      $display("ram map: check %0d, %0d reads, %0d errors", i, reads[i], errors[i]);
      if (reads[i] < 500) $fatal(1, "ram map: check %0d made too few reads", i);
      total_errors += errors[i];
    end
    if (total_errors != 0) $fatal(1, "ram map: %0d mismatches", total_errors);
    $display("ram map: PASS");
    $finish;
  end

endmodule
