// Configuration stream loader. Every accepted beat is registered first and then checked,
// written to the tables of the inactive bank and folded into the CRC. The table checks set
// sticky flags while the image arrives, and after tlast the smallest failing code is formed and
// committed three cycles later, with s_cfg_tready held low meanwhile. The schedule descriptors
// are built from the staged ordering while the priors and strengths stream in.
module cbp_cfg_loader
  import cbp_pkg::*;
#(
    parameter bit RELAY = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic              s_cfg_tvalid,
    output logic              s_cfg_tready,
    input  logic [AXIS_W-1:0] s_cfg_tdata,
    input  logic              s_cfg_tlast,

    // Bank manager
    cbp_load_if.ldr load
);

  logic hold_off;
  logic active_bank;

  // Load progress
  logic first_accept;
  logic loading;
  logic load_bank;
  logic load_slot;
  logic commit;
  logic [3:0] commit_code;
  cbp_code_t staged_code;
  cbp_colmap_t staged_colmap;

  // Table writes
  logic prior_we;
  logic [BANK_W-1:0] prior_col_bank;
  logic [TBL_PRIOR_ADDR_W-1:0] prior_addr;
  logic [ZMAX*PRIOR_W-1:0] prior_wdata;
  logic str_we;
  logic [BANK_W-1:0] str_col_bank;
  logic [TBL_STR_ADDR_W-1:0] str_addr;
  logic [ZMAX*STR_W-1:0] str_wdata;
  logic sched_we;
  logic [TBL_SCHED_ADDR_W-1:0] sched_addr;
  cbp_beat_t sched_wdata;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic builder_busy;
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned IDX_W = 10;
  localparam int unsigned WEIGHT_BITS = 3;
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
  // The slot is taken from the header on the stream, every other field from the registered beat
  // verilator lint_off UNUSEDSIGNAL
  cbp_img_header_t first_header;
  // verilator lint_on UNUSEDSIGNAL

  // Stream side
  assign s_cfg_tready = rst_n && !hold_off && (state != L_FINISH);
  assign accept = s_cfg_tvalid && s_cfg_tready;
  assign first_accept = accept && (state == L_IDLE);
  assign commit = (state == L_FINISH) && (finish_step == 2'd2);
  assign first_header = s_cfg_tdata;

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
          load_slot <= first_header.slot;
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
  // verilator lint_off UNUSEDSIGNAL
  cbp_img_header_t header;
  // verilator lint_on UNUSEDSIGNAL
  logic [Z_W-1:0] hdr_z;
  logic [ROW_W-1:0] hdr_mb;
  logic [COL_W-1:0] hdr_nb;
  logic [NNZ_W-1:0] hdr_nnz;
  logic [BEAT_W-1:0] hdr_beats;
  logic [ZMAX-1:0] lane_used;
  logic header_range_bad;

  assign header = beat_data;
  assign header_range_bad = header.z == '0 || header.z > Z_W'(ZMAX) ||
      header.mb == '0 || header.mb > ROW_W'(MB_MAX) ||
      header.nb == '0 || header.nb > COL_W'(NB_MAX) ||
      header.nnz == '0 || header.nnz > NNZ_W'(NNZ_MAX) ||
      header.beats == '0 || header.beats > BEAT_W'(BEATS_MAX) || header.reserved != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_z     <= '0;
      hdr_mb    <= '0;
      hdr_nb    <= '0;
      hdr_nnz   <= '0;
      hdr_beats <= '0;
      lane_used <= '0;
    end else if (in_header) begin
      hdr_z     <= header.z;
      hdr_mb    <= header.mb;
      hdr_nb    <= header.nb;
      hdr_nnz   <= header.nnz;
      hdr_beats <= header.beats;
      for (int j = 0; j < ZMAX; j++) begin
        lane_used[j] <= Z_W'(j) < header.z;
      end
    end
  end

  // Column map
  localparam int unsigned PLACES = SLOTS * BANK_WORDS;

  cbp_img_place_t [IMG_PLACES_PER_BEAT-1:0] map_entry;
  cbp_place_t [NB_MAX-1:0] place;
  cbp_bw_col_t [SLOTS-1:0][BANK_WORDS-1:0] col_of;
  logic [PLACES-1:0] place_taken;
  logic map_range_bad;
  logic map_collision;
  logic [COL_W-1:0] map_col_base;

  assign map_col_base = COL_W'(beat_pos[1:0] - 2'd1) << 3;
  assign map_entry = beat_data;

  function automatic logic [4:0] place_index(input logic [BANK_W-1:0] bank,
                                             input logic [WORD_W-1:0] word);
    return 5'(bank) * 5'(BANK_WORDS) + 5'(word);
  endfunction

  // Every entry is checked against the places taken by earlier beats and by the earlier entries
  // of its own beat in parallel, so the check does not grow a chain across the beat.
  always_comb begin
    logic [IMG_PLACES_PER_BEAT-1:0]             live;
    logic [IMG_PLACES_PER_BEAT-1:0][BANK_W-1:0] bank;
    logic [IMG_PLACES_PER_BEAT-1:0][WORD_W-1:0] word;
    map_range_bad = 1'b0;
    map_collision = 1'b0;
    for (int k = 0; k < IMG_PLACES_PER_BEAT; k++) begin
      bank[k] = map_entry[k].bank;
      word[k] = map_entry[k].word;
      live[k] = 1'b0;
      if (map_col_base + COL_W'(k) < hdr_nb) begin
        if (word[k] >= WORD_W'(BANK_WORDS)) begin
          map_range_bad = 1'b1;
        end else begin
          live[k] = 1'b1;
        end
      end
    end
    for (int k = 0; k < IMG_PLACES_PER_BEAT; k++) begin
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
      for (int k = 0; k < IMG_PLACES_PER_BEAT; k++) begin
        if (map_col_base + COL_W'(k) < hdr_nb) begin
          place[map_col_base+COL_W'(k)].bank <= map_entry[k].bank;
          place[map_col_base+COL_W'(k)].word <= map_entry[k].word;
          if (map_entry[k].word < WORD_W'(BANK_WORDS)) begin
            place_taken[place_index(map_entry[k].bank, map_entry[k].word)] <= 1'b1;
            col_of[map_entry[k].bank][map_entry[k].word].valid <= 1'b1;
            col_of[map_entry[k].bank][map_entry[k].word].col <= map_col_base + COL_W'(k);
          end
        end
      end
    end
  end

  // Ordering
  cbp_img_entry_t [IMG_ENTRIES_PER_BEAT-1:0] order_entry;
  cbp_img_entry_t [NNZ_MAX-1:0] entries;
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
  assign order_entry = beat_data;

  function automatic logic [BANK_W-1:0] bank_of(input cbp_place_t [NB_MAX-1:0] map,
                                                input logic [COL_W-1:0] col);
    return (col < COL_W'(NB_MAX)) ? map[col].bank : '0;
  endfunction

  // The entries of one beat are checked in parallel. A bank or column count takes all of its
  // entries of the beat in one add, and a count that passes its limit within the beat is caught
  // from the sum, which flags the same beats as counting the entries one by one.
  always_comb begin
    logic [IMG_ENTRIES_PER_BEAT-1:0]              live;
    logic [IMG_ENTRIES_PER_BEAT-1:0]              in_range;
    logic [IMG_ENTRIES_PER_BEAT-1:0][  ROW_W-1:0] row;
    logic [IMG_ENTRIES_PER_BEAT-1:0][  COL_W-1:0] col;
    logic [IMG_ENTRIES_PER_BEAT-1:0][SHIFT_W-1:0] shift;
    logic [IMG_ENTRIES_PER_BEAT-1:0][ BANK_W-1:0] bank;
    logic [IMG_ENTRIES_PER_BEAT-1:0]              match;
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
    for (int i = 0; i < IMG_ENTRIES_PER_BEAT; i++) begin
      live[i] = !order_entry[i].pad;
      row[i] = order_entry[i].row;
      col[i] = order_entry[i].col;
      shift[i] = order_entry[i].shift;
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
    for (int i = 0; i < IMG_ENTRIES_PER_BEAT; i++) begin
      if (in_range[i] && block_seen[row[i]][col[i]]) order_duplicate = 1'b1;
      for (int m = 0; m < i; m++) begin
        if (in_range[i] && in_range[m] && row[m] == row[i] && col[m] == col[i]) begin
          order_duplicate = 1'b1;
        end
      end
    end

    // Blocks per bank in this ordering beat, the third one fails
    for (int b = 0; b < SLOTS; b++) begin
      for (int i = 0; i < IMG_ENTRIES_PER_BEAT; i++) begin
        match[i] = live[i] && bank[i] == BANK_W'(b);
      end
      bank_sum = 3'(bank_base[b]) + 3'($countones(match));
      if (bank_base[b] != 2'd3 && bank_sum >= 3'd3) order_bank_bad = 1'b1;
      beat_bank_count_next[b] = (bank_sum >= 3'd3) ? 2'd3 : bank_sum[1:0];
    end

    // Blocks per column, the seventh one fails
    for (int c = 0; c < NB_MAX; c++) begin
      for (int i = 0; i < IMG_ENTRIES_PER_BEAT; i++) begin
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
      for (int i = 0; i < IMG_ENTRIES_PER_BEAT; i++) begin
        entries[IMG_ENTRIES_PER_BEAT*order_group+i] <= order_entry[i];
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
    prior_addr = {load_bank, load_slot, place[prior_ready_col].word};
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
    str_addr = {load_bank, load_slot, str_ready_leg, place[str_ready_col].word};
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
  cbp_img_trailer_t trailer;

  assign trailer = beat_data;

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
        if (header.magic != IMAGE_MAGIC) fail_frame <= 1'b1;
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
        if (trailer.reserved != '0) fail_range <= 1'b1;
        if (trailer.crc != ~crc_state) fail_crc <= 1'b1;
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

  assign sched_addr = {load_bank, load_slot, sched_beat};

  // Bank manager side
  assign hold_off = load.hold_off;
  assign active_bank = load.active_bank;
  assign load.first_accept = first_accept;
  assign load.first_slot = first_header.slot;
  assign load.loading = loading;
  assign load.load_bank = load_bank;
  assign load.load_slot = load_slot;
  assign load.commit = commit;
  assign load.commit_code = commit_code;
  assign load.staged_code = staged_code;
  assign load.staged_colmap = staged_colmap;
  assign load.prior_we = prior_we;
  assign load.prior_col_bank = prior_col_bank;
  assign load.prior_addr = prior_addr;
  assign load.prior_wdata = prior_wdata;
  assign load.str_we = str_we;
  assign load.str_col_bank = str_col_bank;
  assign load.str_addr = str_addr;
  assign load.str_wdata = str_wdata;
  assign load.sched_we = sched_we;
  assign load.sched_addr = sched_addr;
  assign load.sched_wdata = sched_wdata;

endmodule
