// Deadline decisions of the controller against the ages of the decode and of a queued syndrome
module cbp_formal_cutoff
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic [     15:0] start_budget,
    input logic [AGE_W-1:0] start_age,
    input logic             queue_needs,
    input logic [     15:0] queue_budget,
    input logic [     15:0] queue_share,
    input logic [AGE_W-1:0] queue_age
);

  localparam int unsigned WIDE = 20;

  typedef logic signed [WIDE-1:0] wide_t;

  logic next_open_ok;
  logic next_iter_ok;
  logic now_iter_ok;

  cbp_deadline u_deadline (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_budget(start_budget),
      .start_age(start_age),
      .queue_needs(queue_needs),
      .queue_budget(queue_budget),
      .queue_share(queue_share),
      .queue_age(queue_age),
      .next_open_ok(next_open_ok),
      .next_iter_ok(next_iter_ok),
      .now_iter_ok(now_iter_ok)
  );

  // Environment: the queued syndrome enters at age 1 and then holds still and ages
  logic             started_q = 1'b0;
  logic             prev_needs_q;
  logic [     15:0] prev_budget_q;
  logic [     15:0] prev_share_q;
  logic [AGE_W-1:0] prev_age_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    prev_needs_q <= queue_needs && rst_n;
    prev_budget_q <= queue_budget;
    prev_share_q <= queue_share;
    prev_age_q <= queue_age;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (start) assume (start_age != '0);
    if (queue_needs) assume (queue_share >= 16'(QUEUE_SHARE_MIN));
    if (queue_needs && !(started_q && prev_needs_q)) assume (queue_age == AGE_W'(1));
    if (queue_needs && started_q && prev_needs_q) begin
      assume (queue_budget == prev_budget_q);
      assume (queue_share == prev_share_q);
      assume (queue_age == age_inc(prev_age_q));
    end
  end

  // Ages and cut-offs of the decode in flight
  logic              decoding_q;
  logic  [AGE_W-1:0] own_age_q;
  wide_t             own_cutoff_q;
  wide_t             queue_cutoff;
  logic              queue_counts;
  logic              open_ok_q;
  logic              iter_ok_q;
  logic  [      2:0] recent_start_q;
  logic              settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q <= 1'b0;
      own_age_q <= '0;
      own_cutoff_q <= '0;
      open_ok_q <= 1'b0;
      iter_ok_q <= 1'b0;
      recent_start_q <= '0;
    end else begin
      recent_start_q <= {recent_start_q[1:0], start};
      own_age_q <= age_inc(own_age_q);
      open_ok_q <= next_open_ok;
      iter_ok_q <= next_iter_ok;
      if (start) begin
        decoding_q <= 1'b1;
        own_age_q <= age_inc(start_age);
        own_cutoff_q <= (start_budget >= 16'(RESERVE)) ? wide_t'(start_budget) - wide_t'(RESERVE)
            : '0;
      end
    end
  end

  // The controller decides nothing in the first cycles of a decode (its opening pass is decided
  // D_INIT - 1 cycles after the start), while the remaining cycles are still being formed
  assign settled = decoding_q && !start && recent_start_q == '0;
  assign queue_cutoff = wide_t'(queue_budget) - wide_t'(RESERVE) - wide_t'(queue_share);
  assign queue_counts = queue_needs && queue_age >= AGE_W'(2);

  // Helper invariants for the induction: the deadline unit's registers follow the ages above
  wide_t own_rem_expected_q;
  wide_t queue_rem_expected_q;

  always_ff @(posedge clk) begin
    own_rem_expected_q   <= own_cutoff_q - wide_t'(own_age_q);
    queue_rem_expected_q <= queue_cutoff - wide_t'(queue_age);
  end

  always_comb begin
    if (rst_n && started_q && decoding_q && !start) begin
      assert (u_deadline.age_q == own_age_q);
      assert (wide_t'(u_deadline.cutoff_q) == own_cutoff_q);
    end
    if (rst_n && started_q && settled) begin
      assert (wide_t'(u_deadline.own_rem_q) == own_rem_expected_q);
    end
    if (rst_n && started_q) begin
      assert (u_deadline.queue_seen_q == prev_needs_q);
      if (prev_needs_q) assert (wide_t'(u_deadline.queue_rem_q) == queue_rem_expected_q);
    end
  end

  // Each allowed step ends within the cut-offs: an opening pass in OPEN_WORST cycles from the
  // cycle it starts, an iteration in ITER_WORST, and a restart in ITER_WORST from its decision
  always_comb begin
    if (rst_n && started_q && settled) begin
      if (open_ok_q) begin
        assert (wide_t'(own_age_q) + wide_t'(OPEN_WORST) <= own_cutoff_q);
        if (queue_counts) assert (wide_t'(queue_age) + wide_t'(OPEN_WORST) <= queue_cutoff);
      end
      if (iter_ok_q) begin
        assert (wide_t'(own_age_q) + wide_t'(ITER_WORST) <= own_cutoff_q);
        if (queue_counts) assert (wide_t'(queue_age) + wide_t'(ITER_WORST) <= queue_cutoff);
      end
    end
    if (rst_n && started_q && settled && now_iter_ok) begin
      assert (wide_t'(own_age_q) + wide_t'(ITER_WORST) <= own_cutoff_q);
      if (queue_counts) assert (wide_t'(queue_age) + wide_t'(ITER_WORST) <= queue_cutoff);
    end
  end

endmodule
