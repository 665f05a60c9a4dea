// Shared widths, fields, encodings and timing constants of calamander-bp

// Lanes per block, 64 in the product. Layout and the gate-level check build smaller copies with
// +define+CBP_LANES=n, where n is a power of two. The image, stream and register formats keep
// their 64-lane layout.
`ifndef CBP_LANES
`define CBP_LANES 64
`endif

package cbp_pkg;

  // Not every build uses every shared constant.
  // verilator lint_off UNUSEDPARAM

  // Code geometry
  localparam int unsigned ZMAX = `CBP_LANES;
  localparam int unsigned MB_MAX = 12;
  localparam int unsigned NB_MAX = 24;
  localparam int unsigned NNZ_MAX = 96;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned BANK_WORDS = 3;
  localparam int unsigned COL_WEIGHT_MAX = 6;
  localparam int unsigned MSG_WORDS = BANK_WORDS * COL_WEIGHT_MAX;
  localparam int unsigned BEATS_MAX = 12;
  localparam int unsigned ENTRIES_PER_BEAT = 8;
  localparam int unsigned LEGS_MAX = 8;
  localparam int unsigned QUBITS = NB_MAX * ZMAX;
  localparam int unsigned CHECKS = MB_MAX * ZMAX;
  localparam int unsigned SYN_BEATS = MB_MAX;
  localparam int unsigned COR_BEATS = NB_MAX;
  localparam int unsigned EXP_BEATS_PER_COL = 9;
  localparam int unsigned EXP_BEATS = NB_MAX * EXP_BEATS_PER_COL;

  // Field widths
  localparam int unsigned LANE_W = 6;
  localparam int unsigned Z_W = 7;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = 5;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned WORD_W = 2;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ADDR_W = 5;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned NNZ_W = 7;
  localparam int unsigned LEG_W = 3;
  localparam int unsigned LEGCNT_W = 4;
  localparam int unsigned ITER_W = 8;
  // Pass numbers run past 255 with long caps, so they are kept wider than the command field
  localparam int unsigned PASS_W = 12;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned WEIGHT_W = 20;
  localparam int unsigned UNSAT_W = 10;
  localparam int unsigned CYCLES_W = 11;
  localparam int unsigned STATUS_WEIGHT_W = 17;
  // Table RAM write addresses, table bank in the top bit
  localparam int unsigned TBL_PRIOR_ADDR_W = 2 + WORD_W;
  localparam int unsigned TBL_STR_ADDR_W = 2 + LEG_W + WORD_W;
  localparam int unsigned TBL_SCHED_ADDR_W = 2 + BEAT_W;

  // Arithmetic widths and limits
  localparam int unsigned PRIOR_W = 8;
  localparam int unsigned MSG_W = 6;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned POST_W = 9;
  localparam int unsigned STR_W = 4;
  localparam int unsigned ALPHA_W = 5;
  localparam int MSG_MAX = 31;
  localparam int POST_MAX = 255;
  localparam int unsigned ALPHA_MAX = 16;

  // Stream widths
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned SYN_USER_W = 17;
  localparam int unsigned COR_USER_W = 17;
  localparam int unsigned EXP_USER_W = 16;
  localparam int unsigned AXIL_ADDR_W = 8;
  localparam int unsigned AXIL_DATA_W = 32;

  // Pipeline and schedule timing, in cycles (see the pass-length rules of the specification)
  localparam int unsigned L_CN = 5;
  localparam int unsigned L_VN = 5;
  localparam int unsigned L_CHK = 7;
  localparam int unsigned D_INIT = 10;
  localparam int unsigned D_RESTART = 10;
  localparam int unsigned D_FIN = 16;
  localparam int unsigned ITER_WORST = 56;
  localparam int unsigned OPEN_WORST = 24;
  localparam int unsigned RESERVE = 64;
  localparam int unsigned QUEUE_SHARE_MIN = 64;
  localparam int unsigned EXP_COPY_OFFSET = 8;

  // Arrival of data on the unit interfaces, counted from the command issue cycle
  localparam int unsigned STG_VAR = 1;
  localparam int unsigned STG_V2C = 3;
  localparam int unsigned STG_C2V_CHK = 2;
  localparam int unsigned STG_C2V_VAR = 3;
  localparam int unsigned TBL_RD_LAT = 2;
  localparam int unsigned POST_RD_LAT = 1;

  // Register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAPABILITY = 8'h04;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 8'h08;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR = 8'h10;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOAD_RESULT = 8'h18;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_CODES = 8'h1C;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUDGET = 8'h20;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_SHARE = 8'h24;
  localparam logic [AXIL_ADDR_W-1:0] REG_ITER_FIRST = 8'h28;
  localparam logic [AXIL_ADDR_W-1:0] REG_ITER_NEXT = 8'h2C;
  localparam logic [AXIL_ADDR_W-1:0] REG_LEGS = 8'h30;
  localparam logic [AXIL_ADDR_W-1:0] REG_SOLUTIONS = 8'h34;
  localparam logic [AXIL_ADDR_W-1:0] REG_ALPHA = 8'h38;
  localparam logic [AXIL_ADDR_W-1:0] REG_TAG_STATUS = 8'h3C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SYNDROMES = 8'h40;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_CORRECTIONS = 8'h44;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_CONVERGED = 8'h48;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_REJECTED = 8'h4C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SEQ_GAP = 8'h50;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_LATE = 8'h54;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_EXPORT_SKIP = 8'h58;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SWAP_REFUSED = 8'h5C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_CUTOFF = 8'h60;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ITERATIONS = 8'h64;

  localparam logic [31:0] ID_VALUE = 32'h4342_5031;

  // Register reset values
  localparam logic [15:0] BUDGET_RESET = 16'd1150;
  localparam logic [15:0] QUEUE_SHARE_RESET = 16'd256;
  localparam logic [7:0] ITER_FIRST_RESET = 8'd20;
  localparam logic [7:0] ITER_NEXT_RESET = 8'd10;
  localparam logic [3:0] LEGS_RESET = 4'd1;
  localparam logic [3:0] SOLUTIONS_RESET = 4'd1;
  localparam logic [4:0] ALPHA_RESET = 5'd12;

  // ERROR register bits
  localparam int unsigned ERR_SWAP_REFUSED = 0;
  localparam int unsigned ERR_TABLE = 1;
  localparam int unsigned ERR_TAG = 2;
  localparam int unsigned ERR_SEQ_GAP = 3;
  localparam int unsigned ERR_LATE = 4;
  localparam int unsigned ERR_EXPORT_SKIP = 5;
  localparam int unsigned ERR_BITS = 6;

  // Tag error bits
  localparam int unsigned TAG_BEAT_COUNT = 0;
  localparam int unsigned TAG_TUSER_CHANGE = 1;
  localparam int unsigned TAG_SLOT_INVALID = 2;

  // Table check codes, the smallest failing code is reported
  typedef enum logic [3:0] {
    TBL_OK         = 4'd0,
    TBL_FRAME      = 4'd1,
    TBL_RANGE      = 4'd3,
    TBL_COLMAP     = 4'd4,
    TBL_DUPLICATE  = 4'd5,
    TBL_COUNT      = 4'd6,
    TBL_COL_WEIGHT = 4'd7,
    TBL_ORDER_ROWS = 4'd8,
    TBL_ORDER_BANK = 4'd9,
    TBL_CRC        = 4'd10,
    TBL_LOADING    = 4'd14,
    TBL_EMPTY      = 4'd15
  } cbp_tbl_code_e;

  // Config image layout, in 64-bit beats
  localparam logic [15:0] IMAGE_MAGIC = 16'hCB50;
  localparam int unsigned IMG_LANES = 64;
  localparam int unsigned IMG_HEADER = 0;
  localparam int unsigned IMG_COLMAP = 1;
  localparam int unsigned IMG_COLMAP_BEATS = 3;
  localparam int unsigned IMG_ORDER = 4;
  localparam int unsigned IMG_ORDER_BEATS = 24;
  localparam int unsigned IMG_PRIOR = 28;
  localparam int unsigned IMG_PRIOR_BEATS = 192;
  localparam int unsigned IMG_STRENGTH = 220;
  localparam int unsigned IMG_STRENGTH_BEATS_PER_LEG = 96;
  localparam int unsigned IMG_TRAILER = 988;
  localparam int unsigned IMG_BEATS = 989;

  // Header, beat 0 of the image
  typedef struct packed {
    logic [19:0]       reserved;
    logic [BEAT_W-1:0] beats;
    logic [NNZ_W-1:0]  nnz;
    logic [COL_W-1:0]  nb;
    logic [ROW_W-1:0]  mb;
    logic [Z_W-1:0]    z;
    logic              slot;
    logic [15:0]       magic;
  } cbp_img_header_t;

  // Column map, one byte per column
  typedef struct packed {
    logic [2:0]        unused;
    logic [WORD_W-1:0] word;
    logic [BANK_W-1:0] bank;
  } cbp_img_place_t;

  // Ordering entry, four per beat
  typedef struct packed {
    logic               pad;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } cbp_img_entry_t;

  // Trailer, the last beat of the image
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] crc;
  } cbp_img_trailer_t;

  localparam int unsigned IMG_PLACES_PER_BEAT = AXIS_W / $bits(cbp_img_place_t);
  localparam int unsigned IMG_ENTRIES_PER_BEAT = AXIS_W / $bits(cbp_img_entry_t);

  // Status beat fields
  localparam int unsigned ST_SEQ_LSB = 0;
  localparam int unsigned ST_SLOT = 16;
  localparam int unsigned ST_BANK = 17;
  localparam int unsigned ST_CONVERGED = 18;
  localparam int unsigned ST_REJECTED = 19;
  localparam int unsigned ST_SEQ_GAP = 20;
  localparam int unsigned ST_LATE = 21;
  localparam int unsigned ST_EXPORT_SKIPPED = 22;
  localparam int unsigned ST_LEGS_LSB = 24;
  localparam int unsigned ST_ITER_LSB = 28;
  localparam int unsigned ST_CYCLES_LSB = 36;
  localparam int unsigned ST_WEIGHT_LSB = 47;

  typedef enum logic {
    PASS_CN = 1'b0,
    PASS_VN = 1'b1
  } cbp_pass_e;

  // Run-time settings, captured per syndrome at its last beat
  typedef struct packed {
    logic [15:0] budget;
    logic [15:0] queue_share;
    logic [7:0] iter_first;
    logic [7:0] iter_next;
    logic [3:0] legs;
    logic [3:0] solutions;
    logic [ALPHA_W-1:0] alpha;
  } cbp_settings_t;

  // Code parameters of one table slot
  typedef struct packed {
    logic [Z_W-1:0]    z;
    logic [ROW_W-1:0]  mb;
    logic [COL_W-1:0]  nb;
    logic [NNZ_W-1:0]  nnz;
    logic [BEAT_W-1:0] beats;
    logic [MB_MAX-1:0] row_used;
    logic [NB_MAX-1:0] col_used;
  } cbp_code_t;

  // Column map of one table slot, both directions
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [WORD_W-1:0] word;
  } cbp_place_t;

  typedef struct packed {
    logic             valid;
    logic [COL_W-1:0] col;
  } cbp_bw_col_t;

  typedef struct packed {
    cbp_place_t [NB_MAX-1:0] place;
    cbp_bw_col_t [SLOTS-1:0][BANK_WORDS-1:0] col_of;
  } cbp_colmap_t;

  // One block of one slot in one issue cycle
  typedef struct packed {
    logic               valid;
    logic               tag;
    logic [COL_W-1:0]   col;
    logic [WORD_W-1:0]  word;
    logic [SHIFT_W-1:0] shift;
    logic [ADDR_W-1:0]  addr;
    logic               col_last;
  } cbp_entry_t;

  // One ordering beat as precomputed by the loader, [cycle][tag] and [cycle][slot]
  typedef struct packed {
    logic                        two_cycles;
    logic [1:0]                  row_valid;
    logic [1:0][ROW_W-1:0]       row;
    logic [1:0][1:0]             first;
    logic [1:0][1:0]             last;
    cbp_entry_t [1:0][SLOTS-1:0] entry;
  } cbp_beat_t;

  // Slot command, one per issue cycle, travels with the data through every unit
  typedef struct packed {
    logic                   valid;
    logic                   pass;
    logic [EPOCH_W-1:0]     epoch;
    logic [ITER_W-1:0]      iter;
    logic                   c2v_zero;
    logic                   rd_parity;
    logic                   wr_parity;
    logic                   leg_switch;
    logic [LEG_W-1:0]       leg;
    logic                   pass_last;
    logic [1:0]             row_valid;
    logic [1:0][ROW_W-1:0]  row;
    logic [1:0]             first;
    logic [1:0]             last;
    cbp_entry_t [SLOTS-1:0] slot;
  } cbp_cmd_t;

  // Variable-state sweep, issued by the controller at decode start and leg restart
  typedef enum logic [1:0] {
    SWEEP_NONE    = 2'd0,
    SWEEP_INIT    = 2'd1,
    SWEEP_RESTART = 2'd2
  } cbp_sweep_e;

  typedef struct packed {
    logic               valid;
    logic [1:0]         kind;
    logic [WORD_W-1:0]  word;
    logic [EPOCH_W-1:0] epoch;
    logic [LEG_W-1:0]   leg;
    logic               src_parity;
    logic               last;
  } cbp_sweep_t;

  // Decode context, fixed from decode start to handoff
  typedef struct packed {
    logic          bank;
    logic          slot;
    cbp_code_t     code;
    cbp_settings_t settings;
  } cbp_ctx_t;

  // Syndrome job, as queued by the ingress
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             slot;
    logic             bank;
    logic             all_zero;
    logic             rejected;
    logic [2:0]       tag_err;
    logic             seq_gap;
    cbp_settings_t    settings;
  } cbp_job_t;

  // Result handed from the selector to the egress
  typedef struct packed {
    logic [SEQ_W-1:0]           seq;
    logic                       slot;
    logic                       bank;
    logic                       converged;
    logic                       rejected;
    logic                       seq_gap;
    logic                       export_skipped;
    logic [LEGCNT_W-1:0]        legs;
    logic [ITER_W-1:0]          iterations;
    logic signed [WEIGHT_W-1:0] weight;
    logic [15:0]                budget;
  } cbp_result_t;

  // Helpers
  localparam int unsigned SAT_IN_W = 16;

  function automatic logic [MSG_W-1:0] sat_msg(input logic signed [SAT_IN_W-1:0] value);
    if (value > SAT_IN_W'(MSG_MAX)) return MSG_W'(MSG_MAX);
    if (value < -SAT_IN_W'(MSG_MAX)) return MSG_W'(-MSG_MAX);
    return value[MSG_W-1:0];
  endfunction

  function automatic logic [POST_W-1:0] sat_post(input logic signed [SAT_IN_W-1:0] value);
    if (value > SAT_IN_W'(POST_MAX)) return POST_W'(POST_MAX);
    if (value < -SAT_IN_W'(POST_MAX)) return POST_W'(-POST_MAX);
    return value[POST_W-1:0];
  endfunction

  function automatic logic [AGE_W-1:0] age_inc(input logic [AGE_W-1:0] age);
    return (&age) ? age : age + 1'b1;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
