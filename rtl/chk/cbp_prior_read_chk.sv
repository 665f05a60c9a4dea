// Assertions on the prior and strength table reads
module cbp_prior_read_chk
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] rd_valid,
    input logic             rd_bank,
    input logic             rd_slot,

    // The bank manager's per column bank copies of the read context and the write addresses
    input logic [SLOTS-1:0]                       read_bank,
    input logic [SLOTS-1:0]                       read_slot,
    input logic [SLOTS-1:0]                       prior_we,
    input logic [SLOTS-1:0][TBL_PRIOR_ADDR_W-1:0] prior_addr,
    input logic [SLOTS-1:0]                       str_we,
    input logic [SLOTS-1:0][  TBL_STR_ADDR_W-1:0] str_addr
);

  logic rd_bank_q;
  logic rd_slot_q;
  logic context_seen;
  logic [SLOTS-1:0] prior_clash;
  logic [SLOTS-1:0] str_clash;

  always_ff @(posedge clk) begin
    rd_bank_q <= rd_bank;
    rd_slot_q <= rd_slot;
    context_seen <= rst_n;
  end

  // A write into the table bank that a column bank reads in the same cycle
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      prior_clash[k] = prior_we[k] && prior_addr[k][TBL_PRIOR_ADDR_W-1] == read_bank[k];
      str_clash[k]   = str_we[k] && str_addr[k][TBL_STR_ADDR_W-1] == read_bank[k];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The bank manager addresses its RAMs with a copy of the context taken one cycle earlier
  context_stable_at_read :
  assert property (disable iff (!rst_n)
      (|rd_valid) |-> context_seen && rd_bank == rd_bank_q && rd_slot == rd_slot_q);

  // Every column bank's copy holds the context of the cycle before
  context_copies_agree :
  assert property (disable iff (!rst_n)
      context_seen |-> read_bank == {SLOTS{rd_bank_q}} && read_slot == {SLOTS{rd_slot_q}});

  // A load during a decode reads and writes one RAM in the same cycle. The two must fall in
  // different table banks because the macros do not define a read of the word being written.
  read_write_banks_differ :
  assert property (disable iff (!rst_n) (|rd_valid) |-> !(|prior_clash) && !(|str_clash));

  // Antecedents
  context_stable_at_read_armed :
  cover property (disable iff (!rst_n) (|rd_valid));
  context_copies_agree_armed :
  cover property (disable iff (!rst_n) context_seen);
  read_write_banks_differ_armed :
  cover property (disable iff (!rst_n) (|rd_valid));

endmodule
