// Stage A sweep decode of the variable-node array, around the line of row m10.
// The controller sets a sweep's valid exactly when its kind is INIT or RESTART and the delay
// registers copy the sweep whole, so the template derives valid from the kind. The VN array
// checker asserts this on every cycle (a_sweep_kind, a_sweep_idle_kind).
module m10 (
    input  logic [1:0] kind,
    output logic       a_sweep_out
);
  typedef enum logic [1:0] {
    SWEEP_NONE    = 2'd0,
    SWEEP_INIT    = 2'd1,
    SWEEP_RESTART = 2'd2
  } cbp_sweep_e;

  typedef struct packed {
    logic       valid;
    logic [1:0] kind;
  } sweep_t;

  sweep_t sweep_q3;
  logic   a_sweep;

  assign sweep_q3.kind = kind;
  assign sweep_q3.valid = (kind == SWEEP_INIT) || (kind == SWEEP_RESTART);
  assign a_sweep_out = a_sweep;

  assign a_sweep = sweep_q3.valid
  // mutant line
endmodule
