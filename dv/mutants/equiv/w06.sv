// Rounds held by the window ring, around the line of row w06
module w06 (
    input  logic [1:0][5:0] held_in,
    output logic [5:0]      rounds_out
);
  localparam int unsigned ROUNDS_W = 6;
  localparam int unsigned TYPE_X = 0;
  localparam int unsigned TYPE_Z = 1;

  logic [1:0][ROUNDS_W-1:0] held;
  logic [ROUNDS_W-1:0] rounds;

  assign held = held_in;
  assign rounds_out = rounds;

  always_comb begin
    // mutant line
  end
endmodule
