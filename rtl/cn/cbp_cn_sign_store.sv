// Edge signs of one slot, one 64-lane word per message address
module cbp_cn_sign_store
  import cbp_pkg::*;
(
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [  ZMAX-1:0] write_sign,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [  ZMAX-1:0] read_sign
);

  logic [MSG_WORDS-1:0][ZMAX-1:0] sign_q;

  always_ff @(posedge clk) begin
    for (int word = 0; word < MSG_WORDS; word++) begin
      if (write_en && (write_addr == ADDR_W'(word))) begin
        sign_q[word] <= write_sign;
      end
    end
  end

  // One-hot read
  always_comb begin
    read_sign = '0;
    for (int word = 0; word < MSG_WORDS; word++) begin
      read_sign = read_sign | (sign_q[word] & {ZMAX{read_addr == ADDR_W'(word)}});
    end
  end

endmodule
