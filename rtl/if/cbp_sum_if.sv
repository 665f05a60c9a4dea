// c2v messages turned back to variable alignment, STG_C2V_VAR after issue.
// cmd.valid is set for variable-node commands of the current epoch only.
interface cbp_sum_if;
  import cbp_pkg::*;

  cbp_cmd_t                                  cmd;
  logic     [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] c2v;

  modport msg(output cmd, output c2v);
  modport vn(input cmd, input c2v);
endinterface
