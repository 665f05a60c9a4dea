// Posterior-store reads for the winner and export copies, and the weight of each finalized pass
interface cbp_post_if;
  import cbp_pkg::*;

  logic                                             rd_valid;
  logic        [  WORD_W-1:0]                       rd_word;
  logic                                             rd_parity;
  logic        [   SLOTS-1:0][ZMAX-1:0]             hd;
  logic        [   SLOTS-1:0][ZMAX-1:0][POST_W-1:0] post;

  logic                                             w_valid;
  logic        [  ITER_W-1:0]                       w_iter;
  logic        [ EPOCH_W-1:0]                       w_epoch;
  logic signed [WEIGHT_W-1:0]                       w_value;

  modport vn(
      input rd_valid,
      input rd_word,
      input rd_parity,
      output hd,
      output post,
      output w_valid,
      output w_iter,
      output w_epoch,
      output w_value
  );
  modport sel(
      output rd_valid,
      output rd_word,
      output rd_parity,
      input hd,
      input post,
      input w_valid,
      input w_iter,
      input w_epoch,
      input w_value
  );
endinterface
