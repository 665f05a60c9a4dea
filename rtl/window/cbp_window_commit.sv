// Commit engine.
// The store takes corrections and keeps the windows in flight, and the walk commits the oldest
// decided window. Here we keep the base round of each type, which moves by K in the cycle the
// commit packet is handed to the egress, the same cycle the window leaves the in-flight list.
module cbp_window_commit
  import cbp_window_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_cor_tvalid,
    output logic                  s_cor_tready,
    input  logic [    AXIS_W-1:0] s_cor_tdata,
    input  logic                  s_cor_tlast,
    input  logic [COR_USER_W-1:0] s_cor_tuser,

    cbp_window_cfg_if.commit      cfg,
    cbp_window_progress_if.commit progress,
    cbp_window_table_if.commit    table_port,
    cbp_window_row_if.user        update_port,
    cbp_window_flight_if.commit   flight,
    cbp_window_packet_if.commit   packet
);

  logic                                        head_ready;
  logic                                        head_type;
  cbp_window_flight_t                          head_window;
  logic                                        head_lost;
  logic                                        head_converged;
  logic                                        done;
  logic                                        buffer_re;
  logic                                        buffer_type;
  logic               [COL_W-1:0]              buffer_column;
  lanes_t                                      buffer_data;
  logic                                        store_busy;
  logic                                        walk_busy;
  logic                                        walk_lost;
  logic               [TYPES-1:0]              in_flight;
  logic               [TYPES-1:0][ROUND_W-1:0] base_q;
  logic               [TYPES-1:0][ROUND_W-1:0] base;
  logic               [TYPES-1:0][ROUND_W-1:0] experiment_base_q;

  // Step time. From the hand-off that ends a step, the emitter sends the type's next window
  // within 30 cycles, 16 of its own and 14 more if the other type's packet is under way. After
  // the decoder's last correction beat the engine needs LEN + (W - C) * RB + 8 cycles, behind
  // at most one commit of the other type whose correction ended 25 or more cycles earlier. A
  // step so ends within BUDGET + LEN_X + LEN_Z + 2 * W * RB + 38 cycles, inside the
  // specification's T_STEP.

  // Corrections and windows in flight
  cbp_window_commit_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .s_cor_tvalid(s_cor_tvalid),
      .s_cor_tready(s_cor_tready),
      .s_cor_tdata(s_cor_tdata),
      .s_cor_tlast(s_cor_tlast),
      .s_cor_tuser(s_cor_tuser),
      .timeout(cfg.timeout),
      .push(flight.push),
      .window(flight.window),
      .draining(flight.draining),
      .in_flight(in_flight),
      .head_ready(head_ready),
      .head_type(head_type),
      .head_window(head_window),
      .head_lost(head_lost),
      .head_converged(head_converged),
      .done(done),
      .buffer_re(buffer_re),
      .buffer_type(buffer_type),
      .buffer_column(buffer_column),
      .buffer_data(buffer_data),
      .ev_drained(cfg.ev_drained),
      .ev_timeout(cfg.ev_timeout),
      .ev_store_timeout(cfg.ev_store_timeout),
      .ev_rejected(cfg.ev_rejected),
      .ev_skipped(cfg.ev_skipped),
      .ev_unmatched(cfg.ev_unmatched),
      .ev_malformed(cfg.ev_malformed),
      .busy(store_busy)
  );

  // Table walk, ring update and packet
  cbp_window_commit_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .z(cfg.geom.z),
      .commit_length(cfg.geom.c),
      .rb(cfg.geom.rb),
      .len(cfg.geom.len),
      .head_ready(head_ready),
      .head_window(head_window),
      .head_lost(head_lost),
      .head_converged(head_converged),
      .done(done),
      .buffer_re(buffer_re),
      .buffer_type(buffer_type),
      .buffer_column(buffer_column),
      .buffer_data(buffer_data),
      .table_re(table_port.re),
      .table_type(table_port.win_type),
      .table_index(table_port.index),
      .table_entry(table_port.entry),
      .update_en(update_port.en),
      .update_type(update_port.win_type),
      .update_round(update_port.round),
      .update_row(update_port.row),
      .update_place(update_port.place),
      .update_data(update_port.data),
      .packet_valid(packet.valid),
      .packet_ready(packet.ready),
      .packet_frame(packet.frame),
      .packet_status(packet.status),
      .busy(walk_busy),
      .ev_lost(walk_lost)
  );

  // Base rounds. A type that is not decoded has committed every admitted round. The base
  // multiplexer takes a registered copy of RB != 0, because its select fans out to every bit
  // of the base on the way to the ring's room and s_rnd_tready. The copy lags a geometry write
  // by one cycle, in which both inputs are equal, since the ring is empty then and base_q
  // follows the admitted rounds.
  logic [TYPES-1:0] decoded_q;

  // The advanced base is added up a cycle ahead, because the hand-off follows m_commit_tready
  // and synthesis otherwise folds the hand-off into the adder's operand. The head window and
  // base_q hold for at least one cycle before every hand-off.
  logic [TYPES-1:0][ROUND_W-1:0] advanced_q;

  for (genvar t = 0; t < TYPES; t++) begin : g_base
    localparam logic TYPE = 1'(t);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        decoded_q[t] <= 1'b0;
        advanced_q[t] <= '0;
        base_q[t] <= '0;
        experiment_base_q[t] <= '0;
      end else begin
        decoded_q[t]  <= (cfg.geom.rb[t] != '0);
        advanced_q[t] <= base_q[t] + ROUND_W'(head_window.commit_rounds);
        if (cfg.geom.rb[t] == '0) begin
          base_q[t] <= progress.admitted;
        end else if (done && head_type == TYPE) begin
          base_q[t] <= advanced_q[t];
        end
        experiment_base_q[t] <= base[t] - progress.experiment_start;
      end
    end

    assign base[t] = decoded_q[t] ? base_q[t] : progress.admitted;
  end

  assign progress.base = base;

  // Status and events
  assign flight.in_flight = in_flight;
  assign cfg.in_flight = in_flight;
  assign cfg.base = experiment_base_q;
  assign cfg.commit_busy = store_busy | walk_busy;
  assign cfg.ev_lost = {1'b0, walk_lost};

  // The unread update port data is the ring's read data
  logic unused_update_rdata;
  assign unused_update_rdata = ^update_port.rdata;

endmodule
