// Readiness of the window emitter, around the line of row w30.
// The emitter's phase resets to PHASE_FLUSH, which is all the proof keeps of its state machine,
// so the next phase is a free input here. The terms of eligible that do not involve quiet_q are
// folded into one free input per type.
module w30 (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] phase_next,
    input  logic [1:0] in_flight,
    input  logic       sending_q,
    input  logic       window_type,
    input  logic [1:0] other_terms,
    output logic [1:0] eligible
);
  localparam int unsigned TYPES = 2;

  typedef enum logic [1:0] {
    PHASE_FLUSH,
    PHASE_DRAIN,
    PHASE_RUN
  } phase_e;

  phase_e phase_q;
  logic [TYPES-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_FLUSH;
    end else begin
      phase_q <= phase_e'(phase_next);
    end
  end

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        // mutant line
      end else begin
        quiet_q[t] <= ~in_flight[t] & ~(sending_q & (window_type == 1'(t)));
      end
    end

    assign eligible[t] = (phase_q == PHASE_RUN) & quiet_q[t] & ~in_flight[t] & other_terms[t];
  end
endmodule
