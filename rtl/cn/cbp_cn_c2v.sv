// Variable-node pass of the check-node array. The row states and edge signs read in the issue
// cycle are registered, then each slot scales min1 and min2 of its tag's row by ALPHA, picks
// min2 for the edge that holds min1 and applies the sign, so c2v is ready in cycle k + 2.
module cbp_cn_c2v
  import cbp_pkg::*;
#(
    parameter int unsigned TAGS = 2
) (
    input logic clk,
    input logic rst_n,

    input cbp_cmd_t                                    issue_cmd,
    input logic                                        issue_live,
    input logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] row_min1,
    input logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] row_min2,
    input logic     [   TAGS-1:0][ZMAX-1:0][COL_W-1:0] row_idx,
    input logic     [   TAGS-1:0][ZMAX-1:0]            row_parity,
    input logic     [  SLOTS-1:0][ZMAX-1:0]            edge_sign,
    input logic     [ALPHA_W-1:0]                      alpha,
    input logic     [   ZMAX-1:0]                      lane_mask,

    output cbp_cmd_t                                  c2v_cmd,
    output logic     [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] c2v_msg
);

  // alpha = ALPHA / 16
  localparam int unsigned ALPHA_SHIFT = 4;
  localparam int unsigned PRODUCT_W = ALPHA_W + MAG_W;

  cbp_cmd_t                                    cmd_q;
  logic                                        live_q;
  logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] min1_q;
  logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] min2_q;
  logic     [   TAGS-1:0][ZMAX-1:0][COL_W-1:0] idx_q;
  logic     [   TAGS-1:0][ZMAX-1:0]            parity_q;
  logic     [  SLOTS-1:0][ZMAX-1:0]            sign_q;
  logic     [ALPHA_W-1:0]                      alpha_q;

  logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] m1;
  logic     [   TAGS-1:0][ZMAX-1:0][MAG_W-1:0] m2;
  logic     [  SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] message;

  function automatic logic [MAG_W-1:0] scale(input logic [ALPHA_W-1:0] factor,
                                             input logic [MAG_W-1:0] magnitude);
    // The low bits are the fraction dropped by the floor, and the top bit stays clear for
    // ALPHA up to 16.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PRODUCT_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = PRODUCT_W'(factor) * PRODUCT_W'(magnitude);
    return product[ALPHA_SHIFT+:MAG_W];
  endfunction

  // Read stage, cycle k + 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q   <= '0;
      live_q  <= 1'b0;
      c2v_cmd <= '0;
    end else begin
      cmd_q   <= issue_cmd;
      live_q  <= issue_live;
      c2v_cmd <= cmd_q;
    end
  end

  always_ff @(posedge clk) begin
    min1_q   <= row_min1;
    min2_q   <= row_min2;
    idx_q    <= row_idx;
    parity_q <= row_parity;
    sign_q   <= edge_sign;
    alpha_q  <= alpha;
  end

  // Normalization per row tag
  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int lane = 0; lane < ZMAX; lane++) begin
        m1[tag][lane] = scale(alpha_q, min1_q[tag][lane]);
        m2[tag][lane] = scale(alpha_q, min2_q[tag][lane]);
      end
    end
  end

  // Message per slot and lane
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < ZMAX; lane++) begin
        logic             tag;
        logic [MAG_W-1:0] magnitude;
        logic             negative;
        logic [MSG_W-1:0] signed_msg;

        tag = cmd_q.slot[slot].tag;
        magnitude = (cmd_q.slot[slot].col == idx_q[tag][lane]) ? m2[tag][lane] : m1[tag][lane];
        negative = parity_q[tag][lane] ^ sign_q[slot][lane];
        signed_msg = negative ? (~{1'b0, magnitude} + MSG_W'(1)) : {1'b0, magnitude};
        message[slot][lane] = (live_q && cmd_q.slot[slot].valid && lane_mask[lane]) ?
            signed_msg : '0;
      end
    end
  end

  // Output stage, c2v valid in cycle k + 2
  always_ff @(posedge clk) begin
    c2v_msg <= message;
  end

endmodule
