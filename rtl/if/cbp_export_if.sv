// Final posteriors copied from the selector into the egress export buffer
interface cbp_export_if;
  import cbp_pkg::*;

  logic                                          free;
  logic                                          wr_valid;
  logic       [WORD_W-1:0]                       wr_word;
  logic       [ SLOTS-1:0][ZMAX-1:0][POST_W-1:0] wr_data;
  logic                                          commit;
  logic       [ SEQ_W-1:0]                       commit_seq;
  logic       [ COL_W-1:0]                       commit_nb;
  cbp_place_t [NB_MAX-1:0]                       commit_place;

  modport sel(
      input free,
      output wr_valid,
      output wr_word,
      output wr_data,
      output commit,
      output commit_seq,
      output commit_nb,
      output commit_place
  );
  modport egr(
      output free,
      input wr_valid,
      input wr_word,
      input wr_data,
      input commit,
      input commit_seq,
      input commit_nb,
      input commit_place
  );
endinterface
