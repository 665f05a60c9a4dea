// Correction intake and the list of windows in flight.
// Every correction beat is registered once and then handled here, so s_cor_tready depends on
// reset only. The first beat's sequence number picks the window in flight that takes it, and
// the beats go into that type's own buffer, so a correction is stored while the other type's
// buffer is being walked. Each window ends as ready or lost, and the walk takes the oldest. A
// window's timer runs until its correction ends, so a correction that never ends loses its window
// at the time-out and the rest of it is drained.
module cbp_window_commit_store
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the lanes, the status bits and the sequence number of a beat are used.
    input  logic                  s_cor_tvalid,
    output logic                  s_cor_tready,
    input  logic [    AXIS_W-1:0] s_cor_tdata,
    input  logic                  s_cor_tlast,
    input  logic [COR_USER_W-1:0] s_cor_tuser,
    // verilator lint_on UNUSEDSIGNAL

    input logic [TIMEOUT_W-1:0] timeout,

    // Windows from the emitter
    input  logic                           push,
    input  cbp_window_flight_t             window,
    input  logic                           draining,
    output logic               [TYPES-1:0] in_flight,

    // Oldest window to the walk
    output logic               head_ready,
    output logic               head_type,
    output cbp_window_flight_t head_window,
    output logic               head_lost,
    output logic               head_converged,
    input  logic               done,

    // Buffer read, data in the next cycle
    input  logic               buffer_re,
    input  logic               buffer_type,
    input  logic   [COL_W-1:0] buffer_column,
    output lanes_t             buffer_data,

    // Events
    output logic ev_drained,
    output logic ev_timeout,
    output logic ev_store_timeout,
    output logic ev_rejected,
    output logic ev_skipped,
    output logic ev_unmatched,
    output logic ev_malformed,
    output logic busy
);

  localparam int unsigned ELAPSED_W = TIMEOUT_W + 1;
  localparam logic [ELAPSED_W-1:0] STORE_GRACE = ELAPSED_W'(COR_COLS);
  localparam logic [COL_W-1:0] STATUS_BEAT = COL_W'(COR_COLS);
  localparam logic [COL_W-1:0] BEATS_SAT = '1;

  typedef enum logic [1:0] {
    ENTRY_EMPTY,
    ENTRY_WAIT,
    ENTRY_STORE,
    ENTRY_DECIDED
  } entry_e;

  // Registered correction beat
  logic                                              cor_valid_q;
  lanes_t                                            cor_lanes_q;
  logic                                              cor_converged_q;
  logic                                              cor_rejected_q;
  logic                                              cor_last_q;
  logic               [    SEQ_W-1:0]                cor_seq_q;
  logic                                              cor_draining_q;

  // Correction in progress
  logic                                              open_q;
  logic                                              open_take_q;
  logic                                              open_type_q;
  logic               [    COL_W-1:0]                beats_q;

  // Windows in flight, one per type
  entry_e             [    TYPES-1:0]                state_q;
  cbp_window_flight_t [    TYPES-1:0]                window_q;
  logic               [    TYPES-1:0][ELAPSED_W-1:0] elapsed_q;
  logic               [    TYPES-1:0]                lost_q;
  logic               [    TYPES-1:0]                converged_q;
  logic                                              older_q;

  logic                                              buffer_type_q;
  lanes_t             [    TYPES-1:0]                buffer_rdata;

  logic                                              first;
  logic               [    COL_W-1:0]                beat_index;
  logic               [    TYPES-1:0]                match;
  logic                                              take;
  logic                                              take_type;
  logic                                              taking;
  logic                                              store_type;
  logic                                              store_end;
  logic                                              well_formed;
  logic                                              skip;
  logic                                              timeout_type;
  logic                                              timeout_fire;
  logic               [ELAPSED_W-1:0]                store_limit;
  logic               [    TYPES-1:0]                store_late;
  logic                                              store_timeout;
  logic                                              push_type;
  logic                                              other_kept;

  // Input register
  assign s_cor_tready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cor_valid_q <= 1'b0;
      cor_lanes_q <= '0;
      cor_converged_q <= 1'b0;
      cor_rejected_q <= 1'b0;
      cor_last_q <= 1'b0;
      cor_seq_q <= '0;
      cor_draining_q <= 1'b0;
    end else begin
      cor_valid_q <= s_cor_tvalid;
      cor_lanes_q <= s_cor_tdata[LANES-1:0];
      cor_converged_q <= s_cor_tdata[COR_CONVERGED];
      cor_rejected_q <= s_cor_tdata[COR_REJECTED];
      cor_last_q <= s_cor_tlast;
      cor_seq_q <= s_cor_tuser[SEQ_W-1:0];
      cor_draining_q <= draining;
    end
  end

  // Matching at the first beat
  assign first = cor_valid_q & ~open_q;
  assign beat_index = open_q ? beats_q : '0;

  for (genvar t = 0; t < TYPES; t++) begin : g_match
    assign match[t] = first & ~cor_draining_q & (state_q[t] == ENTRY_WAIT) &
        (window_q[t].seq == cor_seq_q);
  end

  assign take = |match;
  assign take_type = match[older_q] ? older_q : ~older_q;
  assign taking = take | (cor_valid_q & open_q & open_take_q);
  assign store_type = first ? take_type : open_type_q;
  assign store_end = taking & cor_last_q;
  assign well_formed = (beat_index == STATUS_BEAT);

  // Taking the younger window's correction skips the older one
  assign skip = take & (older_q != take_type) & (state_q[older_q] == ENTRY_WAIT);

  // Time-out of the oldest window without a correction. A beat registered in this cycle was
  // accepted one cycle ago, so the window is lost once its age passes TIMEOUT here.
  assign timeout_type = (state_q[older_q] == ENTRY_WAIT) ? older_q : ~older_q;
  assign timeout_fire = (state_q[timeout_type] == ENTRY_WAIT) &
      (elapsed_q[timeout_type] > ELAPSED_W'(timeout)) & ~match[timeout_type] &
      ~(skip & (timeout_type == older_q));

  // Time-out of a taken correction whose tlast is late, with 24 cycles of grace for its beats.
  // Only one correction is stored at a time, so at most one type fires here.
  assign store_limit = ELAPSED_W'(timeout) + STORE_GRACE;

  for (genvar t = 0; t < TYPES; t++) begin : g_late
    assign store_late[t] = (state_q[t] == ENTRY_STORE) & (elapsed_q[t] > store_limit) &
        ~(store_end & (store_type == 1'(t)));
  end

  assign store_timeout = |store_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_take_q <= 1'b0;
      open_type_q <= 1'b0;
      beats_q <= '0;
    end else begin
      if (cor_valid_q) begin
        if (first) begin
          open_take_q <= take;
          open_type_q <= take_type;
        end
        open_q  <= ~cor_last_q;
        beats_q <= cor_last_q ? '0 : (beat_index == BEATS_SAT) ? BEATS_SAT : beat_index + 1'b1;
      end

      // The rest of a timed-out correction is drained
      if (store_timeout) begin
        open_take_q <= 1'b0;
      end
    end
  end

  // Window list
  assign push_type  = window.win_type;
  assign other_kept = (state_q[~push_type] != ENTRY_EMPTY) & ~(done & (older_q == ~push_type));

  for (genvar t = 0; t < TYPES; t++) begin : g_entry
    localparam logic TYPE = 1'(t);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[t] <= ENTRY_EMPTY;
        window_q[t] <= '0;
        elapsed_q[t] <= '0;
        lost_q[t] <= 1'b0;
        converged_q[t] <= 1'b0;
      end else if (push && push_type == TYPE) begin
        state_q[t] <= ENTRY_WAIT;
        window_q[t] <= window;
        elapsed_q[t] <= ELAPSED_W'(1);
        lost_q[t] <= 1'b0;
        converged_q[t] <= 1'b0;
      end else if (done && older_q == TYPE) begin
        state_q[t] <= ENTRY_EMPTY;
      end else begin
        if ((state_q[t] == ENTRY_WAIT || state_q[t] == ENTRY_STORE) && !(&elapsed_q[t])) begin
          elapsed_q[t] <= elapsed_q[t] + 1'b1;
        end
        if (match[t]) begin
          state_q[t] <= ENTRY_STORE;
        end else if ((skip && older_q == TYPE) || (timeout_fire && timeout_type == TYPE) ||
                     store_late[t]) begin
          state_q[t] <= ENTRY_DECIDED;
          lost_q[t]  <= 1'b1;
        end
        if (store_end && store_type == TYPE) begin
          state_q[t] <= ENTRY_DECIDED;
          lost_q[t] <= ~well_formed | cor_rejected_q;
          converged_q[t] <= well_formed & ~cor_rejected_q & cor_converged_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= 1'b0;
    end else if (push) begin
      older_q <= other_kept ? ~push_type : push_type;
    end else if (done) begin
      older_q <= ~older_q;
    end
  end

  for (genvar t = 0; t < TYPES; t++) begin : g_in_flight
    assign in_flight[t] = (state_q[t] != ENTRY_EMPTY);
  end

  assign head_ready = (state_q[older_q] == ENTRY_DECIDED);
  assign head_type = older_q;
  assign head_window = window_q[older_q];
  assign head_lost = lost_q[older_q];
  assign head_converged = converged_q[older_q];

  // Correction buffers, one per type
  for (genvar t = 0; t < TYPES; t++) begin : g_buffer
    localparam logic TYPE = 1'(t);

    cbp_ram_1r1w #(
        .DEPTH(COR_COLS),
        .WIDTH(LANES)
    ) u_buffer (
        .clk(clk),
        .re(buffer_re && buffer_type == TYPE),
        .raddr(buffer_column),
        .rdata(buffer_rdata[t]),
        .we(taking && store_type == TYPE && beat_index < COL_W'(COR_COLS)),
        .waddr(beat_index),
        .wdata(cor_lanes_q)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_type_q <= 1'b0;
    end else if (buffer_re) begin
      buffer_type_q <= buffer_type;
    end
  end

  assign buffer_data = buffer_rdata[buffer_type_q];

  // Events
  assign ev_drained = first & ~take;
  assign ev_unmatched = first & ~take & ~cor_draining_q;
  assign ev_skipped = skip;
  assign ev_timeout = timeout_fire;
  assign ev_store_timeout = store_timeout;
  assign ev_rejected = store_end & well_formed & cor_rejected_q;
  assign ev_malformed = store_end & ~well_formed;
  assign busy = open_q & open_take_q;

endmodule
