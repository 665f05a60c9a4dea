// Unit testbench of cbp_vn_array, the relay and the plain build side by side on one clock
module tb_vn_array;

  localparam int DECODES_DEFAULT = 300;
  localparam int CYCLES_PER_DECODE = 600;

  logic clk;
  logic relay_done;
  logic plain_done;
  int   cycles;
  int   cycle_limit;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_vn_array_env #(
      .RELAY(1'b1),
      .SEED_OFFSET(0)
  ) u_relay (
      .clk (clk),
      .done(relay_done)
  );

  tb_vn_array_env #(
      .RELAY(1'b0),
      .SEED_OFFSET(7919)
  ) u_plain (
      .clk (clk),
      .done(plain_done)
  );

  // Cycle watchdog
  initial begin
    int decodes;
    if (!$value$plusargs("decodes=%d", decodes)) decodes = DECODES_DEFAULT;
    cycle_limit = (decodes + 1) * CYCLES_PER_DECODE;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > cycle_limit) begin
        $fatal(1, "tb_vn_array: FAIL, watchdog after %0d cycles", cycle_limit);
      end
    end
  end

  initial begin
    wait (relay_done === 1'b1 && plain_done === 1'b1);
    $display("tb_vn_array: PASS, %0d checks on the relay build and %0d on the plain build",
             u_relay.final_check_count, u_plain.final_check_count);
    $finish;
  end

endmodule
