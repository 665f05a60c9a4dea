// Configuration image loader of the post-processor. Every accepted beat is registered and then
// checked, folded into the CRC and turned into table writes for the target slot. The four
// entries of an ordering beat are taken one per cycle, so the stream is held for three cycles
// after each ordering beat. After tlast the smallest failing code is formed from the sticky
// check flags and reported eight cycles after the tlast beat, with the port held meanwhile.
module cbp_lsd_loader
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              s_cfg_tvalid,
    output logic              s_cfg_tready,
    input  logic [AXIS_W-1:0] s_cfg_tdata,
    input  logic              s_cfg_tlast,

    cbp_lsd_csr_if.loader  csr,
    cbp_lsd_load_if.loader load,
    cbp_lsd_hold_if.loader hold
);

  localparam int unsigned INDEX_W = 10;
  localparam logic [INDEX_W-1:0] INDEX_PAST = INDEX_W'(IMAGE_BEATS);
  localparam int unsigned ENTRIES_PER_BEAT = AXIS_W / 16;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES_PER_BEAT);
  localparam int unsigned BLOCK_COUNT_W = 7;
  localparam int unsigned WEIGHT_COUNT_W = 3;
  localparam int unsigned BEAT_FIELD_W = 4;
  localparam int unsigned NNZ_MAX = 96;
  localparam int unsigned PRIOR_BEATS_PER_COL = PRIOR_WORD_W / AXIS_W;
  localparam int unsigned FINISH_CYCLES = 8;
  localparam int unsigned FINISH_W = $clog2(FINISH_CYCLES);

  // Image header
  typedef struct packed {
    logic [19:0]      reserved;
    logic [3:0]       beats;
    logic [6:0]       nnz;
    logic [COL_W-1:0] nb;
    logic [ROW_W-1:0] mb;
    logic [Z_W-1:0]   z;
    logic             slot;
    logic [15:0]      magic;
  } header_t;

  // Ordering entry
  typedef struct packed {
    logic               pad;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } entry_t;

  // Load state
  logic                  open;
  logic                  accept;
  logic                  first_accept;
  logic                  in_load;
  logic                  finishing;
  logic                  pacing;
  logic                  image_bank;
  logic                  load_bank;
  logic                  load_slot;
  logic    [INDEX_W-1:0] beat_index;
  logic                  done;
  header_t               first_header;

  assign first_header = s_cfg_tdata;
  assign image_bank = in_load ? load_bank : csr.load_bank;

  // Only the port ready carries rst_n. A beat taken in reset moves flops with a reset of their
  // own, and the late reset net stays off the load start and the classification behind it.
  assign open = !hold.bank_busy[image_bank] && !pacing && !finishing;
  assign s_cfg_tready = rst_n && open;
  assign accept = s_cfg_tvalid && open;
  assign first_accept = accept && !in_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_load    <= 1'b0;
      finishing  <= 1'b0;
      load_bank  <= 1'b0;
      load_slot  <= 1'b0;
      beat_index <= '0;
    end else begin
      if (first_accept) begin
        in_load   <= 1'b1;
        load_bank <= csr.load_bank;
        load_slot <= first_header.slot;
      end
      if (accept) begin
        if (beat_index != INDEX_PAST) begin
          beat_index <= beat_index + 1'b1;
        end
        if (s_cfg_tlast) begin
          finishing <= 1'b1;
        end
      end
      if (done) begin
        in_load    <= 1'b0;
        finishing  <= 1'b0;
        beat_index <= '0;
      end
    end
  end

  // Registered beat
  logic               beat_valid;
  logic [ AXIS_W-1:0] beat_data;
  logic [INDEX_W-1:0] beat_pos;
  logic               beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_data  <= '0;
      beat_pos   <= '0;
      beat_last  <= 1'b0;
    end else begin
      beat_valid <= accept;
      if (accept) begin
        beat_data <= s_cfg_tdata;
        beat_pos  <= beat_index;
        beat_last <= s_cfg_tlast;
      end
    end
  end

  logic in_header;
  logic in_prior;
  logic in_trailer;

  assign in_header = beat_valid && (beat_pos == '0);
  assign in_prior = beat_valid && (beat_pos >= INDEX_W'(IMG_PRIOR_FIRST))
      && (beat_pos < INDEX_W'(IMG_PRIOR_FIRST + IMG_PRIOR_BEATS));
  assign in_trailer = beat_valid && (beat_pos == INDEX_W'(IMG_TRAILER));

  // Ordering pacing. An accepted ordering beat without tlast starts four entry cycles, and the
  // port is held in the first three so that the next beat lands after the last entry.
  logic               order_accept;
  logic               entry_active;
  logic [ENTRY_W-1:0] entry_sub;

  assign order_accept = accept && !s_cfg_tlast && (beat_index >= INDEX_W'(IMG_ORDER_FIRST))
      && (beat_index < INDEX_W'(IMG_ORDER_FIRST + IMG_ORDER_BEATS));
  assign pacing = entry_active && (entry_sub != ENTRY_W'(ENTRIES_PER_BEAT - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_active <= 1'b0;
      entry_sub    <= '0;
    end else if (order_accept) begin
      entry_active <= 1'b1;
      entry_sub    <= '0;
    end else if (entry_active) begin
      entry_sub <= entry_sub + 1'b1;
      if (entry_sub == ENTRY_W'(ENTRIES_PER_BEAT - 1)) begin
        entry_active <= 1'b0;
      end
    end
  end

  // CRC over beats 0 to 987
  logic [31:0] crc_state;

  cbp_crc32 u_crc32 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(first_accept),
      .enable(beat_valid && (beat_pos < INDEX_W'(IMG_TRAILER))),
      .data(beat_data),
      .crc(crc_state)
  );

  // Header fields
  header_t                    header;
  logic    [         Z_W-1:0] z;
  logic    [       ROW_W-1:0] mb;
  logic    [       COL_W-1:0] nb;
  logic    [             6:0] nnz;
  logic    [BEAT_FIELD_W-1:0] order_beats;
  logic    [       LANES-1:0] lane_used;
  logic                       header_bad;

  assign header = beat_data;
  assign header_bad = (header.z == '0) || (header.z > Z_W'(LANES)) || (header.mb == '0)
      || (header.mb > ROW_W'(MB_MAX)) || (header.nb == '0) || (header.nb > COL_W'(NB_MAX))
      || (header.nnz == '0) || (header.nnz > 7'(NNZ_MAX)) || (header.beats == '0)
      || (header.beats > BEAT_FIELD_W'(MB_MAX)) || (header.reserved != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      z           <= '0;
      mb          <= '0;
      nb          <= '0;
      nnz         <= '0;
      order_beats <= '0;
      lane_used   <= '0;
    end else if (in_header) begin
      z           <= header.z;
      mb          <= header.mb;
      nb          <= header.nb;
      nnz         <= header.nnz;
      order_beats <= header.beats;
      for (int j = 0; j < LANES; j++) begin
        lane_used[j] <= Z_W'(j) < header.z;
      end
    end
  end

  // One ordering entry per cycle
  entry_t                                          entry;
  logic   [  BEAT_FIELD_W-1:0]                     entry_beat;
  logic                                            entry_live;
  logic                                            entry_in_map;
  logic                                            entry_range_bad;
  logic                                            entry_duplicate;
  logic   [WEIGHT_COUNT_W-1:0]                     entry_weight;
  logic   [        MB_MAX-1:0][        NB_MAX-1:0] occupied;
  logic   [        NB_MAX-1:0][WEIGHT_COUNT_W-1:0] col_weight;
  logic   [ BLOCK_COUNT_W-1:0]                     block_count;

  assign entry = entry_t'(beat_data[16*entry_sub+:16]);

  // Entry n sits in image beat 4 + n / 4 and belongs to ordering beat n / 8
  assign entry_beat = BEAT_FIELD_W'((beat_pos - INDEX_W'(IMG_ORDER_FIRST)) >> 1);
  assign entry_live = entry_active && !entry.pad;
  assign entry_in_map = entry_live && (entry.row < ROW_W'(MB_MAX)) && (entry.col < COL_W'(NB_MAX));
  assign entry_range_bad = entry_live && ((entry.row >= mb) || (entry.col >= nb)
      || (Z_W'(entry.shift) >= z) || (entry_beat >= order_beats));
  assign entry_duplicate = entry_in_map && occupied[entry.row][entry.col];
  assign entry_weight = entry_in_map ? col_weight[entry.col] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      occupied    <= '0;
      col_weight  <= '0;
      block_count <= '0;
    end else if (entry_active) begin
      if (entry_in_map) begin
        occupied[entry.row][entry.col] <= 1'b1;
        if (entry_weight != '1) begin
          col_weight[entry.col] <= entry_weight + 1'b1;
        end
      end
      if (entry_live) begin
        block_count <= block_count + 1'b1;
      end
    end
  end

  // Block writes, registered. A column's seventh block fails COL_WEIGHT and is not written.
  logic               block_we;
  logic   [COL_W-1:0] block_col;
  logic   [      2:0] block_pos;
  block_t             block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_we  <= 1'b0;
      block_col <= '0;
      block_pos <= '0;
      block     <= '0;
    end else begin
      block_we  <= entry_in_map && (entry_weight < WEIGHT_COUNT_W'(COL_WEIGHT_MAX));
      block_col <= entry.col;
      block_pos <= entry_weight;
      block     <= '{valid: 1'b1, row: entry.row, shift: entry.shift};
    end
  end

  // Priors. Seven beats of a column wait here and the eighth completes the word.
  logic [PRIOR_BEATS_PER_COL-2:0][AXIS_W-1:0] prior_held;
  logic [                    7:0]             prior_offset;
  logic [                    2:0]             prior_sub;
  logic [              COL_W-1:0]             prior_col;
  logic [       PRIOR_WORD_W-1:0]             prior_word;

  assign prior_offset = 8'(beat_pos - INDEX_W'(IMG_PRIOR_FIRST));
  assign prior_sub = prior_offset[2:0];
  assign prior_col = COL_W'(prior_offset >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_held <= '0;
    end else if (in_prior && (prior_sub != 3'(PRIOR_BEATS_PER_COL - 1))) begin
      prior_held[prior_sub] <= beat_data;
    end
  end

  // Lanes at or above Z and columns at or above NB are written as zeros
  always_comb begin
    prior_word = {beat_data, prior_held};
    for (int j = 0; j < 64; j++) begin
      if ((j >= int'(LANES)) || !lane_used[j%LANES] || (prior_col >= nb)) begin
        prior_word[PRIOR_W*j+:PRIOR_W] = '0;
      end
    end
  end

  // Sticky check flags of one load
  logic fail_frame;
  logic fail_range;
  logic fail_duplicate;
  logic fail_weight;
  logic fail_crc;
  logic fail_count;

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      fail_frame     <= 1'b0;
      fail_range     <= 1'b0;
      fail_duplicate <= 1'b0;
      fail_weight    <= 1'b0;
      fail_crc       <= 1'b0;
    end else begin
      if (in_header) begin
        if (header.magic != IMAGE_MAGIC) fail_frame <= 1'b1;
        if (header_bad) fail_range <= 1'b1;
      end
      if (entry_range_bad) fail_range <= 1'b1;
      if (entry_duplicate) fail_duplicate <= 1'b1;
      if (entry_in_map && (entry_weight == WEIGHT_COUNT_W'(COL_WEIGHT_MAX))) fail_weight <= 1'b1;
      if (in_trailer) begin
        if (beat_data[63:32] != '0) fail_range <= 1'b1;
        if (beat_data[31:0] != ~crc_state) fail_crc <= 1'b1;
      end
      if (beat_valid && beat_last && (beat_pos != INDEX_W'(IMG_TRAILER))) fail_frame <= 1'b1;
    end
  end

  // Every entry has been counted by the time the code is formed
  assign fail_count = block_count != nnz;

  // The flags settle two cycles after the tlast beat is accepted, but the code is reported in
  // the eighth cycle after it, the finishing time every image gets.
  logic [FINISH_W-1:0] finish_count;
  logic [  CODE_W-1:0] code;

  always_ff @(posedge clk) begin
    if (!rst_n || !finishing) begin
      finish_count <= '0;
    end else begin
      finish_count <= finish_count + 1'b1;
    end
  end

  assign done = finishing && (finish_count == FINISH_W'(FINISH_CYCLES - 1));

  always_comb begin
    if (fail_frame) code = CODE_FRAME;
    else if (fail_range) code = CODE_RANGE;
    else if (fail_duplicate) code = CODE_DUPLICATE;
    else if (fail_count) code = CODE_COUNT;
    else if (fail_weight) code = CODE_COL_WEIGHT;
    else if (fail_crc) code = CODE_CRC;
    else code = CODE_OK;
  end

  // Table writes
  assign load.start = first_accept;
  assign load.bank = first_accept ? csr.load_bank : load_bank;
  assign load.slot = first_accept ? first_header.slot : load_slot;
  assign load.geom_we = in_header;
  assign load.geom = '{z: header.z, mb: header.mb, nb: header.nb};
  assign load.block_we = block_we;
  assign load.block_col = block_col;
  assign load.block_pos = block_pos;
  assign load.block = block;
  assign load.prior_we = in_prior && (prior_sub == 3'(PRIOR_BEATS_PER_COL - 1));
  assign load.prior_col = prior_col;
  assign load.prior_data = prior_word;
  assign load.done = done;
  assign load.code = code;

  // Load result and state for the registers
  assign csr.load_done = done;
  assign csr.load_code = code;
  assign csr.load_target_bank = load_bank;
  assign csr.load_target_slot = load_slot;
  assign csr.loading = in_load;

  // The slot comes from the stream at the first beat, the other fields from the registered beat
  logic unused_bits;
  assign unused_bits = ^{first_header, header.slot};

endmodule
