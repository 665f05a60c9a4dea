// Code tables seen by the controller and the ingress, and the bank references that lock a bank
interface cbp_tbl_if;
  import cbp_pkg::*;

  logic                          active_bank;
  logic        [       1:0][1:0] slot_valid;
  cbp_code_t   [       1:0][1:0] code;
  cbp_colmap_t [       1:0][1:0] colmap;

  logic                          sched_req;
  logic                          sched_bank;
  logic                          sched_slot;
  logic        [BEAT_W-1:0]      sched_beat_idx;
  cbp_beat_t                     sched_beat;

  logic                          ing_ref_valid;
  logic                          ing_ref_bank;
  logic                          ctrl_ref_valid;
  logic                          ctrl_ref_bank;

  modport mgr(
      output active_bank,
      output slot_valid,
      output code,
      output colmap,
      input sched_req,
      input sched_bank,
      input sched_slot,
      input sched_beat_idx,
      output sched_beat,
      input ing_ref_valid,
      input ing_ref_bank,
      input ctrl_ref_valid,
      input ctrl_ref_bank
  );
  modport ctrl(
      input active_bank,
      input slot_valid,
      input code,
      input colmap,
      output sched_req,
      output sched_bank,
      output sched_slot,
      output sched_beat_idx,
      input sched_beat,
      output ctrl_ref_valid,
      output ctrl_ref_bank
  );
  modport ing(
      input active_bank,
      input slot_valid,
      input code,
      output ing_ref_valid,
      output ing_ref_bank
  );
endinterface
