// Simulated-time watchdog for mutant runs of the unit testbenches
`timescale 1ps / 1ps
module cbp_mutant_watchdog;

  longint unsigned limit;

  // A limit of zero leaves the run unbounded, which the unmutated reference run uses
  initial begin
    if ($value$plusargs("watchdog=%d", limit) && limit != 0) begin
      // The delay runs only with a nonzero limit
      // verilator lint_off ZERODLY
      #(limit);
      // verilator lint_on ZERODLY
      $display("watchdog: FAIL no end after %0d ps", limit);
      $fatal(1, "watchdog");
    end
  end

  final $display("watchdog: end at %0d", $time);

endmodule
