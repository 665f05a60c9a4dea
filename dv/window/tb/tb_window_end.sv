// Watchdog, end of test and the result line, shared by both testbench tops
module tb_window_end (
    input logic clk
);

  task automatic finish_test(input string reason);
    if (reason != "") tb_pkg::fail(reason);
    if (tb_pkg::checks == 0) tb_pkg::fail("nothing was checked");
    $display("%s: readout stalled %0d cycles", tb_pkg::case_name, tb_window_pkg::stall_cycles);
    if (tb_window_pkg::corrections_checked > 0) begin
      $display("%s: longest correction %0d cycles over %0d corrections", tb_pkg::case_name,
               tb_window_pkg::max_correction_age, tb_window_pkg::corrections_checked);
    end
    if (tb_pkg::errors == 0) begin
      $display("%s: PASS %0d checks", tb_pkg::case_name, tb_pkg::checks);
      $finish;
    end else begin
      $display("%s: FAIL %0d errors in %0d checks, first: %s", tb_pkg::case_name, tb_pkg::errors,
               tb_pkg::checks, tb_pkg::first_error);
      $fatal(1, "test failed");
    end
  endtask

  function automatic string progress();
    string text;
    text = $sformatf("segment %0d", tb_window_pkg::epoch());
    for (int kind = 0; kind < tb_window_pkg::TYPES; kind++) begin
      text = {
        text,
        $sformatf(
            ", %s %0d of %0d windows %0d of %0d commits",
            tb_window_pkg::type_name(
                kind
            ),
            tb_window_pkg::seen_windows(
                tb_window_pkg::epoch(), kind
            ),
            tb_window_pkg::tc.expected_windows(
                tb_window_pkg::epoch(), kind
            ),
            tb_window_pkg::seen_commits(
                tb_window_pkg::epoch(), kind
            ),
            tb_window_pkg::tc.expected_commits(
                tb_window_pkg::epoch(), kind
            )
        )
      };
    end
    return text;
  endfunction

  // Watchdog in cycles
  always @(posedge clk) begin
    if (tb_window_pkg::tc != null && tb_pkg::cycle >= tb_window_pkg::tc.max_cycles) begin
      finish_test($sformatf(
                  "watchdog: %0d cycles, %s%s",
                  tb_pkg::cycle,
                  progress(),
                  tb_window_pkg::host_done ? "" : ", host script not done"
                  ));
    end
  end

  // Every segment's script has run and the last segment is done, then a drain period catches
  // anything extra
  initial begin
    int last;
    wait (tb_window_pkg::tc != null);
    wait (tb_window_pkg::host_done);
    last = tb_window_pkg::tc.segments.size() - 1;
    while (tb_window_pkg::epoch() < last || !tb_window_pkg::segment_done()) @(negedge clk);
    repeat (tb_window_pkg::tc.drain) @(negedge clk);

    tb_window_pkg::check_segment(last);
    if (tb_window_pkg::tc.logical != "") begin
      $display("%s: case gives %s", tb_pkg::case_name, tb_window_pkg::tc.logical);
    end
    finish_test("");
  end

endmodule
