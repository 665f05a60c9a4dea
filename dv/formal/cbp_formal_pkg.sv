// Environment rules shared by the formal wrappers
package cbp_formal_pkg;
  import cbp_pkg::*;

  // Control fields of one ordering beat
  typedef struct packed {
    logic                  two_cycles;
    logic [1:0]            row_valid;
    logic [1:0][ROW_W-1:0] row;
    logic [1:0][1:0]       first;
    logic [1:0][1:0]       last;
  } order_beat_t;

  // Settings as the register file stores them
  function automatic logic legal_settings(input cbp_settings_t s);
    return s.iter_first != '0 && s.iter_next != '0 && s.legs >= 4'd1 && s.legs <= 4'(LEGS_MAX)
        && s.solutions >= 4'd1 && s.solutions <= 4'd8 && s.queue_share >= 16'(QUEUE_SHARE_MIN)
        && s.alpha <= ALPHA_W'(ALPHA_MAX);
  endfunction

  // Header fields of a slot that passed the table checks
  function automatic logic legal_code(input cbp_code_t c);
    return c.z >= 7'd1 && c.z <= 7'(ZMAX) && c.mb >= 4'd1 && c.mb <= 4'(MB_MAX)
        && c.nb >= 5'd1 && c.nb <= 5'(NB_MAX) && c.nnz >= 7'd1 && c.nnz <= 7'(NNZ_MAX)
        && c.beats >= 4'd1 && c.beats <= 4'(BEATS_MAX);
  endfunction

endpackage
