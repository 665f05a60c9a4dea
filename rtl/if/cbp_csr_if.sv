// Settings, commands, status and event pulses between the register file and the other units
interface cbp_csr_if;
  import cbp_pkg::*;

  cbp_settings_t                        settings;
  logic                                 swap_req;

  logic                                 swap_refused;
  logic                                 active_bank;
  logic                                 loading;
  logic                                 hold_off;
  logic          [       1:0][1:0]      slot_valid;
  logic          [       1:0][1:0][3:0] slot_code;
  logic                                 load_done;
  logic          [       3:0]           load_code;
  logic                                 load_slot;
  logic                                 load_bank;

  logic                                 ev_syndrome;
  logic                                 ev_tag;
  logic          [       2:0]           ev_tag_err;
  logic                                 ev_seq_gap;
  logic                                 queued;

  logic                                 busy;
  logic                                 ev_cut_off;
  logic                                 ev_iterations;
  logic          [ITER_W-1:0]           ev_iterations_count;

  logic                                 ev_correction;
  logic                                 ev_converged;
  logic                                 ev_rejected;
  logic                                 ev_late;
  logic                                 ev_export_skip;

  modport csr(
      output settings,
      output swap_req,
      input swap_refused,
      input active_bank,
      input loading,
      input hold_off,
      input slot_valid,
      input slot_code,
      input load_done,
      input load_code,
      input load_slot,
      input load_bank,
      input ev_syndrome,
      input ev_tag,
      input ev_tag_err,
      input ev_seq_gap,
      input queued,
      input busy,
      input ev_cut_off,
      input ev_iterations,
      input ev_iterations_count,
      input ev_correction,
      input ev_converged,
      input ev_rejected,
      input ev_late,
      input ev_export_skip
  );
  modport mgr(
      input swap_req,
      output swap_refused,
      output active_bank,
      output loading,
      output hold_off,
      output slot_valid,
      output slot_code,
      output load_done,
      output load_code,
      output load_slot,
      output load_bank
  );
  modport ing(
      input settings,
      output ev_syndrome,
      output ev_tag,
      output ev_tag_err,
      output ev_seq_gap,
      output queued
  );
  modport ctrl(output busy, output ev_cut_off, output ev_iterations, output ev_iterations_count);
  modport egr(
      output ev_correction,
      output ev_converged,
      output ev_rejected,
      output ev_late,
      output ev_export_skip
  );
endinterface
