// Correction egress.
// We take one result at a time from the selector, keep its hard decisions and send them as 24
// column beats followed by the status beat, all from a registered output word. The next result
// is taken when no correction is held or in the cycle the status beat is accepted, so
// corrections follow back to back. The age keeps counting here, and LATE and CYCLES are frozen
// when the status beat is first offered. The posterior export runs beside it in its own buffer.
module cbp_egress
  import cbp_pkg::*;
#(
    parameter bit POSTERIOR_EXPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    output logic                  m_cor_tvalid,
    input  logic                  m_cor_tready,
    output logic [    AXIS_W-1:0] m_cor_tdata,
    output logic                  m_cor_tlast,
    output logic [COR_USER_W-1:0] m_cor_tuser,

    output logic                  m_post_tvalid,
    input  logic                  m_post_tready,
    output logic [    AXIS_W-1:0] m_post_tdata,
    output logic                  m_post_tlast,
    output logic [EXP_USER_W-1:0] m_post_tuser,

    cbp_result_if.egr result,
    cbp_export_if.egr exp,
    cbp_csr_if.egr    csr
);

  localparam int unsigned COR_BEAT_W = $clog2(COR_BEATS + 1);
  localparam logic [COR_BEAT_W-1:0] LAST_COLUMN = COR_BEAT_W'(COR_BEATS - 1);
  localparam logic [AGE_W-1:0] CYCLES_SAT = AGE_W'((1 << CYCLES_W) - 1);
  localparam int signed WEIGHT_HIGH = (1 << (STATUS_WEIGHT_W - 1)) - 1;
  localparam int signed WEIGHT_LOW = -(1 << (STATUS_WEIGHT_W - 1));

  // Held correction
  logic                                        cor_valid_q;
  logic                                        status_q;
  logic        [     COR_BEAT_W-1:0]           beat_q;
  logic        [         NB_MAX-1:0][ZMAX-1:0] hd_q;
  // verilator lint_off UNUSEDSIGNAL
  // The cut-off flag travels in the result for the counters only and is not part of the status.
  cbp_result_t                                 result_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [          AGE_W-1:0]           age_q;
  logic        [         AXIS_W-1:0]           word_q;

  logic                                        take;
  logic                                        accept;
  logic                                        status_accept;
  logic        [          AGE_W-1:0]           age_next;
  logic                                        late_next;
  logic        [       CYCLES_W-1:0]           cycles_next;
  logic        [STATUS_WEIGHT_W-1:0]           weight_sat;
  logic        [         AXIS_W-1:0]           status_word;

  assign accept = m_cor_tvalid & m_cor_tready;
  assign status_accept = accept & status_q;
  assign result.ready = rst_n & (~cor_valid_q | (status_q & m_cor_tready));
  assign take = result.valid & result.ready;

  // Status beat, formed one cycle ahead of its first offer
  assign age_next = age_inc(age_q);

  // Both fields use the age of the next cycle but compare the current one, which keeps the
  // increment off these paths. Note that a saturated age does not move, so it is not late when
  // it equals the budget.
  assign late_next = (age_q > result_q.budget) | ((age_q == result_q.budget) & ~(&age_q));
  assign cycles_next = (age_q >= CYCLES_SAT) ? CYCLES_W'(CYCLES_SAT) : age_q[CYCLES_W-1:0] + 1'b1;

  always_comb begin
    if (result_q.weight > WEIGHT_W'(WEIGHT_HIGH)) begin
      weight_sat = STATUS_WEIGHT_W'(WEIGHT_HIGH);
    end else if (result_q.weight < WEIGHT_W'(WEIGHT_LOW)) begin
      weight_sat = STATUS_WEIGHT_W'(WEIGHT_LOW);
    end else begin
      weight_sat = result_q.weight[STATUS_WEIGHT_W-1:0];
    end
  end

  always_comb begin
    status_word = '0;
    status_word[ST_SEQ_LSB+:SEQ_W] = result_q.seq;
    status_word[ST_SLOT] = result_q.slot;
    status_word[ST_BANK] = result_q.bank;
    status_word[ST_CONVERGED] = result_q.converged;
    status_word[ST_REJECTED] = result_q.rejected;
    status_word[ST_SEQ_GAP] = result_q.seq_gap;
    status_word[ST_LATE] = late_next;
    status_word[ST_EXPORT_SKIPPED] = result_q.export_skipped;
    status_word[ST_LEGS_LSB+:LEGCNT_W] = result_q.legs;
    status_word[ST_ITER_LSB+:ITER_W] = result_q.iterations;
    status_word[ST_CYCLES_LSB+:CYCLES_W] = cycles_next;
    status_word[ST_WEIGHT_LSB+:STATUS_WEIGHT_W] = weight_sat;
  end

  // Beat sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cor_valid_q <= 1'b0;
      status_q <= 1'b0;
      beat_q <= '0;
      result_q <= '0;
      age_q <= '0;
      word_q <= '0;
    end else if (take) begin
      cor_valid_q <= 1'b1;
      status_q <= 1'b0;
      beat_q <= '0;
      result_q <= result.result;
      age_q <= age_inc(result.age);
      word_q <= AXIS_W'(result.hd[0]);
    end else begin
      if (cor_valid_q) begin
        age_q <= age_next;
      end
      if (status_accept) begin
        cor_valid_q <= 1'b0;
        status_q <= 1'b0;
      end else if (accept) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LAST_COLUMN) begin
          status_q <= 1'b1;
          word_q   <= status_word;
        end else begin
          word_q <= AXIS_W'(hd_q[beat_q+1'b1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hd_q <= result.hd;
    end
  end

  assign m_cor_tvalid = rst_n & cor_valid_q;
  assign m_cor_tdata = word_q;
  assign m_cor_tlast = status_q;
  assign m_cor_tuser = {status_q, result_q.seq};

  // Register events
  assign csr.ev_correction = status_accept;
  assign csr.ev_converged = status_accept & result_q.converged;
  assign csr.ev_rejected = status_accept & result_q.rejected;
  assign csr.ev_late = status_accept & (age_q > result_q.budget);
  assign csr.ev_export_skip = take & result.result.export_skipped;

  // Posterior export
  if (POSTERIOR_EXPORT) begin : g_export
    cbp_export_buf u_export_buf (
        .clk(clk),
        .rst_n(rst_n),
        .m_post_tvalid(m_post_tvalid),
        .m_post_tready(m_post_tready),
        .m_post_tdata(m_post_tdata),
        .m_post_tlast(m_post_tlast),
        .m_post_tuser(m_post_tuser),
        .exp(exp)
    );
  end else begin : g_no_export
    logic unused_export;

    // No buffer in this build, so the copy requests and the consumer's ready are dropped
    assign unused_export = ^{
        m_post_tready,
        exp.wr_valid,
        exp.wr_word,
        exp.wr_data,
        exp.commit,
        exp.commit_seq,
        exp.commit_nb,
        exp.commit_place
    };
    assign m_post_tvalid = 1'b0;
    assign m_post_tdata = '0;
    assign m_post_tlast = 1'b0;
    assign m_post_tuser = '0;
    assign exp.free = 1'b0;
  end

endmodule
