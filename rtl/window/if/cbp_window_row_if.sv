// One row port of the detector ring. A read returns its row in the next cycle; an update XORs
// data into the row; a write replaces it.
interface cbp_window_row_if;
  import cbp_window_pkg::*;

  logic                    en;
  logic                    win_type;
  logic   [RING_ROW_W-1:0] round;
  logic   [      RB_W-1:0] row;
  lanes_t                  data;
  lanes_t                  rdata;

  modport user(output en, output win_type, output round, output row, output data, input rdata);
  modport ring(input en, input win_type, input round, input row, input data, output rdata);
endinterface
