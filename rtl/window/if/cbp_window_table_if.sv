// Commit table read port of the register file, data two cycles after the request
interface cbp_window_table_if;
  import cbp_window_pkg::*;

  logic                          re;
  logic                          win_type;
  logic              [LEN_W-1:0] index;
  cbp_window_entry_t             entry;

  modport csr(input re, input win_type, input index, output entry);
  modport commit(output re, output win_type, output index, input entry);
endinterface
