// Column read of one export buffer bank, around the line of row m16.
// The loader accepts only place words 0 to 2 for the columns below NB and leaves the others at
// 0, so the template folds the unused code 3 onto word 2. The column map checker asserts the
// range on every cycle (a_place_word_range). A column is 8 bits wide here instead of 576,
// because the read selects whole words and every bit of a word takes the same path.
module m16 (
    input  logic [1:0]      word,
    input  logic [2:0][7:0] words,
    output logic [7:0]      column_out
);
  localparam int unsigned WORD_W = 2;
  localparam int unsigned BANK_WORDS = 3;
  localparam int unsigned COL_BITS = 8;

  typedef struct packed {
    logic [2:0]        bank;
    logic [WORD_W-1:0] word;
  } cbp_place_t;

  cbp_place_t                                read_place;
  logic       [BANK_WORDS-1:0][COL_BITS-1:0] words_q;
  logic       [  COL_BITS-1:0]               column;

  assign read_place.bank = '0;
  assign read_place.word = (word == 2'd3) ? 2'd2 : word;
  assign words_q = words;
  assign column_out = column;

  // mutant line
endmodule
