// Commit table walk, ring update and commit packet.
// We take the oldest decided window and, unless it was lost, walk its type's table one entry
// per cycle: table read (two cycles), buffer read of the source column, rotation, and XOR into
// one of the 12 boundary or 24 frame accumulators. Once the pipeline is empty the boundary rows
// of window rounds C to R - 1 are XORed into the ring one per cycle, and the frame accumulators
// go to the egress as the commit packet.
module cbp_window_commit_walk
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Geometry
    input logic [  Z_W-1:0]            z,
    input logic [WIN_W-1:0]            commit_length,
    input logic [TYPES-1:0][ RB_W-1:0] rb,
    input logic [TYPES-1:0][LEN_W-1:0] len,

    // Oldest decided window
    input  logic               head_ready,
    input  cbp_window_flight_t head_window,
    input  logic               head_lost,
    input  logic               head_converged,
    output logic               done,

    // Correction buffer read
    output logic               buffer_re,
    output logic               buffer_type,
    output logic   [COL_W-1:0] buffer_column,
    input  lanes_t             buffer_data,

    // Commit table read
    output logic                          table_re,
    output logic                          table_type,
    output logic              [LEN_W-1:0] table_index,
    // verilator lint_off UNUSEDSIGNAL
    // The register file refuses an enable while any used entry has a nonzero top field.
    input  cbp_window_entry_t             table_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Ring update
    output logic                    update_en,
    output logic                    update_type,
    output logic   [RING_ROW_W-1:0] update_round,
    output logic   [      RB_W-1:0] update_row,
    output logic   [RING_ROW_W-1:0] update_place,
    output lanes_t                  update_data,

    // Commit packet
    output logic                                  packet_valid,
    input  logic                                  packet_ready,
    output lanes_t             [FRAME_BLOCKS-1:0] packet_frame,
    output cbp_window_status_t                    packet_status,

    output logic busy,
    output logic ev_lost
);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_WALK,
    STEP_SETTLE,
    STEP_UPDATE,
    STEP_HANDOFF
  } step_e;

  // Commit in progress
  step_e                                       step_q;
  cbp_window_flight_t                          window_q;
  logic                                        lost_q;
  logic                                        converged_q;
  logic               [        LEN_W-1:0]      index_q;
  logic               [        WIN_W-1:0]      update_round_q;
  logic               [         RB_W-1:0]      update_row_q;
  logic               [       BEAT_W-1:0]      boundary_index_q;
  logic               [   RING_ROW_W-1:0]      update_place_q;

  // Walk pipeline
  logic                                        request_valid_q;
  logic                                        read_valid_q;
  logic                                        rotate_valid_q;
  logic                                        rotate_kind_q;
  logic               [     TARGET_W-1:0]      rotate_target_q;
  logic               [      SHIFT_W-1:0]      rotate_shift_q;
  logic                                        add_valid_q;
  logic                                        add_kind_q;
  logic               [     TARGET_W-1:0]      add_target_q;
  lanes_t                                      add_data_q;

  // Accumulators
  lanes_t             [BOUNDARY_ROWS-1:0]      boundary_q;
  lanes_t             [ FRAME_BLOCKS-1:0]      frame_q;

  logic               [        LEN_W-1:0]      table_len;
  logic               [         RB_W-1:0]      type_rb;
  logic                                        entry_used;
  logic                                        pipeline_empty;
  logic                                        update_last;
  logic                                        capture;
  logic               [       BEAT_W-1:0]      add_boundary;
  logic               [        LANES-1:0][0:0] rotated;

  assign table_len = len[window_q.win_type];
  assign type_rb = rb[window_q.win_type];
  assign pipeline_empty = ~request_valid_q & ~read_valid_q & ~rotate_valid_q & ~add_valid_q;
  assign update_last = (update_round_q + 1'b1 == window_q.real_rounds) &
      (update_row_q + 1'b1 == type_rb);
  assign done = (step_q == STEP_HANDOFF) & packet_ready;
  assign capture = (step_q == STEP_IDLE) & head_ready;

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      window_q <= '0;
      lost_q <= 1'b0;
      converged_q <= 1'b0;
      index_q <= '0;
      update_round_q <= '0;
      update_row_q <= '0;
      boundary_index_q <= '0;
      update_place_q <= '0;
    end else begin
      case (step_q)
        STEP_IDLE: begin
          if (head_ready) begin
            window_q <= head_window;
            lost_q <= head_lost;
            converged_q <= head_converged;
            index_q <= '0;
            update_round_q <= commit_length;
            update_row_q <= '0;
            boundary_index_q <= BEAT_W'(commit_length * rb[head_window.win_type]);
            update_place_q <= RING_ROW_W'((head_window.base[RING_ROW_W-1:0] +
                RING_ROW_W'(commit_length)) * RING_ROW_W'(rb[head_window.win_type]));
            if (head_lost) begin
              step_q <= STEP_HANDOFF;
            end else if (len[head_window.win_type] == '0) begin
              step_q <= STEP_SETTLE;
            end else begin
              step_q <= STEP_WALK;
            end
          end
        end
        STEP_WALK: begin
          index_q <= index_q + 1'b1;
          if (index_q + 1'b1 == table_len) begin
            step_q <= STEP_SETTLE;
          end
        end
        STEP_SETTLE: begin
          if (pipeline_empty) begin
            step_q <= (window_q.real_rounds > commit_length) ? STEP_UPDATE : STEP_HANDOFF;
          end
        end
        STEP_UPDATE: begin
          boundary_index_q <= boundary_index_q + 1'b1;
          update_place_q   <= update_place_q + 1'b1;
          if (update_row_q + 1'b1 == type_rb) begin
            update_row_q   <= '0;
            update_round_q <= update_round_q + 1'b1;
          end else begin
            update_row_q <= update_row_q + 1'b1;
          end
          if (update_last) begin
            step_q <= STEP_HANDOFF;
          end
        end
        STEP_HANDOFF: begin
          if (packet_ready) begin
            step_q <= STEP_IDLE;
          end
        end
        default: step_q <= STEP_IDLE;
      endcase
    end
  end

  // Table read
  assign table_re = (step_q == STEP_WALK);
  assign table_type = window_q.win_type;
  assign table_index = index_q;

  // Entries of rounds past the final round are read but not applied
  assign entry_used = read_valid_q & (table_entry.round < window_q.commit_rounds);
  assign buffer_re = entry_used;
  assign buffer_type = window_q.win_type;
  assign buffer_column = table_entry.source;

  cbp_rotator #(
      .W(1)
  ) u_rotator (
      .in_lanes(buffer_data),
      .amount(rotate_shift_q),
      .z(z),
      .neutral(1'b0),
      .out_lanes(rotated)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      rotate_valid_q <= 1'b0;
      rotate_kind_q <= 1'b0;
      rotate_target_q <= '0;
      rotate_shift_q <= '0;
      add_valid_q <= 1'b0;
      add_kind_q <= 1'b0;
      add_target_q <= '0;
      add_data_q <= '0;
    end else begin
      request_valid_q <= table_re;
      read_valid_q <= request_valid_q;
      rotate_valid_q <= entry_used;
      rotate_kind_q <= table_entry.kind;
      rotate_target_q <= table_entry.target;
      rotate_shift_q <= table_entry.shift;
      add_valid_q <= rotate_valid_q;
      add_kind_q <= rotate_kind_q;
      add_target_q <= rotate_target_q;
      add_data_q <= rotated;
    end
  end

  // Accumulate, and clear when the next window is taken. Clearing at the hand-off instead would
  // hang 2,304 flops on the egress ready, which follows m_commit_tready in the same cycle.
  assign add_boundary = add_target_q[BEAT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || capture) begin
      boundary_q <= '0;
      frame_q <= '0;
    end else if (add_valid_q) begin
      if (add_kind_q == KIND_FRAME) begin
        frame_q[add_target_q] <= frame_q[add_target_q] ^ add_data_q;
      end else begin
        boundary_q[add_boundary] <= boundary_q[add_boundary] ^ add_data_q;
      end
    end
  end

  // Ring update
  assign update_en = (step_q == STEP_UPDATE);
  assign update_type = window_q.win_type;
  assign update_round = window_q.base[RING_ROW_W-1:0] + RING_ROW_W'(update_round_q);
  assign update_row = update_row_q;
  assign update_place = update_place_q;
  assign update_data = boundary_q[boundary_index_q];

  // Commit packet
  assign packet_valid = rst_n & (step_q == STEP_HANDOFF);
  assign packet_frame = frame_q;

  always_comb begin
    packet_status = '0;
    packet_status.seq = window_q.seq;
    packet_status.win_type = window_q.win_type;
    packet_status.converged = converged_q & ~lost_q;
    packet_status.final_commit = window_q.final_commit;
    packet_status.lost = lost_q;
    packet_status.rounds = window_q.commit_rounds;
    packet_status.first_round = window_q.first_round;
  end

  assign busy = (step_q != STEP_IDLE);
  assign ev_lost = done & lost_q;

endmodule
