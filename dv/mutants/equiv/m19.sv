// Status-beat iteration count of the controller, around the line of row m19
module m19 (
    input  logic [11:0] iter_count,
    output logic [ 7:0] sel_stop_iterations
);
  localparam int unsigned PASS_W = 12;
  localparam int unsigned ITER_W = 8;

  typedef struct packed {logic [ITER_W-1:0] stop_iterations;} sel_t;
  sel_t sel;

  assign sel_stop_iterations = sel.stop_iterations;

  // mutant line
endmodule
