// Readout controller: sends syndromes.txt and logs every accepted syndrome with its budget
module tb_readout
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  s_syn_tvalid,
    input  logic                  s_syn_tready,
    output logic [    AXIS_W-1:0] s_syn_tdata,
    output logic                  s_syn_tlast,
    output logic [SYN_USER_W-1:0] s_syn_tuser,

    // Register writes, watched for BUDGET
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready
);

  initial begin
    s_syn_tvalid = 1'b0;
    s_syn_tdata  = '0;
    s_syn_tlast  = 1'b0;
    s_syn_tuser  = '0;
  end

  // Parked beat: tvalid stays low until the response of the host's armed write is seen, so
  // the beat is offered in exactly the cycle that write takes effect
  task automatic hold_for_write();
    s_syn_tvalid = 1'b0;
    s_syn_tlast = 1'b0;
    tb_pkg::parked = 1;
    while (!(tb_pkg::release_armed && s_axil_bvalid)) @(negedge clk);
    tb_pkg::parked = 0;
    tb_pkg::release_armed = 0;
  endtask

  function automatic void check_release(input int unsigned seq, input int b,
                                        input longint response);
    tb_pkg::check(tb_pkg::cycle == response, $sformatf(
                  "seq %04h beat %0d: accepted in cycle %0d, write response in cycle %0d",
                  seq,
                  b,
                  tb_pkg::cycle,
                  response
                  ));
    tb_pkg::release_origin = tb_pkg::cycle;
  endfunction

  // Driver, one batch of syndromes.txt per start command. A reset ends the batch: the packet
  // being sent, unless it is carried, and the later packets of the batch are dropped.
  initial begin
    tb_pkg::syndrome_item item;
    longint next_cycle;
    logic [SYN_USER_W-1:0] user;
    int batch;
    int batch_resets;
    bit released;
    bit carried;
    longint release_cycle;
    batch = 0;
    wait (tb_pkg::tc != null);
    forever begin
      wait (tb_pkg::starts > batch);
      next_cycle   = tb_pkg::traffic_start;
      batch_resets = tb_pkg::resets;
      foreach (tb_pkg::tc.syndromes[n]) begin
        item = tb_pkg::tc.syndromes[n];
        if (item.batch != batch || tb_pkg::resets != batch_resets) continue;
        while (tb_pkg::cycle < next_cycle + longint'(item.gap)) begin
          if (tb_pkg::resets != batch_resets) break;
          @(negedge clk);
        end
        if (tb_pkg::resets != batch_resets) continue;
        user = {item.slot, item.seq[SEQ_W-1:0]};
        carried = tb_pkg::carry_packet.exists(item.seq);
        for (int b = 0; b < item.beats; b++) begin
          released = 0;
          if (tb_pkg::park_beat.exists(item.seq) && tb_pkg::park_beat[item.seq] == b) begin
            hold_for_write();
            released = 1;
            release_cycle = tb_pkg::cycle;
          end
          s_syn_tvalid = 1'b1;
          s_syn_tdata  = (b < tb_pkg::ROWS) ? item.rows[b] : '0;
          s_syn_tlast  = b == item.beats - 1;
          s_syn_tuser  = user;
          if (item.change >= 0 && b >= item.change) s_syn_tuser[0] = ~user[0];
          // A carried packet keeps its beat on the bus through a reset and goes on with the
          // rest of the packet from the first cycle after it
          if (carried) begin
            do @(posedge clk); while (!(s_syn_tready && rst_n));
          end else begin
            do @(posedge clk); while (!s_syn_tready && rst_n);
          end
          if (released) check_release(item.seq, b, release_cycle);
          next_cycle = tb_pkg::cycle + 1;
          @(negedge clk);
          if (tb_pkg::resets != batch_resets && !carried) break;
        end
        s_syn_tvalid = 1'b0;
        s_syn_tlast  = 1'b0;
      end
      batch++;
    end
  end

  // Syndrome log and the BUDGET each syndrome captures. The log entry is made before a BUDGET
  // write of the same cycle is applied, because such a syndrome keeps the old value.
  int unsigned budget;
  int unsigned beat;
  bit response_waiting;
  logic [AXIL_ADDR_W-1:0] write_addr;
  // Only BUDGET is followed, which uses the low half.
  // verilator lint_off UNUSEDSIGNAL
  logic [AXIL_DATA_W-1:0] write_data;
  // verilator lint_on UNUSEDSIGNAL
  tb_pkg::syndrome_record_t packet;

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      budget = int'(BUDGET_RESET);
      beat = 0;
      response_waiting = 0;
      tb_pkg::syndrome_log.delete();
    end else begin
      if (s_syn_tvalid && s_syn_tready) begin
        if (beat == 0) begin
          packet.seq  = int'(s_syn_tuser[SEQ_W-1:0]);
          packet.slot = s_syn_tuser[SEQ_W];
          for (int r = 0; r < tb_pkg::ROWS; r++) packet.rows[r] = '0;
        end
        if (beat < tb_pkg::ROWS) packet.rows[beat] = s_syn_tdata;
        beat++;
        if (s_syn_tlast) begin
          packet.accepted = tb_pkg::cycle;
          packet.budget   = budget;
          tb_pkg::syndrome_log.push_back(packet);
          beat = 0;
        end
      end

      if (s_axil_awvalid && s_axil_awready) write_addr = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) write_data = s_axil_wdata;
      if (s_axil_bvalid && !response_waiting && write_addr == REG_BUDGET) begin
        budget = int'(write_data[15:0]);
      end
      response_waiting = s_axil_bvalid && !s_axil_bready;
    end
  end

  // verilator lint_on BLKSEQ

endmodule
