// Correction monitor on s_cor: beats of the epoch and, behind a real decoder, the age of every
// correction against BUDGET
module tb_window_cor_mon
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::COR_USER_W;
#(
    parameter bit CHECK_BUDGET = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic syn_last_accepted,

    // Only the handshake and the sequence number are watched
    // verilator lint_off UNUSEDSIGNAL
    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic [    AXIS_W-1:0] s_cor_tdata,
    input logic                  s_cor_tlast,
    input logic [COR_USER_W-1:0] s_cor_tuser
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SEQ_W = 16;

  // Last-beat cycles of the packets the decoder has taken, which it answers in order. The
  // decoder is not reset with the front end, so this log is kept across front-end resets.
  longint syn_last[$];
  longint age;

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) tb_window_pkg::events[tb_window_pkg::EV_COR_BEATS] = 0;
    if (syn_last_accepted) syn_last.push_back(tb_pkg::cycle);
    if (s_cor_tvalid && s_cor_tready) begin
      if (rst_n) tb_window_pkg::events[tb_window_pkg::EV_COR_BEATS]++;
      if (CHECK_BUDGET && s_cor_tlast) begin
        if (syn_last.size() == 0) begin
          tb_pkg::fail($sformatf(
                       "cycle %0d: correction %04h with no syndrome packet",
                       tb_pkg::cycle,
                       s_cor_tuser[SEQ_W-1:0]
                       ));
        end else begin
          age = tb_pkg::cycle - syn_last.pop_front();
          if (age > tb_window_pkg::max_correction_age) tb_window_pkg::max_correction_age = age;
          tb_window_pkg::corrections_checked++;
          tb_pkg::check(age <= longint'(tb_window_pkg::tc.budget), $sformatf(
                        "correction %04h: last beat %0d cycles after its syndrome, BUDGET %0d",
                        s_cor_tuser[SEQ_W-1:0],
                        age,
                        tb_window_pkg::tc.budget
                        ));
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule
