// Round bookkeeping shared by the intake, ring, emitter and commit engine. Rounds are absolute
// counts that run on across experiments and wrap at 2^24.
interface cbp_window_progress_if;
  import cbp_window_pkg::*;

  // Intake
  logic [ ROUND_W-1:0]              admitted;
  logic [ ROUND_W-1:0]              experiment_start;
  logic                             final_valid;
  logic [ ROUND_W-1:0]              final_round;

  // Commit engine. The ring ignores the base of a type with RB = 0; it must still equal
  // admitted once the previous experiment is done, because a later geometry may decode that type.
  logic [   TYPES-1:0][ROUND_W-1:0] base;

  // Ring
  logic [ROUNDS_W-1:0]              rounds;
  logic                             room;

  modport intake(
      output admitted,
      output experiment_start,
      output final_valid,
      output final_round,
      input rounds,
      input room
  );

  modport ring(input admitted, input base, output rounds, output room);

  modport emit(
      input admitted,
      input experiment_start,
      input final_valid,
      input final_round,
      input base
  );

  modport commit(input admitted, input experiment_start, output base);
endinterface
