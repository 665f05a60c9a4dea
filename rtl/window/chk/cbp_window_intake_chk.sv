// Assertions on the round intake, bound into cbp_window_intake. The checker keeps its own count
// of beats and rows per round and its own copy of the previous outcomes.
module cbp_window_intake_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  s_rnd_tvalid,
    input logic                  s_rnd_tready,
    input logic [    AXIS_W-1:0] s_rnd_tdata,
    input logic                  s_rnd_tlast,
    input logic [RND_USER_W-1:0] s_rnd_tuser,

    input logic                              enabled,
    input cbp_window_geom_t                  geom,
    input logic                              experiment_open,
    input logic                              ev_round_length,
    input logic             [   ROUND_W-1:0] admitted,
    input logic             [  ROUNDS_W-1:0] rounds,
    input logic                              room,
    input logic                              final_valid,
    input logic             [   ROUND_W-1:0] final_round,
    input logic                              write_en,
    input logic                              write_type,
    input logic             [RING_ROW_W-1:0] write_round,
    input logic             [      RB_W-1:0] write_row,
    input lanes_t                            write_data
);

  localparam int unsigned COUNT_W = 4;

  // Reference state of the round in progress
  logic                             in_round;
  logic                             padding;
  logic   [COUNT_W-1:0]             beats_q;
  logic   [COUNT_W-1:0]             writes_q;
  logic                             first_q;
  logic                             final_q;
  lanes_t [  TYPES-1:0][RB_MAX-1:0] outcomes;

  logic                             beat;
  logic                             first_beat;
  logic   [COUNT_W-1:0]             beats_now;
  logic   [  COUNT_W:0]             beats_after;
  logic   [COUNT_W-1:0]             writes_now;
  logic   [COUNT_W-1:0]             total;
  logic                             round_first;
  logic                             round_final;
  logic                             data_write;
  logic                             pad_write;
  logic                             complete;
  logic                             short_round;
  logic                             place_type;
  int                               place_row;
  lanes_t                           lane_mask;
  lanes_t                           outcome;
  lanes_t                           expected;
  int                               capacity;

  assign beat = rst_n && s_rnd_tvalid && s_rnd_tready;
  assign first_beat = beat && !in_round;
  assign beats_now = in_round ? beats_q : '0;

  // Rounds can run past 15 beats, so the count saturates and this beat is added one bit wider
  assign beats_after = (COUNT_W + 1)'(beats_now) + 1'b1;
  assign writes_now = in_round ? writes_q : '0;
  assign total = COUNT_W'(geom.rb[TYPE_X]) + COUNT_W'(geom.rb[TYPE_Z]);
  assign round_first = in_round ? first_q : !experiment_open;
  assign round_final = in_round ? final_q : s_rnd_tuser[RND_FINAL];
  assign data_write = beat && (beats_now < total);
  assign pad_write = padding && (writes_now < total);
  assign short_round = beat && s_rnd_tlast && (beats_after < (COUNT_W + 1)'(total));
  assign complete = (beat && s_rnd_tlast && !short_round)
      || (padding && (writes_now + 1'b1 >= total));

  // Row of the n-th write of a round: X rows first, then Z rows
  always_comb begin
    int n;
    int rb_x;
    n = int'(writes_now);
    rb_x = int'(geom.rb[TYPE_X]);
    place_type = (n < rb_x) ? 1'(TYPE_X) : 1'(TYPE_Z);
    place_row = (n < rb_x) ? n : n - rb_x;
  end

  // Expected detector row
  always_comb begin
    logic   masked;
    lanes_t stored;
    for (int i = 0; i < LANES; i++) begin
      lane_mask[i] = i < int'(geom.z);
    end
    outcome = s_rnd_tdata[LANES-1:0] & lane_mask;
    stored  = (place_row < RB_MAX) ? outcomes[place_type][place_row] : '0;
    masked  = 1'b0;
    if (round_first && geom.first_mask[place_type]) masked = 1'b1;
    if (round_final && geom.final_mask[place_type]) masked = 1'b1;
    if (!data_write || masked) begin
      expected = '0;
    end else if (round_first) begin
      expected = outcome;
    end else begin
      expected = outcome ^ stored;
    end
  end

  // Rounds the ring holds for the larger row count
  always_comb begin
    int rb_max;
    rb_max   = (geom.rb[TYPE_X] > geom.rb[TYPE_Z]) ? int'(geom.rb[TYPE_X]) : int'(geom.rb[TYPE_Z]);
    capacity = (rb_max == 0) ? 0 : RING_ROWS / rb_max;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_round <= 1'b0;
      padding  <= 1'b0;
      beats_q  <= '0;
      writes_q <= '0;
      first_q  <= 1'b0;
      final_q  <= 1'b0;
      outcomes <= '0;
    end else begin
      if (first_beat) begin
        in_round <= 1'b1;
        first_q  <= round_first;
        final_q  <= round_final;
      end
      if (beat) beats_q <= (beats_now == '1) ? beats_now : beats_now + 1'b1;
      if (data_write || pad_write) writes_q <= writes_now + 1'b1;
      else if (first_beat) writes_q <= '0;
      if (data_write && place_row < RB_MAX) outcomes[place_type][place_row] <= outcome;
      if (short_round) padding <= 1'b1;
      if (complete) begin
        in_round <= 1'b0;
        padding  <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Stream rules
  a_tready_low_in_reset :
  assert property (!rst_n |-> !s_rnd_tready);
  a_tvalid_held :
  assert property (disable iff (!rst_n) s_rnd_tvalid && !s_rnd_tready |=> s_rnd_tvalid && $stable(
      s_rnd_tdata
  ) && $stable(
      s_rnd_tlast
  ) && $stable(
      s_rnd_tuser
  ));
  a_later_beats_taken :
  assert property (disable iff (!rst_n) in_round && !padding |-> s_rnd_tready);

  // Admission
  a_first_beat_allowed :
  assert property (disable iff (!rst_n) first_beat |-> enabled && room
                   && (int'(rounds) < capacity));
  a_new_experiment_waits :
  assert property (disable iff (!rst_n) first_beat && !experiment_open |-> rounds == '0);
  a_first_opens_experiment :
  assert property (disable iff (!rst_n) first_beat && s_rnd_tuser[RND_FIRST] |-> !experiment_open);

  // Every round is written row for row and then admitted once
  a_write_when :
  assert property (disable iff (!rst_n) write_en == (data_write || pad_write));
  a_write_where :
  assert property (disable iff (!rst_n) write_en |-> write_type == place_type
                   && int'(write_row) == place_row && write_round == admitted[RING_ROW_W-1:0]);
  a_write_data :
  assert property (disable iff (!rst_n) write_en |-> write_data == expected);
  a_padding_writes :
  assert property (disable iff (!rst_n) padding |-> write_en);
  a_admitted_on_completion :
  assert property (disable iff (!rst_n) complete |=> admitted == $past(admitted) + 1'b1);
  a_admitted_only_on_completion :
  assert property (disable iff (!rst_n) !complete |=> admitted == $past(admitted));
  a_final_recorded :
  assert property (disable iff (!rst_n) complete && round_final |=> final_valid
                   && final_round == $past(
      admitted
  ));

  // Wrong round lengths
  a_length_flag :
  assert property (disable iff (!rst_n) beat && s_rnd_tlast |=> ev_round_length == $past(
      beats_after != (COUNT_W + 1)'(total)
  ));

  // Antecedents
  a_tready_low_in_reset_antecedent :
  cover property (!rst_n);
  a_tvalid_held_antecedent :
  cover property (disable iff (!rst_n) s_rnd_tvalid && !s_rnd_tready);
  a_later_beats_taken_antecedent :
  cover property (disable iff (!rst_n) in_round && !padding);
  a_first_beat_allowed_antecedent :
  cover property (disable iff (!rst_n) first_beat);
  a_new_experiment_waits_antecedent :
  cover property (disable iff (!rst_n) first_beat && !experiment_open);
  a_first_opens_experiment_antecedent :
  cover property (disable iff (!rst_n) first_beat && s_rnd_tuser[RND_FIRST]);
  a_write_where_antecedent :
  cover property (disable iff (!rst_n) write_en);
  a_write_data_antecedent :
  cover property (disable iff (!rst_n) write_en);
  a_padding_writes_antecedent :
  cover property (disable iff (!rst_n) padding);
  a_admitted_on_completion_antecedent :
  cover property (disable iff (!rst_n) complete);
  a_admitted_only_on_completion_antecedent :
  cover property (disable iff (!rst_n) !complete);
  a_final_recorded_antecedent :
  cover property (disable iff (!rst_n) complete && round_final);
  a_length_flag_antecedent :
  cover property (disable iff (!rst_n) beat && s_rnd_tlast);

  // Settings and lanes the intake does not use
  logic unused_fields;
  assign unused_fields = ^{geom.w, geom.c, geom.slot, geom.len};

  if (LANES < AXIS_W) begin : g_unused_lanes
    logic unused_lanes;
    assign unused_lanes = ^s_rnd_tdata[AXIS_W-1:LANES];
  end

endmodule
