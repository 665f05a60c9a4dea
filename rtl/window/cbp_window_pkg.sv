// Shared widths, fields and encodings of the sliding-window front end

package cbp_window_pkg;

  // Not every unit uses every shared constant.
  // verilator lint_off UNUSEDPARAM

  // Types
  localparam int unsigned TYPES = 2;
  localparam int unsigned TYPE_X = 0;
  localparam int unsigned TYPE_Z = 1;

  // Geometry limits
  localparam int unsigned RB_MAX = 6;
  localparam int unsigned W_MAX = 12;
  localparam int unsigned SYN_BEATS = 12;
  localparam int unsigned COR_COLS = 24;
  localparam int unsigned FRAME_BLOCKS = 24;
  localparam int unsigned BOUNDARY_ROWS = 12;
  localparam int unsigned RING_ROWS = 32;
  localparam int unsigned TABLE_MAX = 96;
  localparam int unsigned STEP_OVERHEAD = 96;

  // Lanes of a block row, the decoder's lane count
  localparam int unsigned LANES = cbp_pkg::ZMAX;

  // Field widths
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RB_W = 3;
  localparam int unsigned WIN_W = 4;
  localparam int unsigned Z_W = 7;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned COL_W = 5;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned TARGET_W = 5;
  localparam int unsigned LEN_W = 7;
  localparam int unsigned RING_ROW_W = 5;
  localparam int unsigned ROUNDS_W = 6;
  localparam int unsigned ROUND_W = 24;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned ENTRY_W = 32;

  // Stream widths
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned RND_USER_W = 2;
  localparam int unsigned SYN_USER_W = 17;
  localparam int unsigned COR_USER_W = 17;
  localparam int unsigned COMMIT_USER_W = 1;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // Round tuser bits
  localparam int unsigned RND_FIRST = 0;
  localparam int unsigned RND_FINAL = 1;

  // Decoder status beat bits read by the commit engine
  localparam int unsigned COR_CONVERGED = 18;
  localparam int unsigned COR_REJECTED = 19;

  // Time-out
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_MIN = 16'd1200;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 16'd2048;

  // Register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_GEOMETRY = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_MODES = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_LEN = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIMEOUT = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_NEXT_SEQ = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_BASE_X = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_BASE_Z = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ROUND_NEXT = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTERS = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_X = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_Z = 12'h800;
  localparam logic [31:0] ID_VALUE = 32'h43425731;
  localparam logic [31:0] GEOMETRY_RESET = 32'h0040_1112;
  localparam logic [31:0] MODES_RESET = 32'h0000_0020;

  // ERROR bits
  typedef enum int unsigned {
    ERR_ENABLE_REFUSED = 0,
    ERR_WRITE_REFUSED  = 1,
    ERR_ROUND_LENGTH   = 2,
    ERR_NO_FINAL       = 3,
    ERR_NO_FIRST       = 4,
    ERR_TIMEOUT        = 5,
    ERR_REJECTED       = 6,
    ERR_SKIPPED        = 7,
    ERR_UNMATCHED      = 8,
    ERR_MALFORMED      = 9
  } cbp_window_error_e;
  localparam int unsigned ERRORS = 10;

  // Counters, in register order from REG_COUNTERS
  typedef enum int unsigned {
    CNT_ROUNDS       = 0,
    CNT_STALL        = 1,
    CNT_ROUND_LENGTH = 2,
    CNT_NO_FINAL     = 3,
    CNT_WINDOWS      = 4,
    CNT_COMMITS      = 5,
    CNT_LOST         = 6,
    CNT_DRAINED      = 7,
    CNT_TIMEOUT      = 8,
    CNT_NO_FIRST     = 9
  } cbp_window_counter_e;
  localparam int unsigned COUNTERS = 10;

  // Geometry and modes as the units see them
  typedef struct packed {
    logic [WIN_W-1:0]            w;
    logic [WIN_W-1:0]            c;
    logic [TYPES-1:0][RB_W-1:0]  rb;
    logic [Z_W-1:0]              z;
    logic [TYPES-1:0]            first_mask;
    logic [TYPES-1:0]            final_mask;
    logic [TYPES-1:0]            slot;
    logic [TYPES-1:0][LEN_W-1:0] len;
  } cbp_window_geom_t;

  // Commit table entry, bit for bit as in the register map
  typedef struct packed {
    logic [10:0]         zero;
    logic [TARGET_W-1:0] target;
    logic                kind;
    logic [SHIFT_W-1:0]  shift;
    logic [WIN_W-1:0]    round;
    logic [COL_W-1:0]    source;
  } cbp_window_entry_t;

  localparam logic KIND_BOUNDARY = 1'b0;
  localparam logic KIND_FRAME = 1'b1;

  // Commit status beat, bit for bit as on m_commit
  typedef struct packed {
    logic [15:0]        zero;
    logic [ROUND_W-1:0] first_round;
    logic [WIN_W-1:0]   rounds;
    logic               lost;
    logic               final_commit;
    logic               converged;
    logic               win_type;
    logic [SEQ_W-1:0]   seq;
  } cbp_window_status_t;

  // A window in flight, as the emitter hands it to the commit engine. Rounds are absolute round
  // counts of the block, which run across experiments; first_round is the number within the
  // experiment for the status beat.
  typedef struct packed {
    logic               win_type;
    logic [SEQ_W-1:0]   seq;
    logic [ROUND_W-1:0] base;
    logic [ROUND_W-1:0] first_round;
    logic [WIN_W-1:0]   real_rounds;
    logic [WIN_W-1:0]   commit_rounds;
    logic               final_commit;
  } cbp_window_flight_t;

  typedef logic [LANES-1:0] lanes_t;

  // Rounds the ring holds for the larger of the two row counts, floor(32 / rb)
  function automatic logic [ROUNDS_W-1:0] ring_capacity(input logic [RB_W-1:0] rb_max);
    case (rb_max)
      3'd1: return 6'd32;
      3'd2: return 6'd16;
      3'd3: return 6'd10;
      3'd4: return 6'd8;
      3'd5: return 6'd6;
      3'd6: return 6'd5;
      default: return 6'd0;
    endcase
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
