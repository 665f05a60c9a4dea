// Load progress, staged code and table writes from the loader to the bank manager
interface cbp_load_if;
  import cbp_pkg::*;

  logic                               hold_off;
  logic                               active_bank;

  logic                               first_accept;
  logic                               first_slot;
  logic                               loading;
  logic                               load_bank;
  logic                               load_slot;
  logic                               commit;
  logic        [                 3:0] commit_code;
  cbp_code_t                          staged_code;
  cbp_colmap_t                        staged_colmap;

  logic                               prior_we;
  logic        [          BANK_W-1:0] prior_col_bank;
  logic        [TBL_PRIOR_ADDR_W-1:0] prior_addr;
  logic        [    ZMAX*PRIOR_W-1:0] prior_wdata;
  logic                               str_we;
  logic        [          BANK_W-1:0] str_col_bank;
  logic        [  TBL_STR_ADDR_W-1:0] str_addr;
  logic        [      ZMAX*STR_W-1:0] str_wdata;
  logic                               sched_we;
  logic        [TBL_SCHED_ADDR_W-1:0] sched_addr;
  cbp_beat_t                          sched_wdata;

  modport ldr(
      input hold_off,
      input active_bank,
      output first_accept,
      output first_slot,
      output loading,
      output load_bank,
      output load_slot,
      output commit,
      output commit_code,
      output staged_code,
      output staged_colmap,
      output prior_we,
      output prior_col_bank,
      output prior_addr,
      output prior_wdata,
      output str_we,
      output str_col_bank,
      output str_addr,
      output str_wdata,
      output sched_we,
      output sched_addr,
      output sched_wdata
  );
  modport mgr(
      output hold_off,
      output active_bank,
      input first_accept,
      input first_slot,
      input loading,
      input load_bank,
      input load_slot,
      input commit,
      input commit_code,
      input staged_code,
      input staged_colmap,
      input prior_we,
      input prior_col_bank,
      input prior_addr,
      input prior_wdata,
      input str_we,
      input str_col_bank,
      input str_addr,
      input str_wdata,
      input sched_we,
      input sched_addr,
      input sched_wdata
  );
endinterface
