// Decode events from the controller to the relay and solution selector
interface cbp_sel_if;
  import cbp_pkg::*;

  logic                    start;
  logic                    direct;
  // The selector uses only the job fields it reports.
  // verilator lint_off UNUSEDSIGNAL
  cbp_job_t                job;
  // verilator lint_on UNUSEDSIGNAL
  logic     [   AGE_W-1:0] age;

  logic                    cand_valid;
  logic     [  ITER_W-1:0] cand_iter;
  logic                    cand_parity;
  logic     [ UNSAT_W-1:0] cand_unsat;

  logic                    stop;
  logic                    stop_parity;
  logic     [LEGCNT_W-1:0] stop_legs;
  logic     [  ITER_W-1:0] stop_iterations;

  // Status for the checkers; the controller tracks its own handoff.
  // verilator lint_off UNUSEDSIGNAL
  logic                    busy;
  // verilator lint_on UNUSEDSIGNAL
  logic                    handoff;

  modport ctrl(
      output start,
      output direct,
      output job,
      output age,
      output cand_valid,
      output cand_iter,
      output cand_parity,
      output cand_unsat,
      output stop,
      output stop_parity,
      output stop_legs,
      output stop_iterations,
      input busy,
      input handoff
  );
  modport sel(
      input start,
      input direct,
      input job,
      input age,
      input cand_valid,
      input cand_iter,
      input cand_parity,
      input cand_unsat,
      input stop,
      input stop_parity,
      input stop_legs,
      input stop_iterations,
      output busy,
      output handoff
  );
endinterface
