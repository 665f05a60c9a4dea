// Export bank mask of the selector, around the line of row m14.
// The loader fills the bank-word map only for columns below NB, so a valid entry always names
// such a column. The template builds the entry's valid from that rule, and the column map
// checker asserts it on every cycle (a_col_of_below_nb). The mask is used only while a
// posterior read is in flight, and its word is then 0 to 2 (a_read_word_range), so the template
// folds the code 3 onto word 2.
module m14 (
    input  logic [7:0][2:0]      entry_valid,
    input  logic [7:0][2:0][4:0] entry_col,
    input  logic [1:0]           word,
    input  logic [4:0]           nb,
    output logic [7:0]           bank_used_out
);
  localparam int unsigned SLOTS = 8;
  localparam int unsigned BANK_WORDS = 3;

  typedef struct packed {
    logic       valid;
    logic [4:0] col;
  } cbp_bw_col_t;

  typedef struct packed {cbp_bw_col_t [SLOTS-1:0][BANK_WORDS-1:0] col_of;} colmap_t;
  typedef struct packed {logic [4:0] nb;} code_t;
  typedef struct packed {code_t code;} ctx_t;

  typedef struct packed {
    colmap_t colmap;
    ctx_t    ctx;
  } cmd_t;

  cmd_t             cmd;
  logic [SLOTS-1:0] bank_used;
  logic [      1:0] data_word_q;

  assign data_word_q = (word == 2'd3) ? 2'd2 : word;

  always_comb begin
    cmd.ctx.code.nb = nb;
    for (int bank = 0; bank < SLOTS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        cmd.colmap.col_of[bank][word].col   = entry_col[bank][word];
        cmd.colmap.col_of[bank][word].valid = entry_valid[bank][word] && (entry_col[bank][word] < nb);
      end
    end
  end

  assign bank_used_out = bank_used;

  always_comb begin
    for (int bank = 0; bank < SLOTS; bank++) begin
      bank_used[bank] = cmd.colmap.col_of[bank][data_word_q].valid
      // mutant line
    end
  end
endmodule
