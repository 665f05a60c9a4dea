// Configuration stream loader. Every accepted beat is registered first and then checked,
// written to the tables of the inactive bank and folded into the CRC. The table checks set
// sticky flags while the image arrives, and after tlast the smallest failing code is formed and
// committed three cycles later, with s_cfg_tready held low meanwhile. The schedule descriptors
// are built from the staged ordering while the priors and strengths stream in.
module cbp_cfg_loader
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1,
    localparam int unsigned PRIOR_ADDR_W = 1 + WORD_W,
    localparam int unsigned STR_ADDR_W = 1 + LEG_W + WORD_W,
    localparam int unsigned SCHED_ADDR_W = 1 + BEAT_W
) (
    input logic clk,
    input logic rst_n,

    input  logic              s_cfg_tvalid,
    output logic              s_cfg_tready,
    input  logic [AXIS_W-1:0] s_cfg_tdata,
    input  logic              s_cfg_tlast,

    input logic hold_off,
    input logic active_bank,

    // Load progress
    output logic first_accept,
    output logic loading,
    output logic load_bank,
    output logic load_slot,
    output logic commit,
    output logic [3:0] commit_code,
    output cbp_code_t staged_code,
    output cbp_colmap_t staged_colmap,

    // Table writes into load_bank
    output logic                         prior_we,
    output logic      [      BANK_W-1:0] prior_col_bank,
    output logic      [PRIOR_ADDR_W-1:0] prior_addr,
    output logic      [ZMAX*PRIOR_W-1:0] prior_wdata,
    output logic                         str_we,
    output logic      [      BANK_W-1:0] str_col_bank,
    output logic      [  STR_ADDR_W-1:0] str_addr,
    output logic      [  ZMAX*STR_W-1:0] str_wdata,
    output logic                         sched_we,
    output logic      [SCHED_ADDR_W-1:0] sched_addr,
    output cbp_beat_t                    sched_wdata,
    output logic                         builder_busy
);

  localparam int unsigned IDX_W = 10;
  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned WEIGHT_BITS = 3;
  localparam int unsigned ENTRIES_PER_CFG_BEAT = AXIS_W / ENTRY_BITS;
  localparam int unsigned PRIOR_SUBS = IMG_LANES * PRIOR_W / AXIS_W;
  localparam int unsigned STR_SUBS = IMG_LANES * STR_W / AXIS_W;
  localparam logic [IDX_W-1:0] IDX_PAST = IDX_W'(IMG_BEATS);
  localparam logic [STR_W-1:0] STR_NEUTRAL = 4'd4;

  typedef enum logic [1:0] {
    L_IDLE   = 2'd0,
    L_RECV   = 2'd1,
    L_FINISH = 2'd2
  } state_e;

  state_e state;
  logic [1:0] finish_step;
  logic [IDX_W-1:0] beat_idx;
  logic accept;

  // Stream side
  assign s_cfg_tready = rst_n && !hold_off && (state != L_FINISH);
  assign accept = s_cfg_tvalid && s_cfg_tready;
  assign first_accept = accept && (state == L_IDLE);
  assign commit = (state == L_FINISH) && (finish_step == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= L_IDLE;
      finish_step <= '0;
      beat_idx    <= '0;
      loading     <= 1'b0;
      load_bank   <= 1'b0;
      load_slot   <= 1'b0;
    end else begin
      if (accept) begin
        if (first_accept) begin
          loading   <= 1'b1;
          load_bank <= !active_bank;
          load_slot <= s_cfg_tdata[16];
        end
        if (s_cfg_tlast) begin
          state       <= L_FINISH;
          finish_step <= '0;
        end else begin
          state <= L_RECV;
        end
        if (beat_idx != IDX_PAST) beat_idx <= beat_idx + 1'b1;
      end
      if (state == L_FINISH) begin
        finish_step <= finish_step + 1'b1;
        if (commit) begin
          state    <= L_IDLE;
          beat_idx <= '0;
          loading  <= 1'b0;
        end
      end
    end
  end

  // Registered beat
  logic              beat_valid;
  logic [AXIS_W-1:0] beat_data;
  logic [ IDX_W-1:0] beat_pos;
  logic              beat_last;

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
        beat_pos  <= beat_idx;
        beat_last <= s_cfg_tlast;
      end
    end
  end

  logic in_header;
  logic in_colmap;
  logic in_order;
  logic in_prior;
  logic in_strength;
  logic in_trailer;

  assign in_header = beat_valid && beat_pos == IDX_W'(IMG_HEADER);
  assign in_colmap = beat_valid && beat_pos >= IDX_W'(IMG_COLMAP) && beat_pos < IDX_W'(IMG_ORDER);
  assign in_order = beat_valid && beat_pos >= IDX_W'(IMG_ORDER) && beat_pos < IDX_W'(IMG_PRIOR);
  assign in_prior = beat_valid && beat_pos >= IDX_W'(IMG_PRIOR) && beat_pos < IDX_W'(IMG_STRENGTH);
  assign in_strength = beat_valid && beat_pos >= IDX_W'(IMG_STRENGTH) &&
      beat_pos < IDX_W'(IMG_TRAILER);
  assign in_trailer = beat_valid && beat_pos == IDX_W'(IMG_TRAILER);

  // CRC over beats 0 to 987
  logic [31:0] crc_state;

  cbp_crc32 u_crc32 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(first_accept),
      .enable(beat_valid && beat_pos < IDX_W'(IMG_TRAILER)),
      .data(beat_data),
      .crc(crc_state)
  );

  // Header
  logic [Z_W-1:0] hdr_z;
  logic [ROW_W-1:0] hdr_mb;
  logic [COL_W-1:0] hdr_nb;
  logic [NNZ_W-1:0] hdr_nnz;
  logic [BEAT_W-1:0] hdr_beats;
  logic [ZMAX-1:0] lane_used;
  logic header_range_bad;

  always_comb begin
    logic [Z_W-1:0] z;
    logic [ROW_W-1:0] mb;
    logic [COL_W-1:0] nb;
    logic [NNZ_W-1:0] nnz;
    logic [BEAT_W-1:0] beats;
    z = beat_data[23:17];
    mb = beat_data[27:24];
    nb = beat_data[32:28];
    nnz = beat_data[39:33];
    beats = beat_data[43:40];
    header_range_bad = z == '0 || z > Z_W'(ZMAX) || mb == '0 || mb > ROW_W'(MB_MAX) ||
        nb == '0 || nb > COL_W'(NB_MAX) || nnz == '0 || nnz > NNZ_W'(NNZ_MAX) ||
        beats == '0 || beats > BEAT_W'(BEATS_MAX) || beat_data[63:44] != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_z     <= '0;
      hdr_mb    <= '0;
      hdr_nb    <= '0;
      hdr_nnz   <= '0;
      hdr_beats <= '0;
      lane_used <= '0;
    end else if (in_header) begin
      hdr_z     <= beat_data[23:17];
      hdr_mb    <= beat_data[27:24];
      hdr_nb    <= beat_data[32:28];
      hdr_nnz   <= beat_data[39:33];
      hdr_beats <= beat_data[43:40];
      for (int j = 0; j < ZMAX; j++) begin
        lane_used[j] <= Z_W'(j) < beat_data[23:17];
      end
    end
  end

  // Column map
  localparam int unsigned PLACES = SLOTS * BANK_WORDS;

  cbp_place_t [NB_MAX-1:0] place;
  cbp_bw_col_t [SLOTS-1:0][BANK_WORDS-1:0] col_of;
  logic [PLACES-1:0] place_taken;
  logic map_range_bad;
  logic map_collision;
  logic [COL_W-1:0] map_col_base;

  assign map_col_base = COL_W'(beat_pos[1:0] - 2'd1) << 3;

  function automatic logic [4:0] place_index(input logic [BANK_W-1:0] bank,
                                             input logic [WORD_W-1:0] word);
    return 5'(bank) * 5'(BANK_WORDS) + 5'(word);
  endfunction

  // Every entry is checked against the places taken by earlier beats and by the earlier entries
  // of its own beat in parallel, so the check does not grow a chain across the beat.
  always_comb begin
    logic [ENTRIES_PER_BEAT-1:0]             live;
    logic [ENTRIES_PER_BEAT-1:0][BANK_W-1:0] bank;
    logic [ENTRIES_PER_BEAT-1:0][WORD_W-1:0] word;
    map_range_bad = 1'b0;
    map_collision = 1'b0;
    for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
      bank[k] = beat_data[8*k+:BANK_W];
      word[k] = beat_data[8*k+BANK_W+:WORD_W];
      live[k] = 1'b0;
      if (map_col_base + COL_W'(k) < hdr_nb) begin
        if (word[k] >= WORD_W'(BANK_WORDS)) begin
          map_range_bad = 1'b1;
        end else begin
          live[k] = 1'b1;
        end
      end
    end
    for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
      if (live[k] && place_taken[place_index(bank[k], word[k])]) map_collision = 1'b1;
      for (int m = 0; m < k; m++) begin
        if (live[k] && live[m] && bank[m] == bank[k] && word[m] == word[k]) map_collision = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      place       <= '0;
      col_of      <= '0;
      place_taken <= '0;
    end else if (in_colmap) begin
      for (int k = 0; k < ENTRIES_PER_BEAT; k++) begin
        if (map_col_base + COL_W'(k) < hdr_nb) begin
          place[map_col_base+COL_W'(k)] <= {beat_data[8*k+:BANK_W], beat_data[8*k+BANK_W+:WORD_W]};
          if (beat_data[8*k+BANK_W+:WORD_W] < WORD_W'(BANK_WORDS)) begin
            place_taken[place_index(beat_data[8*k+:BANK_W], beat_data[8*k+BANK_W+:WORD_W])] <= 1'b1;
            col_of[beat_data[8*k+:BANK_W]][beat_data[8*k+BANK_W+:WORD_W]] <= {
              1'b1, map_col_base + COL_W'(k)
            };
          end
        end
      end
    end
  end

  // Ordering
  logic [NNZ_MAX-1:0][ENTRY_BITS-1:0] entries;
  logic [NB_MAX-1:0][WEIGHT_BITS-1:0] col_total;
  logic [MB_MAX-1:0][NB_MAX-1:0] block_seen;
  logic [(1<<ROW_W)-1:0] beat_rows;
  logic [SLOTS-1:0][1:0] beat_bank_count;
  logic [NNZ_W-1:0] block_count;
  logic [MB_MAX-1:0] row_used;
  logic [NB_MAX-1:0] col_used;

  logic [4:0] order_group;
  logic [BEAT_W-1:0] order_beat;
  logic order_range_bad;
  logic order_duplicate;
  logic order_weight_bad;
  logic order_rows_bad;
  logic order_bank_bad;
  logic [NB_MAX-1:0][WEIGHT_BITS-1:0] col_total_next;
  logic [MB_MAX-1:0][NB_MAX-1:0] block_seen_next;
  logic [(1<<ROW_W)-1:0] beat_rows_next;
  logic [SLOTS-1:0][1:0] beat_bank_count_next;
  logic [NNZ_W-1:0] block_count_next;
  logic [MB_MAX-1:0] row_used_next;
  logic [NB_MAX-1:0] col_used_next;

  assign order_group = beat_pos[4:0] - 5'(IMG_ORDER);
  assign order_beat  = BEAT_W'(order_group[4:1]);

  function automatic logic [BANK_W-1:0] bank_of(input cbp_place_t [NB_MAX-1:0] map,
                                                input logic [COL_W-1:0] col);
    return (col < COL_W'(NB_MAX)) ? map[col].bank : '0;
  endfunction

  // The entries of one beat are checked in parallel. A bank or column count takes all of its
  // entries of the beat in one add, and a count that passes its limit within the beat is caught
  // from the sum, which flags the same beats as counting the entries one by one.
  always_comb begin
    logic [ENTRIES_PER_CFG_BEAT-1:0]              live;
    logic [ENTRIES_PER_CFG_BEAT-1:0]              in_range;
    logic [ENTRIES_PER_CFG_BEAT-1:0][  ROW_W-1:0] row;
    logic [ENTRIES_PER_CFG_BEAT-1:0][  COL_W-1:0] col;
    logic [ENTRIES_PER_CFG_BEAT-1:0][SHIFT_W-1:0] shift;
    logic [ENTRIES_PER_CFG_BEAT-1:0][ BANK_W-1:0] bank;
    logic [ENTRIES_PER_CFG_BEAT-1:0]              match;
    logic [               SLOTS-1:0][        1:0] bank_base;
    logic [                     2:0]              bank_sum;
    logic [           WEIGHT_BITS:0]              col_sum;
    block_seen_next = block_seen;
    beat_rows_next = order_group[0] ? beat_rows : '0;
    bank_base = order_group[0] ? beat_bank_count : '0;
    row_used_next = row_used;
    col_used_next = col_used;
    order_range_bad = 1'b0;
    order_duplicate = 1'b0;
    order_weight_bad = 1'b0;
    order_bank_bad = 1'b0;

    // Entry fields
    for (int i = 0; i < ENTRIES_PER_CFG_BEAT; i++) begin
      live[i] = !beat_data[ENTRY_BITS*i+15];
      row[i] = beat_data[ENTRY_BITS*i+11+:ROW_W];
      col[i] = beat_data[ENTRY_BITS*i+6+:COL_W];
      shift[i] = beat_data[ENTRY_BITS*i+:SHIFT_W];
      bank[i] = bank_of(place, col[i]);
      in_range[i] = live[i] && row[i] < ROW_W'(MB_MAX) && col[i] < COL_W'(NB_MAX);
      if (live[i]) begin
        if (row[i] >= hdr_mb || col[i] >= hdr_nb || Z_W'(shift[i]) >= hdr_z ||
            order_beat >= hdr_beats) begin
          order_range_bad = 1'b1;
        end
        beat_rows_next[row[i]] = 1'b1;
      end
      if (in_range[i]) begin
        block_seen_next[row[i]][col[i]] = 1'b1;
        row_used_next[row[i]] = 1'b1;
        col_used_next[col[i]] = 1'b1;
      end
    end
    block_count_next = block_count + NNZ_W'($countones(live));

    // Duplicates, against earlier beats and earlier entries of this beat
    for (int i = 0; i < ENTRIES_PER_CFG_BEAT; i++) begin
      if (in_range[i] && block_seen[row[i]][col[i]]) order_duplicate = 1'b1;
      for (int m = 0; m < i; m++) begin
        if (in_range[i] && in_range[m] && row[m] == row[i] && col[m] == col[i]) begin
          order_duplicate = 1'b1;
        end
      end
    end

    // Blocks per bank in this ordering beat, the third one fails
    for (int b = 0; b < SLOTS; b++) begin
      for (int i = 0; i < ENTRIES_PER_CFG_BEAT; i++) begin
        match[i] = live[i] && bank[i] == BANK_W'(b);
      end
      bank_sum = 3'(bank_base[b]) + 3'($countones(match));
      if (bank_base[b] != 2'd3 && bank_sum >= 3'd3) order_bank_bad = 1'b1;
      beat_bank_count_next[b] = (bank_sum >= 3'd3) ? 2'd3 : bank_sum[1:0];
    end

    // Blocks per column, the seventh one fails
    for (int c = 0; c < NB_MAX; c++) begin
      for (int i = 0; i < ENTRIES_PER_CFG_BEAT; i++) begin
        match[i] = in_range[i] && col[i] == COL_W'(c);
      end
      col_sum = (WEIGHT_BITS + 1)'(col_total[c]) + (WEIGHT_BITS + 1)'($countones(match));
      if (col_total[c] != '1 && col_sum > (WEIGHT_BITS + 1)'(COL_WEIGHT_MAX)) begin
        order_weight_bad = 1'b1;
      end
      col_total_next[c] = col_sum[WEIGHT_BITS] ? '1 : col_sum[WEIGHT_BITS-1:0];
    end

    order_rows_bad = $countones(beat_rows_next) > 2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      entries         <= '0;
      col_total       <= '0;
      block_seen      <= '0;
      beat_rows       <= '0;
      beat_bank_count <= '0;
      block_count     <= '0;
      row_used        <= '0;
      col_used        <= '0;
    end else if (in_order) begin
      for (int i = 0; i < ENTRIES_PER_CFG_BEAT; i++) begin
        entries[ENTRIES_PER_CFG_BEAT*order_group+i] <= beat_data[ENTRY_BITS*i+:ENTRY_BITS];
      end
      col_total       <= col_total_next;
      block_seen      <= block_seen_next;
      beat_rows       <= beat_rows_next;
      beat_bank_count <= beat_bank_count_next;
      block_count     <= block_count_next;
      row_used        <= row_used_next;
      col_used        <= col_used_next;
    end
  end

  // Priors, one column word per eight beats
  // verilator lint_off UNUSEDSIGNAL
  // A build with fewer lanes reads the 64-lane image and keeps only its own low lanes.
  logic [PRIOR_SUBS-1:0][AXIS_W-1:0] prior_buf;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] prior_offset;
  logic [COL_W-1:0] prior_col;
  logic prior_ready;
  logic [COL_W-1:0] prior_ready_col;

  assign prior_offset = 8'(beat_pos - IDX_W'(IMG_PRIOR));
  assign prior_col = COL_W'(prior_offset >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_buf       <= '0;
      prior_ready     <= 1'b0;
      prior_ready_col <= '0;
    end else begin
      prior_ready <= in_prior && prior_offset[2:0] == 3'(PRIOR_SUBS - 1);
      if (in_prior) begin
        prior_buf[prior_offset[2:0]] <= beat_data;
        prior_ready_col <= prior_col;
      end
    end
  end

  always_comb begin
    prior_we = prior_ready && prior_ready_col < hdr_nb;
    prior_col_bank = place[prior_ready_col].bank;
    prior_addr = {load_slot, place[prior_ready_col].word};
    prior_wdata = (ZMAX * PRIOR_W)'(prior_buf);
    for (int j = 0; j < ZMAX; j++) begin
      if (!lane_used[j]) prior_wdata[PRIOR_W*j+:PRIOR_W] = '0;
    end
  end

  // Strengths, one column word of one leg per four beats
  // verilator lint_off UNUSEDSIGNAL
  // Only the low lanes are kept in a reduced build, as for the priors.
  logic [STR_SUBS-1:0][AXIS_W-1:0] str_buf;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] str_sub;
  logic [COL_W-1:0] str_col;
  logic [LEG_W-1:0] str_leg;
  logic str_ready;
  logic [COL_W-1:0] str_ready_col;
  logic [LEG_W-1:0] str_ready_leg;

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      str_buf       <= '0;
      str_sub       <= '0;
      str_col       <= '0;
      str_leg       <= '0;
      str_ready     <= 1'b0;
      str_ready_col <= '0;
      str_ready_leg <= '0;
    end else begin
      str_ready <= in_strength && str_sub == 2'(STR_SUBS - 1);
      if (in_strength) begin
        str_buf[str_sub] <= beat_data;
        str_sub <= str_sub + 1'b1;
        str_ready_col <= str_col;
        str_ready_leg <= str_leg;
        if (str_sub == 2'(STR_SUBS - 1)) begin
          if (str_col == COL_W'(NB_MAX - 1)) begin
            str_col <= '0;
            str_leg <= str_leg + 1'b1;
          end else begin
            str_col <= str_col + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    str_we = RELAY && str_ready && str_ready_col < hdr_nb;
    str_col_bank = place[str_ready_col].bank;
    str_addr = {load_slot, str_ready_leg, place[str_ready_col].word};
    str_wdata = (ZMAX * STR_W)'(str_buf);
    for (int j = 0; j < ZMAX; j++) begin
      if (!lane_used[j]) str_wdata[STR_W*j+:STR_W] = STR_NEUTRAL;
    end
  end

  // Check flags, sticky over one load
  logic fail_frame;
  logic fail_range;
  logic fail_colmap;
  logic fail_duplicate;
  logic fail_count;
  logic fail_weight;
  logic fail_rows;
  logic fail_bank;
  logic fail_crc;
  logic builder_start;

  always_ff @(posedge clk) begin
    if (!rst_n || first_accept) begin
      fail_frame     <= 1'b0;
      fail_range     <= 1'b0;
      fail_colmap    <= 1'b0;
      fail_duplicate <= 1'b0;
      fail_count     <= 1'b0;
      fail_weight    <= 1'b0;
      fail_rows      <= 1'b0;
      fail_bank      <= 1'b0;
      fail_crc       <= 1'b0;
      builder_start  <= 1'b0;
    end else begin
      builder_start <= in_order && beat_pos == IDX_W'(IMG_PRIOR - 1);
      if (in_header) begin
        if (beat_data[15:0] != IMAGE_MAGIC) fail_frame <= 1'b1;
        if (header_range_bad) fail_range <= 1'b1;
      end
      if (in_colmap) begin
        if (map_range_bad) fail_range <= 1'b1;
        if (map_collision) fail_colmap <= 1'b1;
      end
      if (in_order) begin
        if (order_range_bad) fail_range <= 1'b1;
        if (order_duplicate) fail_duplicate <= 1'b1;
        if (order_weight_bad) fail_weight <= 1'b1;
        if (order_rows_bad) fail_rows <= 1'b1;
        if (order_bank_bad) fail_bank <= 1'b1;
        if (beat_pos == IDX_W'(IMG_PRIOR - 1) && block_count_next != hdr_nnz) fail_count <= 1'b1;
      end
      if (in_trailer) begin
        if (beat_data[63:32] != '0) fail_range <= 1'b1;
        if (beat_data[31:0] != ~crc_state) fail_crc <= 1'b1;
      end
      if (beat_valid && beat_last && beat_pos != IDX_W'(IMG_TRAILER)) fail_frame <= 1'b1;
    end
  end

  // Smallest failing code, formed one cycle before the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_code <= 4'(TBL_EMPTY);
    end else if (state == L_FINISH && finish_step == 2'd1) begin
      if (fail_frame) commit_code <= 4'(TBL_FRAME);
      else if (fail_range) commit_code <= 4'(TBL_RANGE);
      else if (fail_colmap) commit_code <= 4'(TBL_COLMAP);
      else if (fail_duplicate) commit_code <= 4'(TBL_DUPLICATE);
      else if (fail_count) commit_code <= 4'(TBL_COUNT);
      else if (fail_weight) commit_code <= 4'(TBL_COL_WEIGHT);
      else if (fail_rows) commit_code <= 4'(TBL_ORDER_ROWS);
      else if (fail_bank) commit_code <= 4'(TBL_ORDER_BANK);
      else if (fail_crc) commit_code <= 4'(TBL_CRC);
      else commit_code <= 4'(TBL_OK);
    end
  end

  always_comb begin
    staged_code = '0;
    staged_code.z = hdr_z;
    staged_code.mb = hdr_mb;
    staged_code.nb = hdr_nb;
    staged_code.nnz = hdr_nnz;
    staged_code.beats = hdr_beats;
    staged_code.row_used = row_used;
    staged_code.col_used = col_used;
    staged_colmap.place = place;
    staged_colmap.col_of = col_of;
  end

  // Schedule descriptors
  logic [BEAT_W-1:0] sched_beat;

  cbp_sched_builder u_sched_builder (
      .clk(clk),
      .rst_n(rst_n),
      .start(builder_start),
      .clear(commit),
      .entries(entries),
      .place(place),
      .col_total(col_total),
      .busy(builder_busy),
      .wr_en(sched_we),
      .wr_beat(sched_beat),
      .wr_data(sched_wdata)
  );

  assign sched_addr = {load_slot, sched_beat};

endmodule
