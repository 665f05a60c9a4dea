// Assertion on the prior and strength reads: the decode context is stable before every read
module cbp_prior_read_chk
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] rd_valid,
    input logic             rd_bank,
    input logic             rd_slot
);

  logic rd_bank_q;
  logic rd_slot_q;
  logic context_seen;

  always_ff @(posedge clk) begin
    rd_bank_q <= rd_bank;
    rd_slot_q <= rd_slot;
    context_seen <= rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  // The bank manager addresses its RAMs with a copy of the context taken one cycle earlier
  context_stable_at_read :
  assert property (disable iff (!rst_n)
      (|rd_valid) |-> context_seen && rd_bank == rd_bank_q && rd_slot == rd_slot_q);

endmodule
