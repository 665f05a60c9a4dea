// Cover points of the test plan, bound into cbp_top by tb_cover_bind.sv
module tb_cover
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [            1:0] s_axil_rresp,

    // Streams
    input logic              s_cfg_tvalid,
    input logic              s_cfg_tready,
    input logic              s_syn_tvalid,
    input logic              s_syn_tready,
    input logic              s_syn_tlast,
    input logic              m_cor_tvalid,
    input logic              m_cor_tready,
    input logic [AXIS_W-1:0] m_cor_tdata,
    input logic              m_cor_tlast,
    input logic              m_post_tvalid,
    input logic              m_post_tready,

    // Register file and bank manager
    input logic       load_done,
    input logic [3:0] load_code,
    input logic       swap_req,
    input logic       swap_allowed,
    input logic       loading,
    input logic       first_accept,
    input logic       inactive_valid,
    input logic       queued,

    // Ingress
    input logic       tag_event,
    input logic [2:0] tag_error,

    // Controller
    input logic [    2:0] ctrl_state,
    input logic [    2:0] ctrl_seq,
    input logic           take,
    input logic           direct,
    input logic           job_all_zero,
    input logic           job_rejected,
    input logic           stop_check,
    input logic           stop_cut,
    input logic           stop_open,
    input logic           converged,
    input logic           final_check,
    input logic           deny,
    input logic           restart,
    input logic           issue,
    input logic           sub_beat,
    input logic           two_cycles,
    input logic           rows_ready,
    input logic           leg_switch,
    input logic [Z_W-1:0] ctx_z,

    // Selector
    input logic                       cand,
    input logic                       best_valid,
    input logic                       cand_conv,
    input logic                       best_conv,
    input logic signed [WEIGHT_W-1:0] cand_weight,
    input logic signed [WEIGHT_W-1:0] best_weight,
    input logic        [ UNSAT_W-1:0] cand_unsat,
    input logic        [ UNSAT_W-1:0] best_unsat,

    // Datapath
    input logic                                   c2v_valid,
    input logic                                   c2v_pass,
    input logic [SLOTS-1:0]                       c2v_slot_valid,
    input logic [SLOTS-1:0][ZMAX-1:0][ MSG_W-1:0] c2v,
    input logic [SLOTS-1:0]                       fin_valid,
    input logic [SLOTS-1:0][ZMAX-1:0][POST_W-1:0] fin_post
);

  // Encodings of the controller's own state types
  localparam logic [2:0] CTRL_IDLE = 3'd0;
  localparam logic [2:0] CTRL_DIRECT = 3'd1;
  localparam logic [2:0] CTRL_RUN = 3'd2;
  localparam logic [2:0] CTRL_OPEN_CUT = 3'd3;
  localparam logic [2:0] CTRL_DONE = 3'd4;
  localparam logic [2:0] SEQ_VN = 3'd3;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [MSG_W-1:0] MSG_POS = MSG_W'(MSG_MAX);
  localparam logic [MSG_W-1:0] MSG_NEG = MSG_W'(-MSG_MAX);
  localparam logic [POST_W-1:0] POST_POS = POST_W'(POST_MAX);
  localparam logic [POST_W-1:0] POST_NEG = POST_W'(-POST_MAX);

  // Reset edges
  logic rst_n_q;
  initial rst_n_q = 1'b0;
  always @(posedge clk) rst_n_q <= rst_n;

  logic reset_start;
  logic reset_end;
  assign reset_start = rst_n_q && !rst_n;
  assign reset_end   = !rst_n_q && rst_n;

  // Register accesses, counted at their response
  logic aw_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [AXIL_ADDR_W-1:0] write_addr_q;
  logic [AXIL_ADDR_W-1:0] read_addr_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  always @(posedge clk) begin
    if (aw_fire) write_addr_q <= s_axil_awaddr;
    if (ar_fire) read_addr_q <= s_axil_araddr;
  end

  logic write_okay;
  logic read_okay;
  assign write_okay = b_fire && s_axil_bresp == RESP_OKAY;
  assign read_okay  = r_fire && s_axil_rresp == RESP_OKAY;

  // Status beats
  logic status_fire;
  logic [3:0] status_legs;
  assign status_fire = m_cor_tvalid && m_cor_tready && m_cor_tlast;
  assign status_legs = m_cor_tdata[ST_LEGS_LSB+:4];

  // Saturated messages and posteriors on live lanes
  logic c2v_pos_max;
  logic c2v_neg_max;
  logic post_pos_max;
  logic post_neg_max;

  always_comb begin
    c2v_pos_max  = 1'b0;
    c2v_neg_max  = 1'b0;
    post_pos_max = 1'b0;
    post_neg_max = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      for (int j = 0; j < ZMAX; j++) begin
        if (j < int'(ctx_z)) begin
          if (c2v_valid && c2v_pass == PASS_VN && c2v_slot_valid[k]) begin
            if (c2v[k][j] == MSG_POS) c2v_pos_max = 1'b1;
            if (c2v[k][j] == MSG_NEG) c2v_neg_max = 1'b1;
          end
          if (fin_valid[k]) begin
            if (fin_post[k][j] == POST_POS) post_pos_max = 1'b1;
            if (fin_post[k][j] == POST_NEG) post_neg_max = 1'b1;
          end
        end
      end
    end
  end

  // Selector comparisons with a best candidate present
  logic compare;
  assign compare = cand && best_valid;

  // Errors
  cover_tag_beat_count :
  cover property (@(posedge clk) tag_event && tag_error[TAG_BEAT_COUNT]);
  cover_tag_tuser_change :
  cover property (@(posedge clk) tag_event && tag_error[TAG_TUSER_CHANGE]);
  cover_tag_slot_invalid :
  cover property (@(posedge clk) tag_event && tag_error[TAG_SLOT_INVALID]);
  cover_seq_gap :
  cover property (@(posedge clk) status_fire && m_cor_tdata[ST_SEQ_GAP]);

  // Stop reasons
  cover_stop_converged :
  cover property (@(posedge clk) stop_check && converged && !stop_cut && !final_check);
  cover_stop_leg_cap :
  cover property (@(posedge clk) stop_check && final_check);
  cover_stop_cut_before_open :
  cover property (@(posedge clk) stop_open);
  cover_stop_cut_iteration :
  cover property (@(posedge clk) stop_check && stop_cut && deny);
  cover_stop_cut_restart :
  cover property (@(posedge clk) stop_check && stop_cut && !deny);
  cover_stop_all_zero :
  cover property (@(posedge clk) take && direct && job_all_zero && !job_rejected);
  cover_stop_rejected :
  cover property (@(posedge clk) take && direct && job_rejected);

  // Legs and selection
  cover_restart_after_convergence :
  cover property (@(posedge clk) restart);
  cover_leg_switch_at_cap :
  cover property (@(posedge clk) leg_switch);
  cover_select_by_weight :
  cover property (@(posedge clk) compare && cand_conv && best_conv && cand_weight != best_weight);
  cover_select_by_unsat :
  cover property (@(posedge clk) compare && !cand_conv && !best_conv && cand_unsat != best_unsat);
  cover_select_tie :
  cover property (@(posedge clk) compare && cand_conv == best_conv
                  && (cand_conv ? cand_weight == best_weight : cand_unsat == best_unsat));

  // Schedule
  cover_beat_no_stall :
  cover property (@(posedge clk) ctrl_state == CTRL_RUN && issue && !sub_beat && !two_cycles);
  cover_beat_one_stall :
  cover property (@(posedge clk) ctrl_state == CTRL_RUN && issue && sub_beat);
  cover_row_ready_wait :
  cover property (@(posedge clk) ctrl_state == CTRL_RUN && ctrl_seq == SEQ_VN && !sub_beat
                  && !rows_ready);

  // Saturation
  cover_c2v_plus_31 :
  cover property (@(posedge clk) c2v_pos_max);
  cover_c2v_minus_31 :
  cover property (@(posedge clk) c2v_neg_max);
  cover_posterior_plus_255 :
  cover property (@(posedge clk) post_pos_max);
  cover_posterior_minus_255 :
  cover property (@(posedge clk) post_neg_max);

  // Streams
  cover_syndrome_backpressure :
  cover property (@(posedge clk) rst_n && s_syn_tvalid && !s_syn_tready);
  cover_status_late :
  cover property (@(posedge clk) status_fire && m_cor_tdata[ST_LATE]);
  cover_correction_backpressure :
  cover property (@(posedge clk) m_cor_tvalid && !m_cor_tready);
  cover_export_backpressure :
  cover property (@(posedge clk) m_post_tvalid && !m_post_tready);
  cover_export_skipped :
  cover property (@(posedge clk) status_fire && m_cor_tdata[ST_EXPORT_SKIPPED]);

  // Bank swap
  cover_swap_accepted :
  cover property (@(posedge clk) swap_req && swap_allowed);
  cover_swap_refused_loading :
  cover property (@(posedge clk) swap_req && loading);
  cover_swap_refused_first_beat :
  cover property (@(posedge clk) swap_req && first_accept && !loading);
  cover_swap_refused_no_slot :
  cover property (@(posedge clk) swap_req && !inactive_valid);
  cover_swap_with_queued_syndrome :
  cover property (@(posedge clk) swap_req && swap_allowed && queued);
  cover_swap_at_last_beat :
  cover property (@(posedge clk) swap_req && swap_allowed && s_syn_tvalid && s_syn_tready
                  && s_syn_tlast);

  // First cycle after a reset that ended operation, on every port that takes requests
  cover_first_cycle_aw :
  cover property (@(posedge clk) reset_end && aw_fire);
  cover_first_cycle_w :
  cover property (@(posedge clk) reset_end && s_axil_wvalid && s_axil_wready);
  cover_first_cycle_ar :
  cover property (@(posedge clk) reset_end && ar_fire);
  cover_first_cycle_syn :
  cover property (@(posedge clk) reset_end && s_syn_tvalid && s_syn_tready);
  cover_first_cycle_cfg :
  cover property (@(posedge clk) reset_end && s_cfg_tvalid && s_cfg_tready);

  // Unlisted offsets
  cover_write_unlisted :
  cover property (@(posedge clk) b_fire && s_axil_bresp == RESP_SLVERR);
  cover_read_unlisted :
  cover property (@(posedge clk) r_fire && s_axil_rresp == RESP_SLVERR);
  cover_unaligned_offset :
  cover property (@(posedge clk) (b_fire && s_axil_bresp == RESP_SLVERR && write_addr_q[1:0] != '0)
                  || (r_fire && s_axil_rresp == RESP_SLVERR && read_addr_q[1:0] != '0));

  // Covergroups sample registered copies, so that every value of one sample comes from the
  // same cycle whichever side of the clock edge the covergroup is evaluated on.
  logic load_done_q;
  logic [3:0] load_code_q;
  logic status_fire_q;
  logic [3:0] status_legs_q;
  logic reset_start_q;
  logic [2:0] reset_state_q;
  logic write_okay_q;
  logic [AXIL_ADDR_W-1:0] write_offset_q;
  logic read_okay_q;
  logic [AXIL_ADDR_W-1:0] read_offset_q;

  // The copies hold random values before the first edge, so sampling starts after it
  logic armed_q;
  initial armed_q = 1'b0;

  always @(posedge clk) begin
    armed_q <= 1'b1;
    load_done_q <= load_done;
    load_code_q <= load_code;
    status_fire_q <= status_fire;
    status_legs_q <= status_legs;
    reset_start_q <= reset_start;
    reset_state_q <= ctrl_state;
    write_okay_q <= write_okay;
    write_offset_q <= write_addr_q;
    read_okay_q <= read_okay;
    read_offset_q <= read_addr_q;
  end

  // Covergroups generate members that Verilator reports as unused
  // verilator lint_off UNUSEDSIGNAL

  covergroup cg_table @(posedge clk);
    load_result: coverpoint load_code_q iff (armed_q && load_done_q) {
      bins ok = {TBL_OK};
      bins frame = {TBL_FRAME};
      bins range = {TBL_RANGE};
      bins colmap = {TBL_COLMAP};
      bins duplicate = {TBL_DUPLICATE};
      bins count = {TBL_COUNT};
      bins col_weight = {TBL_COL_WEIGHT};
      bins order_rows = {TBL_ORDER_ROWS};
      bins order_bank = {TBL_ORDER_BANK};
      bins crc = {TBL_CRC};
    }
  endgroup

  covergroup cg_legs @(posedge clk);
    legs_used: coverpoint status_legs_q iff (armed_q && status_fire_q) {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
      bins six = {6};
      bins seven = {7};
      bins eight = {8};
    }
  endgroup

  covergroup cg_reset @(posedge clk);
    reset_in_state: coverpoint reset_state_q iff (armed_q && reset_start_q) {
      bins idle = {CTRL_IDLE};
      bins direct = {CTRL_DIRECT};
      bins run = {CTRL_RUN};
      bins open_cut = {CTRL_OPEN_CUT};
      bins done = {CTRL_DONE};
    }
  endgroup

  covergroup cg_write @(posedge clk);
    write_register: coverpoint write_offset_q iff (armed_q && write_okay_q) {
      bins id = {REG_ID};
      bins capability = {REG_CAPABILITY};
      bins control = {REG_CONTROL};
      bins status = {REG_STATUS};
      bins error = {REG_ERROR};
      bins irq_enable = {REG_IRQ_ENABLE};
      bins load_result = {REG_LOAD_RESULT};
      bins slot_codes = {REG_SLOT_CODES};
      bins budget = {REG_BUDGET};
      bins queue_share = {REG_QUEUE_SHARE};
      bins iter_first = {REG_ITER_FIRST};
      bins iter_next = {REG_ITER_NEXT};
      bins legs = {REG_LEGS};
      bins solutions = {REG_SOLUTIONS};
      bins alpha = {REG_ALPHA};
      bins tag_status = {REG_TAG_STATUS};
      bins cnt_syndromes = {REG_CNT_SYNDROMES};
      bins cnt_corrections = {REG_CNT_CORRECTIONS};
      bins cnt_converged = {REG_CNT_CONVERGED};
      bins cnt_rejected = {REG_CNT_REJECTED};
      bins cnt_seq_gap = {REG_CNT_SEQ_GAP};
      bins cnt_late = {REG_CNT_LATE};
      bins cnt_export_skip = {REG_CNT_EXPORT_SKIP};
      bins cnt_swap_refused = {REG_CNT_SWAP_REFUSED};
      bins cnt_cutoff = {REG_CNT_CUTOFF};
      bins cnt_iterations = {REG_CNT_ITERATIONS};
    }
  endgroup

  covergroup cg_read @(posedge clk);
    read_register: coverpoint read_offset_q iff (armed_q && read_okay_q) {
      bins id = {REG_ID};
      bins capability = {REG_CAPABILITY};
      bins control = {REG_CONTROL};
      bins status = {REG_STATUS};
      bins error = {REG_ERROR};
      bins irq_enable = {REG_IRQ_ENABLE};
      bins load_result = {REG_LOAD_RESULT};
      bins slot_codes = {REG_SLOT_CODES};
      bins budget = {REG_BUDGET};
      bins queue_share = {REG_QUEUE_SHARE};
      bins iter_first = {REG_ITER_FIRST};
      bins iter_next = {REG_ITER_NEXT};
      bins legs = {REG_LEGS};
      bins solutions = {REG_SOLUTIONS};
      bins alpha = {REG_ALPHA};
      bins tag_status = {REG_TAG_STATUS};
      bins cnt_syndromes = {REG_CNT_SYNDROMES};
      bins cnt_corrections = {REG_CNT_CORRECTIONS};
      bins cnt_converged = {REG_CNT_CONVERGED};
      bins cnt_rejected = {REG_CNT_REJECTED};
      bins cnt_seq_gap = {REG_CNT_SEQ_GAP};
      bins cnt_late = {REG_CNT_LATE};
      bins cnt_export_skip = {REG_CNT_EXPORT_SKIP};
      bins cnt_swap_refused = {REG_CNT_SWAP_REFUSED};
      bins cnt_cutoff = {REG_CNT_CUTOFF};
      bins cnt_iterations = {REG_CNT_ITERATIONS};
    }
  endgroup

  // verilator lint_on UNUSEDSIGNAL

  cg_table table_results = new;
  cg_legs  legs_used = new;
  cg_reset reset_states = new;
  cg_write register_writes = new;
  cg_read  register_reads = new;

endmodule
