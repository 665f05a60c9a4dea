// Turns the staged ordering of a table image into one schedule descriptor per ordering beat.
// A first sweep over the beats records where every block row is first and last issued, and a
// second sweep numbers the blocks of each column in issue order and writes the descriptors.
// Each beat takes two cycles per sweep (decode, then apply), about 50 cycles in all.
module cbp_sched_builder
  import cbp_pkg::*;
#(
    localparam int unsigned WEIGHT_BITS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                                          start,
    input logic                                          clear,
    input cbp_img_entry_t [NNZ_MAX-1:0]                  entries,
    input cbp_place_t     [ NB_MAX-1:0]                  place,
    input logic           [ NB_MAX-1:0][WEIGHT_BITS-1:0] col_total,

    output logic                   busy,
    output logic                   wr_en,
    output logic      [BEAT_W-1:0] wr_beat,
    output cbp_beat_t              wr_data
);

  localparam int unsigned E = ENTRIES_PER_BEAT;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned POS_W = BEAT_W + 1;

  typedef enum logic [1:0] {
    B_IDLE = 2'd0,
    B_SCAN = 2'd1,
    B_EMIT = 2'd2
  } state_e;

  state_e                           state;
  logic   [BEAT_W-1:0]              beat;
  logic                             apply;

  // Decode of one ordering beat
  logic   [     E-1:0]              dec_pad;
  logic   [     E-1:0][  ROW_W-1:0] dec_row;
  logic   [     E-1:0][  COL_W-1:0] dec_col;
  logic   [     E-1:0][SHIFT_W-1:0] dec_shift;
  logic   [     E-1:0][ BANK_W-1:0] dec_bank;
  logic   [     E-1:0][ WORD_W-1:0] dec_word;
  logic   [     E-1:0]              dec_cycle;
  logic   [     E-1:0]              dec_repeat;
  logic   [     E-1:0]              dec_tag;
  logic   [       1:0][  ROW_W-1:0] dec_rows;
  logic   [       1:0]              dec_row_valid;

  logic   [     E-1:0]              q_pad;
  logic   [     E-1:0][  COL_W-1:0] q_col;
  logic   [     E-1:0][SHIFT_W-1:0] q_shift;
  logic   [     E-1:0][ BANK_W-1:0] q_bank;
  logic   [     E-1:0][ WORD_W-1:0] q_word;
  logic   [     E-1:0]              q_cycle;
  logic   [     E-1:0]              q_repeat;
  logic   [     E-1:0]              q_tag;
  logic   [       1:0][  ROW_W-1:0] q_rows;
  logic   [       1:0]              q_row_valid;

  function automatic cbp_place_t place_of(input logic [COL_W-1:0] col);
    return (col < COL_W'(NB_MAX)) ? place[col] : '0;
  endfunction

  function automatic logic [WEIGHT_BITS-1:0] total_of(input logic [COL_W-1:0] col);
    return (col < COL_W'(NB_MAX)) ? col_total[col] : '0;
  endfunction

  always_comb begin
    cbp_img_entry_t entry;
    logic first_found;
    logic second_found;
    for (int k = 0; k < E; k++) begin
      entry = entries[E*beat+k];
      dec_pad[k] = entry.pad;
      dec_row[k] = entry.row;
      dec_col[k] = entry.col;
      dec_shift[k] = entry.shift;
      dec_bank[k] = place_of(entry.col).bank;
      dec_word[k] = place_of(entry.col).word;
    end

    // The second entry of a bank goes to the second cycle
    for (int k = 0; k < E; k++) begin
      dec_cycle[k]  = 1'b0;
      dec_repeat[k] = 1'b0;
      for (int m = 0; m < k; m++) begin
        if (!dec_pad[m] && !dec_pad[k] && dec_bank[m] == dec_bank[k]) dec_cycle[k] = 1'b1;
        if (!dec_pad[m] && !dec_pad[k] && dec_col[m] == dec_col[k]) dec_repeat[k] = 1'b1;
      end
    end

    // Rows of the beat in entry order
    dec_rows = '0;
    dec_row_valid = '0;
    first_found = 1'b0;
    second_found = 1'b0;
    for (int k = 0; k < E; k++) begin
      if (!dec_pad[k]) begin
        if (!first_found) begin
          dec_rows[0] = dec_row[k];
          first_found = 1'b1;
        end else if (!second_found && dec_row[k] != dec_rows[0]) begin
          dec_rows[1]  = dec_row[k];
          second_found = 1'b1;
        end
      end
    end
    dec_row_valid = {second_found, first_found};
    for (int k = 0; k < E; k++) begin
      dec_tag[k] = dec_row[k] != dec_rows[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_pad       <= '1;
      q_col       <= '0;
      q_shift     <= '0;
      q_bank      <= '0;
      q_word      <= '0;
      q_cycle     <= '0;
      q_repeat    <= '0;
      q_tag       <= '0;
      q_rows      <= '0;
      q_row_valid <= '0;
    end else if (state != B_IDLE && !apply) begin
      q_pad       <= dec_pad;
      q_col       <= dec_col;
      q_shift     <= dec_shift;
      q_bank      <= dec_bank;
      q_word      <= dec_word;
      q_cycle     <= dec_cycle;
      q_repeat    <= dec_repeat;
      q_tag       <= dec_tag;
      q_rows      <= dec_rows;
      q_row_valid <= dec_row_valid;
    end
  end

  // Cycles used by each row of the beat, [cycle][tag]
  logic [1:0][1:0] occupied;

  always_comb begin
    occupied = '0;
    for (int k = 0; k < E; k++) begin
      if (!q_pad[k]) occupied[q_cycle[k]][q_tag[k]] = 1'b1;
    end
  end

  // First and last issue position of every row, {beat, cycle}
  logic [ROWS-1:0]            row_seen;
  logic [ROWS-1:0][POS_W-1:0] first_pos;
  logic [ROWS-1:0][POS_W-1:0] last_pos;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_seen  <= '0;
      first_pos <= '0;
      last_pos  <= '0;
    end else if (start || clear) begin
      row_seen <= '0;
    end else if (state == B_SCAN && apply) begin
      for (int t = 0; t < 2; t++) begin
        if (q_row_valid[t]) begin
          if (!row_seen[q_rows[t]]) begin
            row_seen[q_rows[t]]  <= 1'b1;
            first_pos[q_rows[t]] <= {beat, !occupied[0][t]};
          end
          last_pos[q_rows[t]] <= {beat, occupied[1][t]};
        end
      end
    end
  end

  // Blocks of each column issued so far
  logic      [NB_MAX-1:0][WEIGHT_BITS-1:0] issued;
  logic      [NB_MAX-1:0][WEIGHT_BITS-1:0] issued_next;
  cbp_beat_t                               descriptor;

  // Each column adds its own count of the beat, so no increment waits for another
  always_comb begin
    for (int c = 0; c < NB_MAX; c++) begin
      logic [E-1:0] match;
      for (int k = 0; k < E; k++) begin
        match[k] = !q_pad[k] && q_col[k] == COL_W'(c);
      end
      issued_next[c] = issued[c] + WEIGHT_BITS'($countones(match));
    end
  end

  always_comb begin
    logic [WEIGHT_BITS-1:0] index;
    index = '0;
    descriptor = '0;
    descriptor.row = q_rows;
    descriptor.row_valid = q_row_valid;
    for (int k = 0; k < E; k++) begin
      if (!q_pad[k]) begin
        index = (q_col[k] < COL_W'(NB_MAX) ? issued[q_col[k]] : '0) + WEIGHT_BITS'(q_repeat[k]);
        descriptor.two_cycles = descriptor.two_cycles | q_cycle[k];
        descriptor.entry[q_cycle[k]][q_bank[k]].valid = 1'b1;
        descriptor.entry[q_cycle[k]][q_bank[k]].tag = q_tag[k];
        descriptor.entry[q_cycle[k]][q_bank[k]].col = q_col[k];
        descriptor.entry[q_cycle[k]][q_bank[k]].word = q_word[k];
        descriptor.entry[q_cycle[k]][q_bank[k]].shift = q_shift[k];
        descriptor.entry[q_cycle[k]][q_bank[k]].addr =
            ADDR_W'(q_word[k]) * ADDR_W'(COL_WEIGHT_MAX) + ADDR_W'(index);
        descriptor.entry[q_cycle[k]][q_bank[k]].col_last = (index + 1'b1) == total_of(q_col[k]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 2; t++) begin
        descriptor.first[c][t] = occupied[c][t] && first_pos[q_rows[t]] == {beat, 1'(c)};
        descriptor.last[c][t]  = occupied[c][t] && last_pos[q_rows[t]] == {beat, 1'(c)};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else if (start || clear || state == B_SCAN) begin
      issued <= '0;
    end else if (state == B_EMIT && apply) begin
      issued <= issued_next;
    end
  end

  // Sweep control
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= B_IDLE;
      beat  <= '0;
      apply <= 1'b0;
    end else if (start) begin
      state <= B_SCAN;
      beat  <= '0;
      apply <= 1'b0;
    end else if (state != B_IDLE) begin
      apply <= !apply;
      if (apply) begin
        if (beat == BEAT_W'(BEATS_MAX - 1)) begin
          beat  <= '0;
          state <= (state == B_SCAN) ? B_EMIT : B_IDLE;
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_en   <= 1'b0;
      wr_beat <= '0;
      wr_data <= '0;
    end else begin
      wr_en <= state == B_EMIT && apply;
      if (state == B_EMIT && apply) begin
        wr_beat <= beat;
        wr_data <= descriptor;
      end
    end
  end

  assign busy = (state != B_IDLE) || wr_en;

endmodule
