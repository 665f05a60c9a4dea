// Settings from the register file to the units, events and status back
interface cbp_window_cfg_if;
  import cbp_window_pkg::*;

  // Settings
  logic                                          enabled;
  cbp_window_geom_t                              geom;
  logic             [TIMEOUT_W-1:0]              timeout;

  // Intake
  logic                                          ev_round;
  logic                                          ev_stall;
  logic                                          ev_round_length;
  logic                                          ev_no_final;
  logic                                          ev_no_first;
  logic                                          experiment_open;
  logic                                          final_seen;
  logic             [  ROUND_W-1:0]              round_next;
  logic                                          round_active;

  // Ring
  logic             [ ROUNDS_W-1:0]              rounds;

  // Emitter
  logic                                          ev_window;
  logic                                          draining;
  logic                                          sending;
  logic             [    SEQ_W-1:0]              next_seq;

  // Commit engine, where two windows can be lost in one cycle. The register file reads base as
  // the base round of each type within its experiment (BASE_X, BASE_Z), and it takes the block
  // as idle while sending, in_flight, commit_busy and egress_busy are all low, so these must not
  // all drop between a last syndrome beat and its window showing in in_flight.
  logic             [          1:0]              ev_lost;
  logic                                          ev_drained;
  logic                                          ev_timeout;
  logic                                          ev_store_timeout;
  logic                                          ev_rejected;
  logic                                          ev_skipped;
  logic                                          ev_unmatched;
  logic                                          ev_malformed;
  logic             [    TYPES-1:0]              in_flight;
  logic                                          commit_busy;
  logic             [    TYPES-1:0][ROUND_W-1:0] base;

  // Egress
  logic                                          ev_commit;
  logic                                          egress_busy;

  modport csr(
      output enabled,
      output geom,
      output timeout,
      input ev_round,
      input ev_stall,
      input ev_round_length,
      input ev_no_final,
      input ev_no_first,
      input experiment_open,
      input final_seen,
      input round_next,
      input round_active,
      input rounds,
      input ev_window,
      input draining,
      input sending,
      input next_seq,
      input ev_lost,
      input ev_drained,
      input ev_timeout,
      input ev_store_timeout,
      input ev_rejected,
      input ev_skipped,
      input ev_unmatched,
      input ev_malformed,
      input in_flight,
      input commit_busy,
      input base,
      input ev_commit,
      input egress_busy
  );

  modport intake(
      input enabled,
      input geom,
      output ev_round,
      output ev_stall,
      output ev_round_length,
      output ev_no_final,
      output ev_no_first,
      output experiment_open,
      output final_seen,
      output round_next,
      output round_active
  );

  modport ring(input geom, output rounds);

  modport emit(
      input enabled,
      input geom,
      input timeout,
      output ev_window,
      output draining,
      output sending,
      output next_seq
  );

  modport commit(
      input geom,
      input timeout,
      output ev_lost,
      output ev_drained,
      output ev_timeout,
      output ev_store_timeout,
      output ev_rejected,
      output ev_skipped,
      output ev_unmatched,
      output ev_malformed,
      output in_flight,
      output commit_busy,
      output base
  );

  modport egress(output ev_commit, output egress_busy);
endinterface
