// Rotates the low Z lanes of a 64-lane word, out[i] = in[(i + amount) mod Z], and drives the
// neutral value on every lane at or above Z. We run two plain 64-lane barrel rotations, one by
// amount and one by amount - Z (mod 64), and pick per lane: a lane with i + amount < Z takes the
// first, a lane that wraps takes the second. The block is combinational, six mux levels per
// barrel followed by the lane merge and the idle-lane mux. A Z of 0 makes every lane neutral.
module cbp_rotator
  import cbp_pkg::*;
#(
    parameter int unsigned W = MSG_W
) (
    input  logic [   ZMAX-1:0][W-1:0] in_lanes,
    input  logic [SHIFT_W-1:0]        amount,
    input  logic [    Z_W-1:0]        z,
    input  logic [      W-1:0]        neutral,
    output logic [   ZMAX-1:0][W-1:0] out_lanes
);

  localparam int unsigned LEVELS = $clog2(ZMAX);

  // verilator lint_off UNUSEDSIGNAL
  // A build with fewer than 64 lanes has fewer barrel levels and leaves the high amount bits unused.
  logic [SHIFT_W-1:0] wrap_amount;
  // verilator lint_on UNUSEDSIGNAL
  logic [Z_W-1:0] near_limit;
  logic [LEVELS:0][ZMAX-1:0][W-1:0] near_stage;
  logic [LEVELS:0][ZMAX-1:0][W-1:0] wrap_stage;

  // The wrap barrel turns by amount - z modulo 2^LEVELS, which is modulo ZMAX only when the lane
  // count is a power of two.
  if (ZMAX != (1 << LEVELS) || ZMAX > 64) begin : g_lanes_check
    $error("cbp_rotator: CBP_LANES must be a power of two from 1 to 64, not %0d", ZMAX);
  end

  // Barrel amounts and lane split
  assign wrap_amount = amount - z[SHIFT_W-1:0];
  assign near_limit = z - Z_W'(amount);

  // Two barrels, least significant level first
  assign near_stage[0] = in_lanes;
  assign wrap_stage[0] = in_lanes;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_lane
      localparam int SOURCE = (lane + (1 << level)) % int'(ZMAX);

      assign near_stage[level+1][lane] = amount[level] ?
          near_stage[level][SOURCE] : near_stage[level][lane];
      assign wrap_stage[level+1][lane] = wrap_amount[level] ?
          wrap_stage[level][SOURCE] : wrap_stage[level][lane];
    end
  end

  // Lane merge and idle lanes
  for (genvar lane = 0; lane < ZMAX; lane++) begin : g_merge
    localparam logic [Z_W-1:0] INDEX = Z_W'(lane);

    always_comb begin
      if (INDEX >= z) begin
        out_lanes[lane] = neutral;
      end else if (INDEX < near_limit) begin
        out_lanes[lane] = near_stage[LEVELS][lane];
      end else begin
        out_lanes[lane] = wrap_stage[LEVELS][lane];
      end
    end
  end

endmodule
