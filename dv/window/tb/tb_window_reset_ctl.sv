// Resets of the front end alone, at the points where the case's segments start
module tb_window_reset_ctl
  import cbp_window_pkg::SYN_USER_W;
(
    input logic clk,
    input logic rst_n,

    input logic                  m_syn_tvalid,
    input logic [SYN_USER_W-1:0] m_syn_tuser,
    input logic                  m_commit_tvalid
);

  localparam int unsigned SLOT_BIT = 16;

  // Points are checked after the drivers have set up the coming cycle and before the clock
  // and reset generator takes a request, so the reset starts in that very cycle.
  localparam realtime WATCH_DELAY = 0.5ns;

  function automatic bit reached(input tb_window_pkg::segment_item item, input int segment);
    string key;
    int kind;
    kind = item.arguments[0] & 1;
    key  = tb_window_pkg::key_of(segment, kind, item.arguments[1]);
    case (item.point)
      "round":
      return tb_window_pkg::round_offer == item.arguments[0] &&
          tb_window_pkg::round_beat_offer == item.arguments[1];
      "syn":
      return m_syn_tvalid && tb_window_pkg::syn_flushed &&
          tb_window_pkg::syn_beat == item.arguments[2] &&
          tb_window_pkg::seen_windows(
          segment, kind
      ) == item.arguments[1] && tb_window_pkg::tc.windows.exists(
          key
      ) && tb_window_pkg::tc.windows[key].slot == m_syn_tuser[SLOT_BIT];
      "synplus":
      return tb_window_pkg::window_last.exists(
          key
      ) && tb_pkg::cycle >= tb_window_pkg::window_last[key] + longint'(item.arguments[2]);
      "cor":
      return tb_window_pkg::answer_offer == key &&
          tb_window_pkg::answer_beat_offer == item.arguments[2];
      "commit":
      return m_commit_tvalid && tb_window_pkg::in_flight.size() > 0 &&
          tb_window_pkg::in_flight[0].kind == kind &&
          tb_window_pkg::in_flight[0].index == item.arguments[1] &&
          tb_window_pkg::commit_beat == item.arguments[2];
      "after": return tb_pkg::cycle >= tb_pkg::first_cycle + longint'(item.arguments[0]);
      "host":
      return tb_window_pkg::host_segment == segment && tb_window_pkg::host_started.exists(
          item.arguments[0]
      ) && tb_pkg::cycle >=
          tb_window_pkg::host_started[item.arguments[0]] + longint'(item.arguments[1]);
      "host_done": return tb_window_pkg::host_finished == segment;
      default: return 0;
    endcase
  endfunction

  initial begin
    tb_window_pkg::segment_item item;
    wait (tb_window_pkg::tc != null);
    for (int s = 1; s < tb_window_pkg::tc.segments.size(); s++) begin
      item = tb_window_pkg::tc.segments[s];
      wait (tb_window_pkg::epoch() == s - 1 && rst_n === 1'b1);
      do begin
        @(negedge clk);
        #(WATCH_DELAY);
      end while (!reached(
          item, s - 1
      ));
      if (tb_window_pkg::tc.segments[s-1].complete) tb_window_pkg::check_segment(s - 1);
      tb_pkg::reset_request = item.cycles;
      wait (tb_pkg::reset_request == 0);
    end
  end

endmodule
