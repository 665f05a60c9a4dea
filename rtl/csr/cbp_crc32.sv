// Running IEEE 802.3 CRC-32 over 64-bit beats, least significant byte and bit first
module cbp_crc32
  import cbp_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              enable,
    input  logic [AXIS_W-1:0] data,
    output logic [      31:0] crc
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // The loop unrolls into one XOR network of 64 bit steps
  function automatic logic [31:0] crc_step(input logic [31:0] state, input logic [AXIS_W-1:0] beat);
    logic [31:0] next;
    next = state;
    for (int i = 0; i < AXIS_W; i++) begin
      next = (next[0] ^ beat[i]) ? ((next >> 1) ^ POLY_REFLECTED) : (next >> 1);
    end
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      crc <= CRC_INIT;
    end else if (enable) begin
      crc <= crc_step(crc, data);
    end
  end

endmodule
