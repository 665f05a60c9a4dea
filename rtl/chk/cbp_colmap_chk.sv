// Assertions on the column map of the decode in flight and the selector's posterior reads
module cbp_colmap_chk
  import cbp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input cbp_colmap_t              colmap,
    input logic        [ COL_W-1:0] nb,
    input logic                     read_valid,
    input logic        [WORD_W-1:0] read_word
);

  logic [NB_MAX-1:0]                 place_in_range;
  logic [NB_MAX-1:0]                 place_inverse;
  logic [ SLOTS-1:0][BANK_WORDS-1:0] col_of_in_range;

  // Both directions of the map
  always_comb begin
    for (int col = 0; col < NB_MAX; col++) begin
      place_in_range[col] = colmap.place[col].word < WORD_W'(BANK_WORDS);
      place_inverse[col]  = 1'b1;
      if (COL_W'(col) < nb && place_in_range[col]) begin
        place_inverse[col] = colmap.col_of[colmap.place[col].bank][colmap.place[col].word]
            == {1'b1, COL_W'(col)};
      end
    end
    for (int bank = 0; bank < SLOTS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        col_of_in_range[bank][word] = !colmap.col_of[bank][word].valid
            || (colmap.col_of[bank][word].col < nb);
      end
    end
  end

  a_place_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) &place_in_range)
  else $error("column map places a column at word 3");

  a_place_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) &place_inverse)
  else $error("column map directions disagree");

  a_col_of_below_nb :
  assert property (@(posedge clk) disable iff (!rst_n) &col_of_in_range)
  else $error("bank word names a column at or above NB");

  a_read_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> read_word < WORD_W'(BANK_WORDS))
  else $error("posterior read of word 3");

  // Antecedents
  a_read_word_range_armed :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid);

endmodule
