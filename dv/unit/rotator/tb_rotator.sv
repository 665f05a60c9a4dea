// Exhaustive test of cbp_rotator over every Z and amount, check and return directions
module tb_rotator;
  import cbp_pkg::*;

  localparam int unsigned W = MSG_W + 1;
  localparam int unsigned ROUNDS = 2;

  typedef logic [ZMAX-1:0][W-1:0] word_t;

  word_t data;
  word_t other_data;
  word_t check_word;
  word_t back_word;
  word_t return_word;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] return_amount;
  logic [Z_W-1:0] z;
  logic [W-1:0] neutral;

  longint unsigned checks = 0;

  // Check direction, then the return rotation of its output
  cbp_rotator #(
      .W(W)
  ) u_check (
      .in_lanes(data),
      .amount(shift),
      .z(z),
      .neutral(neutral),
      .out_lanes(check_word)
  );

  cbp_rotator #(
      .W(W)
  ) u_back (
      .in_lanes(check_word),
      .amount(return_amount),
      .z(z),
      .neutral(neutral),
      .out_lanes(back_word)
  );

  // Return direction on fresh data
  cbp_rotator #(
      .W(W)
  ) u_return (
      .in_lanes(other_data),
      .amount(return_amount),
      .z(z),
      .neutral(neutral),
      .out_lanes(return_word)
  );

  function automatic word_t random_word();
    word_t value;
    for (int lane = 0; lane < ZMAX; lane++) begin
      value[lane] = W'($urandom);
    end
    return value;
  endfunction

  // Reference: check lane i reads variable lane (i + s) mod Z, variable lane j reads check
  // lane (j - s) mod Z
  function automatic int check_source(int lane, int s, int size);
    return (lane + s) % size;
  endfunction

  function automatic int return_source(int lane, int s, int size);
    return ((lane - s) % size + size) % size;
  endfunction

  task automatic expect_lane(string what, int size, int s, int lane, logic [W-1:0] got,
                             logic [W-1:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "tb_rotator: %s mismatch Z=%0d s=%0d lane=%0d got=%h want=%h", what, size, s, lane,
             got, want);
    end
  endtask

  task automatic run_case(int size, int s);
    z = Z_W'(size);
    shift = SHIFT_W'(s);
    return_amount = (size == 0) ? '0 : SHIFT_W'((size - s) % size);
    data = random_word();
    other_data = random_word();
    neutral = W'($urandom);
    #1;
    for (int lane = 0; lane < ZMAX; lane++) begin
      if (lane < size) begin
        expect_lane("check", size, s, lane, check_word[lane], data[check_source(lane, s, size)]);
        expect_lane("round trip", size, s, lane, back_word[lane], data[lane]);
        expect_lane("return", size, s, lane, return_word[lane], other_data[return_source(
                    lane, s, size)]);
      end else begin
        expect_lane("check idle", size, s, lane, check_word[lane], neutral);
        expect_lane("round trip idle", size, s, lane, back_word[lane], neutral);
        expect_lane("return idle", size, s, lane, return_word[lane], neutral);
      end
    end
  endtask

  initial begin
    automatic int cases = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      for (int size = 1; size <= ZMAX; size++) begin
        for (int s = 0; s < size; s++) begin
          run_case(size, s);
          cases++;
        end
      end
    end

    // Z of 0 leaves every lane neutral
    run_case(0, 0);
    cases++;

    $display("tb_rotator: PASS, %0d cases, %0d lane checks", cases, checks);
    $finish;
  end

endmodule
