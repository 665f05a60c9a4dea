// Relay and solution selector. It compares every candidate with the best so far, copies a winning
// hard decision from the posterior store into the free one of two solution buffers in natural
// column order, and at the stop copies the final posteriors to the export buffer. The result is
// handed to the egress a fixed time after the stop, so the deadline reserve covers it.
module cbp_relay_sel
  import cbp_pkg::*;
#(
    parameter bit POSTERIOR_EXPORT = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
          cbp_cmd_if.unit   cmd,
          cbp_sel_if.sel    sel,
          cbp_post_if.sel   post,
          cbp_result_if.sel result,
          cbp_export_if.sel exp
);

  localparam int unsigned COUNT_W = 4;
  // The egress commit and the handoff follow the stop pulse by these many cycles
  localparam logic [COUNT_W-1:0] COMMIT_AT = COUNT_W'(D_FIN - L_CHK - 1);

  typedef logic signed [WEIGHT_W-1:0] weight_t;

  // Decode
  logic                                   busy_q;
  logic                                   direct_q;
  cbp_result_t                            info_q;
  logic                                   all_zero_q;
  logic        [   AGE_W-1:0]             age_q;

  // Weights of the last two hard decisions
  logic        [         1:0]             w_ok_q;
  logic        [         1:0][ITER_W-1:0] w_iter_q;
  weight_t     [         1:0]             w_value_q;
  logic                                   w_hit;
  weight_t                                w_lookup;
  weight_t                                w_zero;

  // Best candidate
  logic                                   best_valid_q;
  logic                                   best_conv_q;
  weight_t                                best_w_q;
  logic        [ UNSAT_W-1:0]             best_unsat_q;
  logic                                   best_buf_q;
  logic        [  NB_MAX-1:0][  ZMAX-1:0] buffer_q         [2];

  // Candidate and stop, registered in the check cycle
  logic                                   cand_q;
  logic                                   cand_conv_q;
  weight_t                                cand_w_q;
  logic        [ UNSAT_W-1:0]             cand_unsat_q;
  logic                                   stop_q;
  logic                                   copy_parity_q;
  logic                                   win;
  logic                                   win_q;
  logic                                   export_copy_q;

  // Posterior reads
  logic                                   read_active_q;
  logic        [  WORD_W-1:0]             read_word_q;
  logic                                   data_valid_q;
  logic        [  WORD_W-1:0]             data_word_q;
  logic        [    ZMAX-1:0]             lane_mask;
  logic        [   SLOTS-1:0]             bank_used;

  // Stop to handoff
  logic                                   counting_q;
  logic        [ COUNT_W-1:0]             since_stop_q;
  logic                                   result_valid_q;
  logic                                   export_skipped_q;
  logic        [LEGCNT_W-1:0]             legs_q;
  logic        [  ITER_W-1:0]             iterations_q;
  logic                                   handoff;

  assign handoff = result_valid_q && result.ready;

  // Weight reports of the current epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_ok_q <= '0;
      w_iter_q <= '0;
      w_value_q <= '0;
    end else if (sel.start) begin
      w_ok_q <= '0;
    end else if (post.w_valid && post.w_epoch == cmd.epoch) begin
      w_ok_q[post.w_iter[0]] <= 1'b1;
      w_iter_q[post.w_iter[0]] <= post.w_iter;
      w_value_q[post.w_iter[0]] <= post.w_value;
    end
  end

  assign w_hit = w_ok_q[sel.cand_iter[0]] && (w_iter_q[sel.cand_iter[0]] == sel.cand_iter);
  assign w_lookup = w_hit ? w_value_q[sel.cand_iter[0]] : '0;
  assign w_zero = (w_ok_q[0] && w_iter_q[0] == '0) ? w_value_q[0] : '0;

  // Candidate comparison, converged beats unconverged and ties go to the earlier one
  always_comb begin
    win = 1'b0;
    if (cand_q) begin
      if (!best_valid_q) begin
        win = 1'b1;
      end else if (cand_conv_q) begin
        win = !best_conv_q || (cand_w_q < best_w_q);
      end else begin
        win = !best_conv_q && (cand_unsat_q < best_unsat_q);
      end
    end else if (stop_q && !best_valid_q) begin
      win = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_q <= 1'b0;
      cand_conv_q <= 1'b0;
      cand_w_q <= '0;
      cand_unsat_q <= '0;
      stop_q <= 1'b0;
      copy_parity_q <= 1'b0;
      export_copy_q <= 1'b0;
      win_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_conv_q <= 1'b0;
      best_w_q <= '0;
      best_unsat_q <= '0;
      best_buf_q <= 1'b0;
    end else begin
      cand_q <= sel.cand_valid;
      stop_q <= sel.stop;
      if (sel.cand_valid) begin
        cand_conv_q <= (sel.cand_unsat == '0);
        cand_w_q <= w_lookup;
        cand_unsat_q <= sel.cand_unsat;
        copy_parity_q <= sel.cand_parity;
      end
      if (sel.stop) begin
        copy_parity_q <= sel.stop_parity;
        export_copy_q <= POSTERIOR_EXPORT && exp.free;
      end else if (sel.start) begin
        export_copy_q <= 1'b0;
      end

      // Best so far, its buffer swaps in once the copy has finished
      if (cand_q || stop_q) begin
        win_q <= win;
      end
      if (win) begin
        best_valid_q <= 1'b1;
        best_conv_q <= cand_q && cand_conv_q;
        best_w_q <= cand_q ? cand_w_q : w_zero;
        best_unsat_q <= cand_q ? cand_unsat_q : '0;
      end
      if (data_valid_q && data_word_q == WORD_W'(BANK_WORDS - 1) && win_q) begin
        best_buf_q <= ~best_buf_q;
        win_q <= 1'b0;
      end

      if (sel.start) begin
        best_valid_q <= 1'b0;
        best_conv_q <= 1'b0;
        best_w_q <= '0;
        best_unsat_q <= '0;
        win_q <= 1'b0;
      end
    end
  end

  // Posterior reads, three words from the cycle after the check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_word_q   <= '0;
      data_valid_q  <= 1'b0;
      data_word_q   <= '0;
    end else begin
      data_valid_q <= post.rd_valid;
      data_word_q  <= post.rd_word;
      if (cand_q || stop_q) begin
        read_active_q <= 1'b1;
        read_word_q   <= WORD_W'(1);
      end else if (read_active_q) begin
        read_active_q <= (read_word_q != WORD_W'(BANK_WORDS - 1));
        read_word_q   <= read_word_q + 1'b1;
      end
    end
  end

  assign post.rd_valid  = cand_q || stop_q || read_active_q;
  assign post.rd_word   = (cand_q || stop_q) ? '0 : read_word_q;
  assign post.rd_parity = copy_parity_q;

  // Lanes and banks that carry a qubit
  always_comb begin
    for (int lane = 0; lane < ZMAX; lane++) begin
      lane_mask[lane] = (Z_W'(lane) < cmd.ctx.code.z);
    end
    for (int bank = 0; bank < SLOTS; bank++) begin
      bank_used[bank] = cmd.colmap.col_of[bank][data_word_q].valid
          && (cmd.colmap.col_of[bank][data_word_q].col < cmd.ctx.code.nb);
    end
  end

  // Winner copy in natural column order
  always_ff @(posedge clk) begin
    if (data_valid_q && win_q) begin
      for (int col = 0; col < NB_MAX; col++) begin
        if (COL_W'(col) < cmd.ctx.code.nb) begin
          if (cmd.colmap.place[col].word == data_word_q) begin
            buffer_q[~best_buf_q][col] <= post.hd[cmd.colmap.place[col].bank] & lane_mask;
          end
        end else if (data_word_q == '0) begin
          buffer_q[~best_buf_q][col] <= '0;
        end
      end
    end
  end

  // Export copy
  always_comb begin
    exp.wr_valid = 1'b0;
    exp.wr_word  = data_word_q;
    exp.wr_data  = '0;
    if (POSTERIOR_EXPORT) begin
      exp.wr_valid = data_valid_q && export_copy_q;
      for (int bank = 0; bank < SLOTS; bank++) begin
        for (int lane = 0; lane < ZMAX; lane++) begin
          if (bank_used[bank] && lane_mask[lane]) begin
            exp.wr_data[bank][lane] = post.post[bank][lane];
          end
        end
      end
    end
  end

  // Stop to handoff
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      direct_q <= 1'b0;
      info_q <= '0;
      all_zero_q <= 1'b0;
      age_q <= '0;
      counting_q <= 1'b0;
      since_stop_q <= '0;
      result_valid_q <= 1'b0;
      export_skipped_q <= 1'b0;
      legs_q <= '0;
      iterations_q <= '0;
    end else begin
      age_q <= age_inc(age_q);
      if (sel.start) begin
        busy_q <= 1'b1;
        direct_q <= sel.direct;
        info_q.seq <= sel.job.seq;
        info_q.slot <= sel.job.slot;
        info_q.bank <= sel.job.bank;
        info_q.rejected <= sel.job.rejected;
        info_q.seq_gap <= sel.job.seq_gap;
        info_q.budget <= sel.job.settings.budget;
        all_zero_q <= sel.job.all_zero;
        age_q <= age_inc(sel.age);
        result_valid_q <= sel.direct;
        export_skipped_q <= 1'b0;
        legs_q <= '0;
        iterations_q <= '0;
      end
      if (sel.stop) begin
        counting_q <= 1'b1;
        since_stop_q <= COUNT_W'(1);
        export_skipped_q <= POSTERIOR_EXPORT && !exp.free;
        legs_q <= sel.stop_legs;
        iterations_q <= sel.stop_iterations;
      end else if (counting_q) begin
        since_stop_q <= since_stop_q + 1'b1;
        if (since_stop_q == COMMIT_AT) begin
          counting_q <= 1'b0;
          result_valid_q <= 1'b1;
        end
      end
      if (handoff) begin
        busy_q <= 1'b0;
        result_valid_q <= 1'b0;
      end
    end
  end

  assign exp.commit = POSTERIOR_EXPORT && counting_q && (since_stop_q == COMMIT_AT)
      && export_copy_q;
  assign exp.commit_seq = info_q.seq;
  assign exp.commit_nb = cmd.ctx.code.nb;
  assign exp.commit_place = cmd.colmap.place;

  // Result
  always_comb begin
    result.valid = result_valid_q;
    result.age = age_q;
    result.hd = direct_q ? '0 : buffer_q[best_buf_q];
    result.result = info_q;
    if (direct_q) begin
      result.result.converged = all_zero_q && !info_q.rejected;
    end else begin
      result.result.converged = best_conv_q;
      result.result.export_skipped = export_skipped_q;
      result.result.legs = legs_q;
      result.result.iterations = iterations_q;
      result.result.weight = best_w_q;
    end
  end

  assign sel.busy = busy_q;
  assign sel.handoff = handoff;

endmodule
