// Finished result from the selector to the egress, valid/ready
interface cbp_result_if;
  import cbp_pkg::*;

  logic                               valid;
  logic                               ready;
  cbp_result_t                        result;
  logic        [NB_MAX-1:0][ZMAX-1:0] hd;
  logic        [ AGE_W-1:0]           age;

  modport sel(output valid, input ready, output result, output hd, output age);
  modport egr(input valid, output ready, input result, input hd, input age);
endinterface
