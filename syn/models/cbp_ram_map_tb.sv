// Mapped RAM wrappers against plain arrays, one instance per geometry used in the design
module cbp_ram_map_tb;

  localparam int unsigned CHECKS = 6;

  logic clk;
  logic rst_n = 1'b0;
  logic [CHECKS-1:0] done;
  int errors[CHECKS];
  int reads[CHECKS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Message banks, schedule, strengths, priors and two small cases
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

  cbp_ram_map_check #(
      .DUAL (1'b1),
      .DEPTH(64),
      .WIDTH(256)
  ) u_strength (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2]),
      .reads(reads[2])
  );

  cbp_ram_map_check #(
      .DUAL (1'b1),
      .DEPTH(8),
      .WIDTH(512)
  ) u_prior (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3]),
      .reads(reads[3])
  );

  cbp_ram_map_check #(
      .DUAL (1'b0),
      .DEPTH(48),
      .WIDTH(100)
  ) u_single_64 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4]),
      .reads(reads[4])
  );

  cbp_ram_map_check #(
      .DUAL (1'b0),
      .DEPTH(16),
      .WIDTH(40)
  ) u_single_flops (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .errors(errors[5]),
      .reads(reads[5])
  );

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
