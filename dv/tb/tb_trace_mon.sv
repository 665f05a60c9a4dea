// Bound monitor: compares finalized columns with hd.txt, pass starts with passes.txt and the
// decode starts with decodes.txt. It reads the trace interface inside the top level.
module tb_trace_mon
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ SLOTS-1:0]            fin_valid,
    input logic [ SLOTS-1:0][COL_W-1:0] fin_col,
    input logic [ITER_W-1:0]            fin_iter,
    input logic [ SLOTS-1:0][ ZMAX-1:0] fin_hd,

    input logic              dec_start,
    input logic [ SEQ_W-1:0] dec_seq,
    input logic              pass_start,
    input logic              pass_kind,
    input logic [PASS_W-1:0] pass_iter,
    input logic              dec_stop
);

  bit active;
  bit stopped;
  int unsigned seq;
  longint d0;
  tb_pkg::word_t lanes;
  int unsigned vn_pass;
  int unsigned fin_pass;

  // Idle lanes of the slot's code are left out, because the trace does not define them. The
  // bank comes from the model's expected status beat where the model gives it, because the two
  // banks can hold codes of different Z in one slot.
  function automatic tb_pkg::word_t lane_mask_of(input int unsigned decode_seq);
    tb_pkg::code_item code;
    foreach (tb_pkg::syndrome_log[n]) begin
      if (tb_pkg::syndrome_log[n].seq == decode_seq) begin
        foreach (tb_pkg::tc.expected[e]) begin
          if (tb_pkg::tc.expected[e].seq == decode_seq && tb_pkg::tc.expected[e].mask[ST_BANK]) begin
            code = tb_pkg::tc.code_for(tb_pkg::tc.expected[e].status[ST_BANK],
                                       tb_pkg::syndrome_log[n].slot);
            if (code != null) return code.lane_mask();
          end
        end
        for (int bank = 0; bank < 2; bank++) begin
          code = tb_pkg::tc.code_for(bank[0], tb_pkg::syndrome_log[n].slot);
          if (code != null) return code.lane_mask();
        end
      end
    end
    return '1;
  endfunction

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    string key;
    if (!rst_n) begin
      active  = 0;
      stopped = 0;
    end else begin
      if (dec_start) begin
        active = 1;
        stopped = 0;
        seq = int'(dec_seq);
        d0 = tb_pkg::cycle;
        vn_pass = 0;
        lanes = lane_mask_of(seq);
        if (tb_pkg::tc.exact_d0) begin
          if (!tb_pkg::tc.decode_start.exists(seq)) begin
            tb_pkg::fail($sformatf("seq %04h: decode start not in decodes.txt", seq));
          end else begin
            tb_pkg::check(d0 - tb_pkg::traffic_start == tb_pkg::tc.decode_start[seq], $sformatf(
                          "seq %04h: d0 at traffic cycle %0d, expected %0d",
                          seq,
                          d0 - tb_pkg::traffic_start,
                          tb_pkg::tc.decode_start[seq]
                          ));
          end
        end
      end

      if (pass_start) begin
        key = tb_pkg::pass_key(seq, pass_kind == PASS_VN, int'(pass_iter));
        if (pass_kind == PASS_VN) vn_pass = int'(pass_iter);
        if (!active || stopped) begin
          tb_pkg::fail($sformatf("pass %s started outside a decode", key));
        end else if (!tb_pkg::tc.pass_offset.exists(key)) begin
          tb_pkg::fail($sformatf(
                       "pass %s at offset %0d is not in passes.txt", key, tb_pkg::cycle - d0));
        end else begin
          tb_pkg::check(tb_pkg::cycle - d0 == longint'(tb_pkg::tc.pass_offset[key]), $sformatf(
                        "pass %s starts at offset %0d, expected %0d",
                        key,
                        tb_pkg::cycle - d0,
                        tb_pkg::tc.pass_offset[key]
                        ));
        end
      end

      if (dec_stop) begin
        tb_pkg::check(active && !stopped, $sformatf("seq %04h: stop outside a decode", seq));
        stopped = 1;
      end

      // The VN array only sees the low ITER_W bits of the pass number. We take the full number
      // from the last VN pass start, which a finalize never lags by 2**ITER_W passes.
      fin_pass = vn_pass - ((vn_pass - int'(fin_iter)) % (2 ** ITER_W));

      for (int k = 0; k < SLOTS; k++) begin
        if (fin_valid[k]) begin
          key = tb_pkg::hd_key(seq, int'(fin_pass), int'(fin_col[k]));
          if (!active) begin
            tb_pkg::fail($sformatf("column %s finalized outside a decode", key));
          end else if (!tb_pkg::tc.hd.exists(key)) begin
            tb_pkg::fail($sformatf("column %s finalized but not in hd.txt", key));
          end else begin
            tb_pkg::check(
                (fin_hd[k] & lanes) == (tb_pkg::tc.hd[key] & lanes), $sformatf(
                "hd %s: %016h, expected %016h", key, fin_hd[k] & lanes, tb_pkg::tc.hd[key] & lanes
                ));
          end
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

endmodule
