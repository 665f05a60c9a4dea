// Assertions on the relay and solution selector, bound into cbp_relay_sel
module cbp_relay_sel_chk
  import cbp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cbp_sel_if.sel    sel,
          cbp_post_if.sel   post,
          cbp_result_if.sel result,
          cbp_export_if.sel exp,
    input logic             weight_found
);

  logic       busy_q;
  logic       stopped_q;
  logic [3:0] since_stop_q;
  logic       direct_q;
  logic       result_owed_q;
  logic       result_moves;

  assign result_moves = result.valid && result.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      stopped_q <= 1'b0;
      since_stop_q <= '0;
      direct_q <= 1'b0;
      result_owed_q <= 1'b0;
    end else begin
      if (result_moves) begin
        result_owed_q <= 1'b0;
      end
      if (sel.start) begin
        busy_q <= 1'b1;
        result_owed_q <= 1'b1;
        direct_q <= sel.direct;
        stopped_q <= 1'b0;
      end
      if (sel.stop) begin
        stopped_q <= 1'b1;
        since_stop_q <= 4'd1;
      end else if (stopped_q && since_stop_q != 4'hF) begin
        since_stop_q <= since_stop_q + 1'b1;
      end
      if (sel.handoff) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Decode life
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sel.start |-> !busy_q);
  one_stop_per_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.stop |-> busy_q && !direct_q && !stopped_q);
  handoff_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.handoff |-> busy_q && (direct_q || stopped_q && since_stop_q >= 4'(D_FIN - L_CHK)));

  // Each decode hands exactly one result to the egress
  handoff_moves_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.handoff |-> result_owed_q ##1 !result_owed_q);
  result_leaves_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_moves |-> result_owed_q ##1 !result.valid);

  // Result timing and hold
  direct_result_next :
  assert property (@(posedge clk) disable iff (!rst_n) sel.start && sel.direct |=> result.valid);
  result_at_stop_plus_9 :
  assert property (@(posedge clk) disable iff (!rst_n) sel.stop |-> ##(D_FIN-L_CHK) result.valid);
  result_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid && !$past(
      result.valid
  ) |-> direct_q || since_stop_q == 4'(D_FIN - L_CHK));
  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && !result.ready |=> result.valid && $stable(
      result.result
  ) && $stable(
      result.hd
  ));

  // Candidates and copies
  candidate_weight_known :
  assert property (@(posedge clk) disable iff (!rst_n) sel.cand_valid |-> weight_found);
  stop_reads_candidate_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel.cand_valid && sel.stop |-> sel.cand_parity == sel.stop_parity);
  candidates_apart :
  assert property (@(posedge clk) disable iff (!rst_n) sel.cand_valid |=> !sel.cand_valid [* 3]);
  export_commit_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp.commit |-> stopped_q && since_stop_q == 4'(D_FIN - L_CHK - 1));
  export_three_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp.wr_valid && exp.wr_word == '0 |=> exp.wr_valid && exp.wr_word == 2'd1 ##1 exp.wr_valid
      && exp.wr_word == 2'd2);
  read_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      post.rd_valid && post.rd_word == '0 |=> post.rd_valid && post.rd_word == 2'd1 ##1
      post.rd_valid && post.rd_word == 2'd2);

  // Antecedents
  start_when_idle_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.start);
  one_stop_per_decode_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.stop);
  handoff_after_stop_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.handoff);
  handoff_moves_result_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.handoff);
  result_leaves_once_armed :
  cover property (@(posedge clk) disable iff (!rst_n) result_moves);
  direct_result_next_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.start && sel.direct);
  result_at_stop_plus_9_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.stop);
  result_not_early_armed :
  cover property (@(posedge clk) disable iff (!rst_n) result.valid && !$past(result.valid));
  result_held_armed :
  cover property (@(posedge clk) disable iff (!rst_n) result.valid && !result.ready);
  candidate_weight_known_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.cand_valid);
  stop_reads_candidate_copy_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.cand_valid && sel.stop);
  candidates_apart_armed :
  cover property (@(posedge clk) disable iff (!rst_n) sel.cand_valid);
  export_commit_time_armed :
  cover property (@(posedge clk) disable iff (!rst_n) exp.commit);
  export_three_words_armed :
  cover property (@(posedge clk) disable iff (!rst_n) exp.wr_valid && exp.wr_word == '0);
  read_words_in_order_armed :
  cover property (@(posedge clk) disable iff (!rst_n) post.rd_valid && post.rd_word == '0);

endmodule
