// Totals and hard decisions for the check-node pass, variable alignment, STG_VAR after issue
interface cbp_var_if;
  import cbp_pkg::*;

  // The message store delays its own command copy; this one is kept for the checkers.
  // verilator lint_off UNUSEDSIGNAL
  cbp_cmd_t                                   cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic     [SLOTS-1:0][ZMAX-1:0][POST_W-1:0] total;
  logic     [SLOTS-1:0][ZMAX-1:0]             hd;

  modport vn(output cmd, output total, output hd);
  modport msg(input cmd, input total, input hd);
endinterface
