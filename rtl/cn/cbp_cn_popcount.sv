// Population count as a balanced adder tree, built by splitting WIDTH (a power of two) in halves
module cbp_cn_popcount #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned COUNT_W = $clog2(WIDTH) + 1
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  if (WIDTH == 1) begin : g_leaf
    assign count = bits;
  end else begin : g_split
    localparam int unsigned HALF = WIDTH / 2;
    localparam int unsigned HALF_COUNT_W = $clog2(HALF) + 1;

    logic [HALF_COUNT_W-1:0] low_count;
    logic [HALF_COUNT_W-1:0] high_count;

    cbp_cn_popcount #(
        .WIDTH(HALF)
    ) u_low (
        .bits (bits[HALF-1:0]),
        .count(low_count)
    );

    cbp_cn_popcount #(
        .WIDTH(HALF)
    ) u_high (
        .bits (bits[WIDTH-1:HALF]),
        .count(high_count)
    );

    assign count = {1'b0, low_count} + {1'b0, high_count};
  end

endmodule
