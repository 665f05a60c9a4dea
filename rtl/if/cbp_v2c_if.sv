// Rotated v2c messages and hard decisions, check alignment, STG_V2C after issue.
// cmd.valid is set for check-node commands only.
interface cbp_v2c_if;
  import cbp_pkg::*;

  cbp_cmd_t                                  cmd;
  logic     [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] v2c;
  logic     [SLOTS-1:0][ZMAX-1:0]            hd;

  modport msg(output cmd, output v2c, output hd);
  modport cn(input cmd, input v2c, input hd);
endinterface
