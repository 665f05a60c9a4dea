// Assertions on the detector ring, bound into cbp_window_ring. The checker keeps a shadow of the
// ring indexed by round and row rather than by physical row, so a read that returns another
// round's row shows up as a data mismatch.
module cbp_window_ring_chk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   TYPES-1:0][   RB_W-1:0] rb,
    input logic [ ROUND_W-1:0]              admitted,
    input logic [   TYPES-1:0][ROUND_W-1:0] base,
    input logic [ROUNDS_W-1:0]              rounds,
    input logic                             room,

    input logic                    write_en,
    input logic                    write_type,
    input logic   [RING_ROW_W-1:0] write_round,
    input logic   [      RB_W-1:0] write_row,
    input logic   [RING_ROW_W-1:0] write_given_place,
    input lanes_t                  write_data,

    input logic                    read_en,
    input logic                    read_type,
    input logic   [RING_ROW_W-1:0] read_round,
    input logic   [      RB_W-1:0] read_row,
    input logic   [RING_ROW_W-1:0] read_given_place,
    input lanes_t                  read_data,

    input logic                    update_en,
    input logic                    update_type,
    input logic   [RING_ROW_W-1:0] update_round,
    input logic   [      RB_W-1:0] update_row,
    input logic   [RING_ROW_W-1:0] update_given_place,
    input lanes_t                  update_data
);

  localparam int unsigned ROUND_SLOTS = 1 << RING_ROW_W;

  lanes_t [TYPES-1:0][ROUND_SLOTS-1:0][RB_MAX-1:0] shadow;
  lanes_t read_expected;
  logic reset_seen;

  // Rounds of a type that are admitted and not yet committed
  function automatic int held(input int t);
    logic [ROUNDS_W-1:0] distance;
    distance = admitted[ROUNDS_W-1:0] - base[t][ROUNDS_W-1:0];
    return (rb[t] == '0) ? 0 : int'(distance);
  endfunction

  function automatic logic live(input int t, input logic [RING_ROW_W-1:0] round);
    return int'(RING_ROW_W'(round - base[t][RING_ROW_W-1:0])) < held(t);
  endfunction

  function automatic int physical(input int t, input logic [RING_ROW_W-1:0] round,
                                  input logic [RB_W-1:0] row);
    return (int'(round) * int'(rb[t]) + int'(row)) % RING_ROWS;
  endfunction

  int capacity;
  int write_place;
  int read_place;
  int update_place;

  always_comb begin
    int rb_max;
    rb_max = (rb[TYPE_X] > rb[TYPE_Z]) ? int'(rb[TYPE_X]) : int'(rb[TYPE_Z]);
    capacity = (rb_max == 0 || rb_max > RB_MAX) ? 0 : RING_ROWS / rb_max;
    write_place = physical(int'(write_type), write_round, write_row);
    read_place = physical(int'(read_type), read_round, read_row);
    update_place = physical(int'(update_type), update_round, update_row);
  end

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      for (int t = 0; t < TYPES; t++) begin
        for (int r = 0; r < ROUND_SLOTS; r++) begin
          shadow[t][r] <= '0;
        end
      end
    end else begin
      if (write_en && write_row < RB_W'(RB_MAX)) begin
        shadow[write_type][write_round][write_row] <= write_data;
      end
      if (update_en && update_row < RB_W'(RB_MAX)) begin
        shadow[update_type][update_round][update_row] <=
            shadow[update_type][update_round][update_row] ^ update_data;
      end
    end
    if (read_en && read_row < RB_W'(RB_MAX)) begin
      read_expected <= shadow[read_type][read_round][read_row];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Capacity
  a_rounds_within_capacity :
  assert property (disable iff (!rst_n) int'(rounds) <= capacity);
  a_room :
  assert property (disable iff (!rst_n) room == (int'(rounds) < capacity));

  // Ports address rows of their type
  a_write_row :
  assert property (disable iff (!rst_n) write_en |-> write_row < rb[write_type]);
  a_read_row :
  assert property (disable iff (!rst_n) read_en |-> read_row < rb[read_type]);
  a_update_row :
  assert property (disable iff (!rst_n) update_en |-> update_row < rb[update_type]);

  // Each user counts the place it gives the ring on its own
  a_write_place :
  assert property (disable iff (!rst_n) write_en |-> int'(write_given_place) == write_place);
  a_read_place :
  assert property (disable iff (!rst_n) read_en |-> int'(read_given_place) == read_place);
  a_update_place :
  assert property (disable iff (!rst_n) update_en |-> int'(update_given_place) == update_place);

  // A write fills a free round, reads and updates touch rounds in the ring
  a_write_free :
  assert property (disable iff (!rst_n) write_en |-> !live(int'(write_type), write_round));
  a_read_live :
  assert property (disable iff (!rst_n) read_en |-> live(int'(read_type), read_round));
  a_update_live :
  assert property (disable iff (!rst_n) update_en |-> live(int'(update_type), update_round));

  // Ports that meet on one row in one cycle
  a_write_update_apart :
  assert property (disable iff (!rst_n) write_en && update_en && write_type == update_type
                   |-> write_place != update_place);
  a_read_not_written :
  assert property (disable iff (!rst_n) write_en && read_en && write_type == read_type
                   |-> write_place != read_place);
  a_read_not_updated :
  assert property (disable iff (!rst_n) update_en && read_en && update_type == read_type
                   |-> update_place != read_place);

  // Read data against the shadow
  a_read_data :
  assert property (disable iff (!rst_n || reset_seen) read_en |=> read_data == read_expected);

  // Antecedents
  a_write_row_antecedent :
  cover property (disable iff (!rst_n) write_en);
  a_read_row_antecedent :
  cover property (disable iff (!rst_n) read_en);
  a_update_row_antecedent :
  cover property (disable iff (!rst_n) update_en);
  a_write_place_antecedent :
  cover property (disable iff (!rst_n) write_en);
  a_read_place_antecedent :
  cover property (disable iff (!rst_n) read_en);
  a_update_place_antecedent :
  cover property (disable iff (!rst_n) update_en);
  a_write_free_antecedent :
  cover property (disable iff (!rst_n) write_en);
  a_read_live_antecedent :
  cover property (disable iff (!rst_n) read_en);
  a_update_live_antecedent :
  cover property (disable iff (!rst_n) update_en);
  a_write_update_apart_antecedent :
  cover property (disable iff (!rst_n) write_en && update_en && write_type == update_type);
  a_read_not_written_antecedent :
  cover property (disable iff (!rst_n) write_en && read_en && write_type == read_type);
  a_read_not_updated_antecedent :
  cover property (disable iff (!rst_n) update_en && read_en && update_type == read_type);
  a_read_data_antecedent :
  cover property (disable iff (!rst_n || reset_seen) read_en);

  // Six bits of the round counts give the exact count of rounds held
  logic unused_bits;
  assign unused_bits = ^{admitted[ROUND_W-1:ROUNDS_W], base[TYPE_X][ROUND_W-1:ROUNDS_W],
                         base[TYPE_Z][ROUND_W-1:ROUNDS_W]};

endmodule
