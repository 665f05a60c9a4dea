// Correction intake.
// Corrections and exports are framed and stored by the two framers below. In the cycle a good
// status beat is accepted we match its seq against the syndrome queue, capture the settings and
// classify the entry, and the oldest undispatched entry goes to the egress, or to the engine and
// the egress together, from two cycles later. Entries keep their bank for the load hold-off
// until their status beat leaves on m_cor, and then free their syndrome entries in order.
module cbp_lsd_intake
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_cor_tvalid,
    output logic                  s_cor_tready,
    input  logic [    AXIS_W-1:0] s_cor_tdata,
    input  logic                  s_cor_tlast,
    input  logic [COR_USER_W-1:0] s_cor_tuser,

    input  logic                  s_post_tvalid,
    output logic                  s_post_tready,
    input  logic [    AXIS_W-1:0] s_post_tdata,
    input  logic                  s_post_tlast,
    input  logic [EXP_USER_W-1:0] s_post_tuser,

    cbp_lsd_csr_if.intake      csr,
    cbp_lsd_hold_if.intake     hold,
    cbp_lsd_table_if.intake    tables,
    cbp_lsd_synq_if.intake     synq,
    cbp_lsd_job_if.intake      job,
    cbp_lsd_dispatch_if.intake dispatch,
    cbp_lsd_cor_rd_if.intake   cor_rd
);

  localparam logic [COR_INDEX_W-1:0] INDEX_LAST = COR_INDEX_W'(COR_QUEUE - 1);

  typedef logic [COR_QUEUE-1:0] entries_t;

  function automatic logic [COR_INDEX_W-1:0] next_index(input logic [COR_INDEX_W-1:0] index);
    return (index == INDEX_LAST) ? '0 : index + 1'b1;
  endfunction

  // Per-entry state
  entries_t                                      held_q;
  entries_t                                      pending_q;
  entries_t                                      bank_q;
  entries_t                                      slot_q;
  entries_t                                      job_q;
  entries_t                                      has_syn_q;
  entries_t                                      missing_q;
  entries_t                                      expired_q;
  entries_t                                      expiring_q;
  logic     [  COR_QUEUE-1:0][        SEQ_W-1:0] seq_q;
  outcome_e [  COR_QUEUE-1:0]                    outcome_q;
  logic     [  COR_QUEUE-1:0][  SYN_INDEX_W-1:0] syn_index_q;
  logic     [  COR_QUEUE-1:0][  SYN_COUNT_W-1:0] free_count_q;
  logic     [  COR_QUEUE-1:0][LEVEL_SHIFT_W-1:0] level_shift_q;
  logic     [  COR_QUEUE-1:0][       TIME_W-1:0] deadline_q;

  // Queue state
  logic     [COR_INDEX_W-1:0]                    next_q;
  logic     [COR_COUNT_W-1:0]                    count_q;
  logic     [     TIME_W-1:0]                    now_q;
  logic                                          class_q;
  logic     [COR_INDEX_W-1:0]                    class_entry_q;

  // Job in the engine
  logic                                          engine_q;
  logic                                          engine_timed_q;
  logic     [     TIME_W-1:0]                    engine_deadline_q;
  logic     [      SEQ_W-1:0]                    engine_seq_q;
  logic                                          engine_export_q;
  logic     [      BUF_W-1:0]                    engine_buf_q;

  // Framer outputs
  logic                                          status_valid;
  logic                                          status_bank;
  logic                                          status_slot;
  logic                                          status_passed;
  logic                                          status_skipped;
  logic     [COR_INDEX_W-1:0]                    status_entry;
  logic     [TABLE_SLOTS-1:0]                    status_load_started;
  logic                                          entry_open;
  logic     [      SEQ_W-1:0]                    packet_seq;
  logic     [EXPORT_BUFS-1:0]                    buf_busy;
  logic     [EXPORT_BUFS-1:0]                    buf_complete;
  logic     [EXPORT_BUFS-1:0][        SEQ_W-1:0] buf_seq;
  logic                                          cut_valid;
  logic     [      SEQ_W-1:0]                    cut_seq;

  logic                                          room;
  logic     [            1:0]                    status_slot_index;
  logic                                          class_job;
  outcome_e                                      class_outcome;
  logic     [     TIME_W-1:0]                    now_next;
  logic                                          head_pending;
  logic                                          head_job;
  logic                                          head_late;
  logic                                          head_missing;
  logic     [      SEQ_W-1:0]                    head_seq;
  logic                                          export_present;
  logic     [      BUF_W-1:0]                    export_buf;
  logic                                          export_settled;
  logic                                          pass_go;
  logic                                          late_job;
  logic                                          job_start;
  logic                                          dispatched;
  logic                                          leave;
  logic     [EXPORT_BUFS-1:0]                    release_bufs;
  logic                                          release_start;
  logic     [EXPORT_BUFS-1:0]                    queued_match;
  logic                                          job_carries;
  logic     [EXPORT_BUFS-1:0]                    engine_reads;
  logic     [  COR_QUEUE-1:0][  EXPORT_BUFS-1:0] entry_buf_equal;
  logic     [  COR_QUEUE-1:0]                    entry_cut_equal;
  logic     [EXPORT_BUFS-1:0]                    head_buf_equal;

  // Correction framer and queue RAMs
  assign room = (count_q != COR_COUNT_W'(COR_QUEUE));

  cbp_lsd_intake_cor u_cor (
      .clk(clk),
      .rst_n(rst_n),
      .s_cor_tvalid(s_cor_tvalid),
      .s_cor_tready(s_cor_tready),
      .s_cor_tdata(s_cor_tdata),
      .s_cor_tlast(s_cor_tlast),
      .s_cor_tuser(s_cor_tuser),
      .room(room),
      .slot_load_start(tables.slot_load_start),
      .status_valid(status_valid),
      .status_bank(status_bank),
      .status_slot(status_slot),
      .status_passed(status_passed),
      .status_skipped(status_skipped),
      .status_entry(status_entry),
      .status_load_started(status_load_started),
      .entry_open(entry_open),
      .packet_seq(packet_seq),
      .cor_cut(csr.cor_cut),
      .egress_re(cor_rd.re),
      .egress_entry(cor_rd.entry),
      .egress_beat(cor_rd.beat),
      .egress_rdata(cor_rd.rdata),
      .engine_re(job.cor_re),
      .engine_entry(job.cor_entry),
      .engine_beat(job.cor_beat),
      .engine_rdata(job.cor_rdata)
  );

  // Export framer and buffers
  cbp_lsd_intake_post u_post (
      .clk(clk),
      .rst_n(rst_n),
      .s_post_tvalid(s_post_tvalid),
      .s_post_tready(s_post_tready),
      .s_post_tdata(s_post_tdata),
      .s_post_tlast(s_post_tlast),
      .s_post_tuser(s_post_tuser),
      .status_valid(status_valid),
      .status_seq(packet_seq),
      .release_bufs(release_bufs),
      .release_start(release_start),
      .release_seq(packet_seq),
      .queued_match(queued_match),
      .buf_busy(buf_busy),
      .buf_complete(buf_complete),
      .buf_seq(buf_seq),
      .cut_valid(cut_valid),
      .cut_seq(cut_seq),
      .post_cut(csr.post_cut),
      .export_freed(csr.export_freed),
      .exp_re(job.exp_re),
      .exp_buf(job.exp_buf),
      .exp_col(job.exp_col),
      .exp_rdata(job.exp_rdata)
  );

  // Cycle count for deadlines
  assign now_next = now_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_next;
    end
  end

  // Matching and classification, first rule that applies
  assign synq.lookup_seq = packet_seq;
  assign synq.lookup = status_valid;
  assign status_slot_index = {status_bank, status_slot};

  always_comb begin
    class_job = 1'b0;
    if (status_passed) begin
      class_outcome = OUT_PASSED;
    end else if (csr.bypass) begin
      class_outcome = OUT_BYPASS;
    end else if (!synq.found || !synq.found_good) begin
      class_outcome = OUT_NO_SYNDROME;
    end else if (tables.slot_loading[status_slot_index]
        || status_load_started[status_slot_index]) begin
      class_outcome = OUT_TABLE_LOADING;
    end else if (!tables.slot_valid[status_slot_index]) begin
      class_outcome = OUT_TABLE_INVALID;
    end else begin
      class_outcome = OUT_PASSED;
      class_job = 1'b1;
    end
  end

  // The entry waits one cycle before it can be dispatched
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_q <= 1'b0;
    end else begin
      class_q <= status_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (status_valid) begin
      class_entry_q <= status_entry;
    end
  end

  // Dropped syndrome entries are counted in the cycle after the match
  assign csr.syn_dropped = synq.bound && (synq.dropped_count != '0);
  assign csr.syn_dropped_count = synq.dropped_count;

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      pending_q <= '0;
      expired_q <= '0;
      expiring_q <= '0;
    end else begin
      for (int i = 0; i < COR_QUEUE; i++) begin
        expiring_q[i] <= (now_next == deadline_q[i]);
        expired_q[i]  <= expired_q[i] || expiring_q[i];
      end

      if (leave) begin
        held_q[dispatch.leave_index] <= 1'b0;
      end
      if (dispatched) begin
        pending_q[next_q] <= 1'b0;
      end
      if (class_q) begin
        pending_q[class_entry_q] <= 1'b1;
      end
      if (status_valid) begin
        held_q[status_entry] <= 1'b1;
        expired_q[status_entry] <= 1'b0;
        expiring_q[status_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (status_valid) begin
      seq_q[status_entry] <= packet_seq;
      bank_q[status_entry] <= status_bank;
      slot_q[status_entry] <= status_slot;
      job_q[status_entry] <= class_job;
      outcome_q[status_entry] <= class_outcome;
      has_syn_q[status_entry] <= synq.found;
      missing_q[status_entry] <= csr.no_export || status_skipped;
      level_shift_q[status_entry] <= csr.level_shift;
      deadline_q[status_entry] <= now_q + TIME_W'(csr.post_budget);
    end
    if (synq.bound) begin
      syn_index_q[class_entry_q]  <= synq.bound_index;
      free_count_q[class_entry_q] <= synq.dropped_count + 1'b1;
    end
  end

  // Entries in use, counting the one being received
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q  <= '0;
      count_q <= '0;
    end else begin
      if (dispatched) begin
        next_q <= next_index(next_q);
      end
      count_q <= count_q + COR_COUNT_W'(status_valid) - COR_COUNT_W'(leave);
    end
  end

  assign csr.cor_count = count_q + COR_COUNT_W'(entry_open);

  // Seq compares of every entry, picked by the head index afterwards. The head's seq mux is
  // as deep as the compare, and both lie on the path from the head pointer to the job start
  // and the engine's first read, so they run side by side instead of in series.
  always_comb begin
    for (int i = 0; i < COR_QUEUE; i++) begin
      entry_cut_equal[i] = (seq_q[i] == cut_seq);
      for (int b = 0; b < EXPORT_BUFS; b++) begin
        entry_buf_equal[i][b] = (seq_q[i] == buf_seq[b]);
      end
    end
  end

  // Oldest undispatched entry
  assign head_pending = pending_q[next_q];
  assign head_job = job_q[next_q];
  assign head_seq = seq_q[next_q];
  assign head_buf_equal = entry_buf_equal[next_q];
  assign head_missing = missing_q[next_q] || (cut_valid && entry_cut_equal[next_q]);
  assign head_late = expired_q[next_q] || expiring_q[next_q];

  always_comb begin
    export_present = 1'b0;
    export_buf = '0;
    for (int b = EXPORT_BUFS - 1; b >= 0; b--) begin
      if (buf_complete[b] && head_buf_equal[b]) begin
        export_present = 1'b1;
        export_buf = BUF_W'(b);
      end
    end
  end

  assign export_settled = export_present || head_missing;

  // Dispatch
  assign pass_go = head_pending && (!head_job || head_late);
  assign late_job = pass_go && head_job && dispatch.ready;
  assign job.valid = head_pending && head_job && !head_late && export_settled && dispatch.ready;
  assign job_start = job.valid && job.ready;

  assign dispatch.valid = pass_go || job_start;
  assign dispatch.cor_index = next_q;
  assign dispatch.seq = head_seq;
  assign dispatch.job = head_job && !head_late;
  assign dispatch.outcome = (head_job && head_late) ? OUT_DEADLINE : outcome_q[next_q];
  assign dispatched = dispatch.valid && dispatch.ready;

  assign job.cor_index = next_q;
  assign job.syn_index = syn_index_q[next_q];
  assign job.seq = head_seq;
  assign job.bank = bank_q[next_q];
  assign job.slot = slot_q[next_q];
  assign job.has_export = export_present;
  assign job.export_buf = export_buf;
  assign job.level_shift = level_shift_q[next_q];

  // Job in the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_q <= 1'b0;
      engine_timed_q <= 1'b0;
    end else if (job_start) begin
      engine_q <= 1'b1;
      engine_timed_q <= 1'b0;
    end else begin
      if (job.done) begin
        engine_q <= 1'b0;
      end
      if (job.deadline) begin
        engine_timed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      engine_deadline_q <= deadline_q[next_q];
      engine_seq_q <= head_seq;
      engine_export_q <= export_present;
      engine_buf_q <= export_buf;
    end
  end

  // The count wraps, so the pulse is given once per job
  assign job.deadline = engine_q && !engine_timed_q && (now_q == engine_deadline_q);

  // A correction that repeats the seq of a queued job must not take the job's export, so its
  // release is dropped. Classified entries all come from flops, and only the status beat's
  // cycle uses the result.
  always_comb begin
    job_carries = 1'b0;
    for (int i = 0; i < COR_QUEUE; i++) begin
      job_carries = job_carries || (held_q[i] && job_q[i] && seq_q[i] == packet_seq);
    end
  end

  // Buffer the running job reads, released only by its own end
  always_comb begin
    for (int b = 0; b < EXPORT_BUFS; b++) begin
      engine_reads[b] = engine_q && engine_export_q && (engine_buf_q == BUF_W'(b));
    end
  end

  // Export buffers no longer needed: a correction classified as no job, a job that ends, and a
  // job passed through at its deadline
  assign release_start = status_valid && !class_job && !job_carries;

  always_comb begin
    for (int b = 0; b < EXPORT_BUFS; b++) begin
      release_bufs[b] = buf_busy[b] && (
          (release_start && buf_seq[b] == packet_seq)
          || (job.done && engine_q && buf_seq[b] == engine_seq_q)
          || (late_job && !engine_reads[b] && head_buf_equal[b]));
      queued_match[b] = entry_open && packet_seq == buf_seq[b];
      for (int i = 0; i < COR_QUEUE; i++) begin
        queued_match[b] = queued_match[b] || (held_q[i] && entry_buf_equal[i][b]);
      end
    end
  end

  // Leaving entries free their syndrome entries
  assign leave = dispatch.leave;
  assign synq.free = leave && has_syn_q[dispatch.leave_index];
  assign synq.free_count = free_count_q[dispatch.leave_index];

  // Load hold-off
  always_comb begin
    hold.bank_busy = '0;
    for (int i = 0; i < COR_QUEUE; i++) begin
      if (held_q[i]) begin
        hold.bank_busy[bank_q[i]] = 1'b1;
      end
    end
  end

endmodule
