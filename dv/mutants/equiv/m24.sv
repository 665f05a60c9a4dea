// Prior request sweep decode of the variable-node array, around the line of row m24.
// The controller sets a sweep's valid exactly when its kind is INIT or RESTART and the delay
// registers copy the sweep whole, so the template derives valid from the kind. The VN array
// checker asserts this on every cycle (a_sweep_kind, a_sweep_idle_kind).
module m24 (
    input  logic [1:0] kind,
    output logic       sweep_request_out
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

  sweep_t sweep_q1;
  logic   sweep_request;

  assign sweep_q1.kind = kind;
  assign sweep_q1.valid = (kind == SWEEP_INIT) || (kind == SWEEP_RESTART);
  assign sweep_request_out = sweep_request;

  assign sweep_request = sweep_q1.valid
  // mutant line
endmodule
