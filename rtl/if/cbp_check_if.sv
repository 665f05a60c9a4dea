// Row-ready bits and the per-pass check result from the check-node array
interface cbp_check_if;
  import cbp_pkg::*;

  logic [ MB_MAX-1:0] row_ready;
  logic               valid;
  // The controller matches checks by epoch; the pass number is kept for the checkers.
  // verilator lint_off UNUSEDSIGNAL
  logic [ ITER_W-1:0] iter;
  // verilator lint_on UNUSEDSIGNAL
  logic [EPOCH_W-1:0] epoch;
  logic [UNSAT_W-1:0] unsat;

  modport cn(output row_ready, output valid, output iter, output epoch, output unsat);
  modport ctrl(input row_ready, input valid, input iter, input epoch, input unsat);
endinterface
