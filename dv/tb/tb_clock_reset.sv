// Clock, power-on reset and reset requests from the host script
module tb_clock_reset #(
    parameter int unsigned HALF_PERIOD = 5,
    parameter int unsigned POWER_ON_CYCLES = 8,
    parameter int unsigned REQUEST_DELAY = 1
) (
    output logic clk,
    output logic rst_n
);

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) tb_pkg::cycle <= tb_pkg::cycle + 1;

  // Reset requests are taken just after a falling edge so that rst_n never moves near a
  // sampling edge. The host makes its request at the falling edge itself, and the delay makes
  // sure it is seen there, so the reset starts at the very next rising edge.
  initial begin
    rst_n = 1'b0;
    repeat (POWER_ON_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      #(REQUEST_DELAY);
      if (tb_pkg::reset_request > 0) begin
        rst_n = 1'b0;
        tb_pkg::resets++;
        repeat (tb_pkg::reset_request) @(negedge clk);
        rst_n = 1'b1;
        tb_pkg::reset_request = 0;
      end
    end
  end

endmodule
