// Simulated-time watchdog for mutant runs of the unit testbenches
module cbp_mutant_watchdog;

  timeunit 1ps;
  timeprecision 1ps;

  longint unsigned limit;

  // A limit of zero leaves the run unbounded, which the unmutated reference run uses
  initial begin
    if ($value$plusargs("watchdog=%d", limit) && limit != 0) begin
      #(limit);
      $display("watchdog: FAIL no end after %0d time units", limit);
      $fatal(1, "watchdog");
    end
  end

  final $display("watchdog: end at %0d", $time);

endmodule
