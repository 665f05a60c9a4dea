// Correction egress of the post-processor. Dispatched entries wait in queue order, and the
// oldest is taken as soon as the egress is free, a job only with its result. The beats are read
// from the correction queue one cycle ahead, and the offered beat comes straight from the read
// data through a 64-bit keep mask and flip word held in flops, which carry the patch of a
// solved job and its status rewrite. The read is issued only while the output moves, so the
// read data holds the offered beat through a stall.
module cbp_lsd_egress
  import cbp_lsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  m_cor_tvalid,
    input  logic                  m_cor_tready,
    output logic [    AXIS_W-1:0] m_cor_tdata,
    output logic                  m_cor_tlast,
    output logic [OUT_USER_W-1:0] m_cor_tuser,

    cbp_lsd_dispatch_if.egress dispatch,
    cbp_lsd_cor_rd_if.egress   cor_rd,
    cbp_lsd_result_if.egress   result,
    cbp_lsd_csr_if.egress      csr
);

  localparam logic [COL_W-1:0] LAST_COLUMN = COL_W'(NB_MAX - 1);
  localparam int unsigned PATCH_REST_W = QUBITS - AXIS_W;
  localparam logic [AXIS_W-1:0] STATUS_REWRITE = (AXIS_W'(1) << ST_CONVERGED)
      | (AXIS_W'(1) << ST_CHANGED) | (AXIS_W'({WEIGHT_W{1'b1}}) << ST_WEIGHT_LSB);

  typedef struct packed {
    logic [COR_INDEX_W-1:0] cor_index;
    logic [SEQ_W-1:0]       seq;
    logic                   job;
    outcome_e               outcome;
  } entry_t;

  // Waiting entries: the oldest in head, the rest in a ring behind it
  entry_t                   incoming;
  entry_t                   head;
  logic                     head_valid;
  entry_t                   ring       [COR_QUEUE];
  logic   [COR_INDEX_W-1:0] ring_read;
  logic   [COR_INDEX_W-1:0] ring_write;
  logic   [COR_COUNT_W-1:0] ring_count;
  entry_t                   next;
  logic                     next_valid;

  assign incoming = '{
          cor_index: dispatch.cor_index,
          seq: dispatch.seq,
          job: dispatch.job,
          outcome: dispatch.outcome
      };
  assign next = head_valid ? head : incoming;
  assign next_valid = head_valid || dispatch.valid;
  // The ring holds every entry the intake can hold, so every dispatch is taken, in reset too
  assign dispatch.ready = 1'b1;

  // Sending state
  logic                        busy;
  logic                        out_valid;
  logic     [       COL_W-1:0] out_beat;
  logic                        out_status;
  logic     [ COR_INDEX_W-1:0] held_index;
  logic     [       SEQ_W-1:0] held_seq;
  outcome_e                    held_outcome;
  logic                        held_solved;
  logic     [    WEIGHT_W-1:0] held_weight;
  logic     [PATCH_REST_W-1:0] patch_rest;
  logic     [      AXIS_W-1:0] keep;
  logic     [      AXIS_W-1:0] flip;

  logic                        status_accept;
  logic                        advance;
  logic                        free;
  logic                        take;
  logic                        take_solved;
  outcome_e                    take_outcome;

  assign status_accept = out_valid && m_cor_tready && out_status;
  assign advance = out_valid && m_cor_tready && !out_status;
  assign free = !busy || status_accept;
  // The internal handshakes leave rst_n out, so the reset does not reach job.done and the
  // counters through them. Every state they move has its own reset, and a take in reset only
  // reads the correction queue and writes the unused ring. Only m_cor_tvalid keeps rst_n.
  assign take = free && next_valid && (!next.job || result.valid);
  assign take_outcome = next.job ? result.outcome : next.outcome;
  assign take_solved = next.job && (result.outcome == OUT_SOLVED);

  assign result.ready = free && next_valid && next.job;

  // Queue of dispatched entries
  logic pop_head;
  logic push;
  logic ring_push;
  logic ring_pop;

  assign pop_head = take && head_valid;
  assign push = dispatch.valid && (head_valid || !take);
  assign ring_pop = pop_head && (ring_count != '0);
  assign ring_push = push && head_valid && !(pop_head && (ring_count == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head       <= '0;
      ring_read  <= '0;
      ring_write <= '0;
      ring_count <= '0;
    end else begin
      if (ring_pop) begin
        head <= ring[ring_read];
      end else if (push && (!head_valid || pop_head)) begin
        head <= incoming;
      end
      if (pop_head && !ring_pop && !push) begin
        head_valid <= 1'b0;
      end else if (push) begin
        head_valid <= 1'b1;
      end

      if (ring_pop) begin
        ring_read <= (ring_read == COR_INDEX_W'(COR_QUEUE - 1)) ? '0 : ring_read + 1'b1;
      end
      if (ring_push) begin
        ring_write <= (ring_write == COR_INDEX_W'(COR_QUEUE - 1)) ? '0 : ring_write + 1'b1;
      end
      if (ring_push && !ring_pop) begin
        ring_count <= ring_count + 1'b1;
      end else if (ring_pop && !ring_push) begin
        ring_count <= ring_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_push) begin
      ring[ring_write] <= incoming;
    end
  end

  // Beat sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      out_valid    <= 1'b0;
      out_beat     <= '0;
      out_status   <= 1'b0;
      held_index   <= '0;
      held_seq     <= '0;
      held_outcome <= OUT_PASSED;
      held_solved  <= 1'b0;
      held_weight  <= '0;
      patch_rest   <= '0;
      keep         <= '1;
      flip         <= '0;
      m_cor_tuser  <= '0;
    end else if (take) begin
      busy         <= 1'b1;
      out_valid    <= 1'b1;
      out_beat     <= '0;
      out_status   <= 1'b0;
      held_index   <= next.cor_index;
      held_seq     <= next.seq;
      held_outcome <= take_outcome;
      held_solved  <= take_solved;
      held_weight  <= result.weight;
      patch_rest   <= take_solved ? result.patch[QUBITS-1:AXIS_W] : '0;
      keep         <= '1;
      flip         <= take_solved ? result.patch[AXIS_W-1:0] : '0;
      m_cor_tuser  <= OUT_USER_W'(next.seq);
    end else if (advance) begin
      out_beat <= out_beat + 1'b1;
      if (out_beat == LAST_COLUMN) begin
        out_status <= 1'b1;
        keep <= held_solved ? ~STATUS_REWRITE : '1;
        flip        <= held_solved ? ((AXIS_W'(held_weight) << ST_WEIGHT_LSB)
            | (AXIS_W'(1) << ST_CONVERGED) | (AXIS_W'(1) << ST_CHANGED)) : '0;
        m_cor_tuser <= {held_outcome, 1'b1, held_seq};
      end else begin
        flip       <= patch_rest[AXIS_W-1:0];
        patch_rest <= patch_rest >> AXIS_W;
      end
    end else if (status_accept) begin
      busy      <= 1'b0;
      out_valid <= 1'b0;
    end
  end

  // Correction queue reads, one beat ahead of the output. The address is chosen by whether a
  // take is possible at all, not by the take itself, so that m_cor_tready reaches only the read
  // enable and not the queue's address arithmetic.
  logic read_next;

  assign read_next = !busy || out_status;
  assign cor_rd.re = take || advance;
  assign cor_rd.entry = read_next ? next.cor_index : held_index;
  assign cor_rd.beat = read_next ? '0 : out_beat + 1'b1;

  assign m_cor_tvalid = rst_n && out_valid;
  assign m_cor_tdata = (cor_rd.rdata & keep) ^ flip;
  assign m_cor_tlast = out_status;

  // The status beat leaves
  assign dispatch.leave = status_accept;
  assign dispatch.leave_index = held_index;
  assign csr.outcome_valid = status_accept;
  assign csr.outcome = held_outcome;

endmodule
