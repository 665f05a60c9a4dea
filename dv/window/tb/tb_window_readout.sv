// Readout controller: plays the rounds of every segment on s_rnd
module tb_window_readout
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::RND_USER_W;
(
    input logic clk,
    input logic rst_n,

    output logic                  s_rnd_tvalid,
    input  logic                  s_rnd_tready,
    output logic [    AXIS_W-1:0] s_rnd_tdata,
    output logic                  s_rnd_tlast,
    output logic [RND_USER_W-1:0] s_rnd_tuser
);

  initial begin
    s_rnd_tvalid = 1'b0;
    s_rnd_tdata  = '0;
    s_rnd_tlast  = 1'b0;
    s_rnd_tuser  = '0;
  end

  // Every segment plays its own rounds from the first cycle after its reset. A round's first
  // beat is offered gap cycles after the previous round's last beat. A reset drops the round
  // on the bus and the rest of the segment.
  initial begin
    tb_window_pkg::round_item item;
    longint next_cycle;
    int segment;
    int round;
    wait (tb_window_pkg::tc != null);
    foreach (tb_window_pkg::tc.segments[s]) begin
      segment = s;
      while (tb_window_pkg::epoch() < segment) @(negedge clk);
      wait (rst_n === 1'b1);
      if (tb_window_pkg::epoch() != segment) continue;
      next_cycle = tb_pkg::cycle;
      round = 0;
      tb_window_pkg::rounds_done = 0;
      foreach (tb_window_pkg::tc.rounds[n]) begin
        item = tb_window_pkg::tc.rounds[n];
        if (item.segment != segment) continue;
        while (tb_pkg::cycle < next_cycle + longint'(item.gap) && tb_window_pkg::epoch() == segment)
        @(negedge clk);
        foreach (item.beats[b]) begin
          if (tb_window_pkg::epoch() != segment) break;
          s_rnd_tvalid = 1'b1;
          s_rnd_tdata = item.beats[b];
          s_rnd_tlast = b == item.beats.size() - 1;
          s_rnd_tuser = item.user;
          tb_window_pkg::round_offer = round;
          tb_window_pkg::round_beat_offer = b;
          do @(posedge clk); while (!(s_rnd_tready && rst_n) && tb_window_pkg::epoch() == segment);
          next_cycle = tb_pkg::cycle + 1;
          @(negedge clk);
          tb_window_pkg::round_offer = -1;
          tb_window_pkg::round_beat_offer = -1;
        end
        s_rnd_tvalid = 1'b0;
        s_rnd_tlast  = 1'b0;
        if (tb_window_pkg::epoch() != segment) break;
        round++;
        tb_window_pkg::rounds_done = round;
      end
    end
  end

  // Stall cycles and accepted beats
  always @(posedge clk) begin
    if (!rst_n) begin
      tb_window_pkg::events[tb_window_pkg::EV_RND_BEATS] <= 0;
    end else begin
      if (s_rnd_tvalid && !s_rnd_tready)
        tb_window_pkg::stall_cycles <= tb_window_pkg::stall_cycles + 1;
      if (s_rnd_tvalid && s_rnd_tready) begin
        tb_window_pkg::events[tb_window_pkg::EV_RND_BEATS] <=
            tb_window_pkg::events[tb_window_pkg::EV_RND_BEATS] + 1;
      end
    end
  end

endmodule
