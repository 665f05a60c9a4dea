// Posterior export buffer and stream.
// The selector writes one word of all eight column banks per cycle and then commits the column
// map, sequence number and NB. We then walk the columns in natural order through the map and
// send each 576-bit column word as nine 64-bit beats from a registered output word, reading one
// beat ahead so that the next beat is ready in the cycle the current one is accepted.
module cbp_export_buf
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  m_post_tvalid,
    input  logic                  m_post_tready,
    output logic [    AXIS_W-1:0] m_post_tdata,
    output logic                  m_post_tlast,
    output logic [EXP_USER_W-1:0] m_post_tuser,

    cbp_export_if.egr exp
);

  localparam int unsigned COL_BITS = ZMAX * POST_W;
  localparam int unsigned STREAM_COL_BITS = EXP_BEATS_PER_COL * AXIS_W;
  localparam int unsigned PIECE_W = $clog2(EXP_BEATS_PER_COL);
  localparam logic [PIECE_W-1:0] PIECE_LAST = PIECE_W'(EXP_BEATS_PER_COL - 1);
  localparam logic [COL_W-1:0] COL_LAST = COL_W'(NB_MAX - 1);

  // Stream state
  logic                                 send_q;
  logic                                 last_q;
  logic                                 free_q;
  logic       [ AXIS_W-1:0]             data_q;
  logic       [  SEQ_W-1:0]             seq_q;
  logic       [  COL_W-1:0]             nb_q;
  cbp_place_t [ NB_MAX-1:0]             place_q;

  // Read position, one beat ahead of the offered one
  logic       [  COL_W-1:0]             next_col_q;
  logic       [PIECE_W-1:0]             next_piece_q;
  cbp_place_t                           next_place_q;

  logic                                 accept;
  logic                                 advance;
  logic       [  COL_W-1:0]             col_after;
  cbp_place_t                           read_place;
  logic       [PIECE_W-1:0]             read_piece;
  logic                                 read_idle;
  logic       [  SLOTS-1:0][AXIS_W-1:0] bank_piece;
  logic       [ AXIS_W-1:0]             read_data;

  assign accept = m_post_tvalid & m_post_tready;
  assign advance = accept & ~last_q;
  assign col_after = next_col_q + 1'b1;

  // Read address, the first beat comes straight from the commit
  always_comb begin
    if (exp.commit) begin
      read_place = exp.commit_place[0];
      read_piece = '0;
      read_idle  = (exp.commit_nb == '0);
    end else begin
      read_place = next_place_q;
      read_piece = next_piece_q;
      read_idle  = (next_col_q >= nb_q);
    end
  end

  // Column banks, each a separate 3 x 576-bit flop array
  // A build with fewer lanes keeps the 576-bit stream column, so we zero-extend the stored word and
  // the lanes it does not have are sent as zero, like any lane at or above Z.
  for (genvar k = 0; k < SLOTS; k++) begin : g_bank
    logic [BANK_WORDS-1:0][COL_BITS-1:0] words_q;
    logic [COL_BITS-1:0] column;
    logic [STREAM_COL_BITS-1:0] stream_column;

    always_ff @(posedge clk) begin
      if (exp.wr_valid && exp.wr_word < WORD_W'(BANK_WORDS)) begin
        words_q[exp.wr_word] <= exp.wr_data[k];
      end
    end

    assign column = (read_place.word < WORD_W'(BANK_WORDS)) ? words_q[read_place.word] : '0;
    assign stream_column = STREAM_COL_BITS'(column);
    assign bank_piece[k] = stream_column[read_piece*AXIS_W+:AXIS_W];
  end

  assign read_data = read_idle ? '0 : bank_piece[read_place.bank];

  // Beat sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_q <= 1'b0;
      last_q <= 1'b0;
      free_q <= 1'b1;
      data_q <= '0;
      seq_q <= '0;
      nb_q <= '0;
      place_q <= '0;
      next_col_q <= '0;
      next_piece_q <= '0;
      next_place_q <= '0;
    end else if (exp.commit) begin
      send_q <= 1'b1;
      last_q <= 1'b0;
      free_q <= 1'b0;
      data_q <= read_data;
      seq_q <= exp.commit_seq;
      nb_q <= exp.commit_nb;
      place_q <= exp.commit_place;
      next_col_q <= '0;
      next_piece_q <= PIECE_W'(1);
      next_place_q <= exp.commit_place[0];
    end else begin
      if (accept && last_q) begin
        send_q <= 1'b0;
        last_q <= 1'b0;
        free_q <= 1'b1;
      end
      if (exp.wr_valid) begin
        free_q <= 1'b0;
      end
      if (advance) begin
        data_q <= read_data;
        last_q <= (next_col_q == COL_LAST) && (next_piece_q == PIECE_LAST);
        if (next_piece_q == PIECE_LAST) begin
          next_piece_q <= '0;
          next_col_q   <= col_after;
          next_place_q <= (next_col_q == COL_LAST) ? place_q[0] : place_q[col_after];
        end else begin
          next_piece_q <= next_piece_q + 1'b1;
        end
      end
    end
  end

  assign m_post_tvalid = rst_n & send_q;
  assign m_post_tdata = data_q;
  assign m_post_tlast = last_q;
  assign m_post_tuser = seq_q;
  assign exp.free = free_q;

endmodule
