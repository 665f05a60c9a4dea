// Assertions on the prior and strength table reads
module cbp_prior_read_chk
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] rd_valid,
    input logic             rd_bank,
    input logic             rd_slot,

    // Table banks read and written
    input logic read_bank,
    input logic prior_we,
    input logic prior_bank,
    input logic str_we,
    input logic str_bank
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

  // A load during a decode reads and writes one RAM in the same cycle. The two must fall in
  // different table banks because the macros do not define a read of the word being written.
  read_write_banks_differ :
  assert property (disable iff (!rst_n)
      (|rd_valid) |-> !(prior_we && prior_bank == read_bank) && !(str_we && str_bank == read_bank));

endmodule
