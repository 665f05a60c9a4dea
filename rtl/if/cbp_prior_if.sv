// Prior and memory-strength reads, one column per column bank and read, TBL_RD_LAT latency
interface cbp_prior_if;
  import cbp_pkg::*;

  logic                                      rd_bank;
  logic                                      rd_slot;
  logic [SLOTS-1:0]                          rd_valid;
  logic [SLOTS-1:0][WORD_W-1:0]              rd_word;
  logic [SLOTS-1:0][ LEG_W-1:0]              rd_leg;
  logic [SLOTS-1:0][  ZMAX-1:0][PRIOR_W-1:0] prior;
  logic [SLOTS-1:0][  ZMAX-1:0][  STR_W-1:0] strength;

  modport mgr(
      input rd_bank,
      input rd_slot,
      input rd_valid,
      input rd_word,
      input rd_leg,
      output prior,
      output strength
  );
  modport vn(
      output rd_bank,
      output rd_slot,
      output rd_valid,
      output rd_word,
      output rd_leg,
      input prior,
      input strength
  );
endinterface
