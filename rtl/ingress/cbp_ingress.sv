// Syndrome ingress.
// We assemble the 12 beats of a syndrome packet into one buffer, one block row per beat, and at
// the last beat bind it to the active bank and the first beat's slot, run the tag checks, flag
// sequence gaps and detect an all-zero syndrome. The complete entry then waits on the syn
// interface with its running age until the controller takes it, and the stream stays stalled
// until the cycle after that take.
module cbp_ingress
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_syn_tvalid,
    output logic                  s_syn_tready,
    input  logic [    AXIS_W-1:0] s_syn_tdata,
    input  logic                  s_syn_tlast,
    input  logic [SYN_USER_W-1:0] s_syn_tuser,

    cbp_csr_if.ing csr,
    cbp_tbl_if.ing tbl,
    cbp_syn_if.ing syn
);

  localparam int unsigned SLOT_BIT = SEQ_W;
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(SYN_BEATS - 1);
  localparam logic [BEAT_W-1:0] BEAT_PAST = BEAT_W'(SYN_BEATS);

  // Packet assembly state
  logic                                full_q;
  logic     [    BEAT_W-1:0]           beat_q;
  logic     [SYN_USER_W-1:0]           first_user_q;
  logic                                user_changed_q;
  logic     [    MB_MAX-1:0][ZMAX-1:0] rows_q;

  // Queued entry
  cbp_job_t                            job_q;
  logic     [    MB_MAX-1:0]           row_mask_q;
  logic     [      ZMAX-1:0]           lane_mask_q;
  logic     [     AGE_W-1:0]           age_q;

  // Sequence tracking
  logic     [     SEQ_W-1:0]           prev_seq_q;
  logic                                prev_valid_q;

  logic                                accept;
  logic                                packet_end;
  logic                                first_beat;
  logic     [SYN_USER_W-1:0]           packet_user;
  logic                                user_changed;
  logic                                bound_bank;
  logic                                bound_slot;
  logic     [       Z_W-1:0]           bound_z;
  logic     [     ROW_W-1:0]           bound_mb;
  logic     [           2:0]           tag_err;
  logic                                rejected;
  logic                                seq_gap;
  logic     [    MB_MAX-1:0]           row_mask;
  logic     [      ZMAX-1:0]           lane_mask;
  logic     [    MB_MAX-1:0][ZMAX-1:0] rows_now;
  logic                                any_set;
  cbp_job_t                            job_next;

  // Only the port ready carries rst_n, so the late reset net stays off the packet end and the
  // register events. A beat seen in reset moves reset flops and the syndrome rows, which every
  // packet writes again before they are read.
  assign s_syn_tready = rst_n & ~full_q;
  assign accept = s_syn_tvalid & ~full_q;
  assign packet_end = accept & s_syn_tlast;
  assign first_beat = (beat_q == '0);

  // Tags of the packet
  assign packet_user = first_beat ? s_syn_tuser : first_user_q;
  assign user_changed = user_changed_q | (~first_beat & (s_syn_tuser != first_user_q));

  // Binding at the last beat
  assign bound_bank = tbl.active_bank;
  assign bound_slot = packet_user[SLOT_BIT];
  assign bound_z = tbl.code[bound_bank][bound_slot].z;
  assign bound_mb = tbl.code[bound_bank][bound_slot].mb;

  always_comb begin
    tag_err = '0;
    tag_err[TAG_BEAT_COUNT] = (beat_q != BEAT_LAST);
    tag_err[TAG_TUSER_CHANGE] = user_changed;
    tag_err[TAG_SLOT_INVALID] = ~tbl.slot_valid[bound_bank][bound_slot];
  end

  assign rejected = |tag_err;
  assign seq_gap  = prev_valid_q & (packet_user[SEQ_W-1:0] != prev_seq_q + 1'b1);

  // Active rows and lanes of the bound code
  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      row_mask[r] = (ROW_W'(r) < bound_mb);
    end
    for (int unsigned j = 0; j < ZMAX; j++) begin
      lane_mask[j] = (Z_W'(j) < bound_z);
    end
  end

  // All-zero test, with the last row still on the stream. A packet of the right length ends on
  // row MB_MAX - 1, and a packet of any other length is rejected, which overrides all zero.
  always_comb begin
    rows_now = rows_q;
    rows_now[MB_MAX-1] = s_syn_tdata[ZMAX-1:0];
    any_set = 1'b0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      any_set = any_set | (row_mask[r] & (|(rows_now[r] & lane_mask)));
    end
  end

  always_comb begin
    job_next = '0;
    job_next.seq = packet_user[SEQ_W-1:0];
    job_next.slot = bound_slot;
    job_next.bank = bound_bank;
    job_next.all_zero = ~rejected & ~any_set;
    job_next.rejected = rejected;
    job_next.tag_err = tag_err;
    job_next.seq_gap = seq_gap;
    job_next.settings = csr.settings;
  end

  // Beat position and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      first_user_q <= '0;
      user_changed_q <= 1'b0;
    end else if (accept) begin
      if (first_beat) begin
        first_user_q <= s_syn_tuser;
      end
      if (s_syn_tlast) begin
        beat_q <= '0;
        user_changed_q <= 1'b0;
      end else begin
        beat_q <= (beat_q == BEAT_PAST) ? BEAT_PAST : beat_q + 1'b1;
        user_changed_q <= user_changed;
      end
    end
  end

  // Syndrome buffer, beats past the twelfth are dropped
  always_ff @(posedge clk) begin
    if (accept && beat_q < BEAT_PAST) begin
      rows_q[beat_q] <= s_syn_tdata[ZMAX-1:0];
    end
  end

  // Queued entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
      job_q <= '0;
      row_mask_q <= '0;
      lane_mask_q <= '0;
      age_q <= '0;
    end else begin
      if (packet_end) begin
        full_q <= 1'b1;
        job_q <= job_next;
        row_mask_q <= row_mask;
        lane_mask_q <= lane_mask;
        age_q <= age_inc('0);
      end else begin
        if (syn.take) begin
          full_q <= 1'b0;
        end
        if (full_q) begin
          age_q <= age_inc(age_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_seq_q   <= '0;
      prev_valid_q <= 1'b0;
    end else if (packet_end) begin
      prev_seq_q   <= packet_user[SEQ_W-1:0];
      prev_valid_q <= 1'b1;
    end
  end

  // Entry towards the controller and the check-node array
  assign syn.valid = full_q;
  assign syn.job   = job_q;
  assign syn.age   = age_q;

  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      syn.syndrome[r] = row_mask_q[r] ? (rows_q[r] & lane_mask_q) : '0;
    end
  end

  // Bank lock and register events
  assign tbl.ing_ref_valid = full_q;
  assign tbl.ing_ref_bank = job_q.bank;

  assign csr.ev_syndrome = packet_end;
  assign csr.ev_tag = packet_end & rejected;
  assign csr.ev_tag_err = (packet_end & rejected) ? tag_err : '0;
  assign csr.ev_seq_gap = packet_end & seq_gap;
  assign csr.queued = full_q;

endmodule
