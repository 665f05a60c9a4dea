// c2v messages formed by the check-node array, check alignment, STG_C2V_CHK after issue
interface cbp_c2v_if;
  import cbp_pkg::*;

  // The message store delays its own command copy; this one is kept for the checkers.
  // verilator lint_off UNUSEDSIGNAL
  cbp_cmd_t                                  cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic     [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] c2v;

  modport cn(output cmd, output c2v);
  modport msg(input cmd, input c2v);
endinterface
