// Assertions on the bank manager: configuration stream, swap, bank protection, read latency
module cbp_bank_mgr_chk
  import cbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              s_cfg_tvalid,
    input logic              s_cfg_tready,
    input logic [AXIS_W-1:0] s_cfg_tdata,
    input logic              s_cfg_tlast,

    input logic swap_req,
    input logic swap_refused,
    input logic active_bank,
    input logic loading,
    input logic hold_off,
    input logic load_done,

    input logic ing_ref_valid,
    input logic ing_ref_bank,
    input logic ctrl_ref_valid,
    input logic ctrl_ref_bank,

    // Table writes and their banks
    input logic       load_bank,
    input logic       prior_we,
    input logic       prior_bank,
    input logic       str_we,
    input logic       str_bank,
    input logic       sched_we,
    input logic       sched_bank,
    input logic       commit,
    input logic       builder_busy,
    input logic [3:0] commit_code,

    input logic                                         sched_req,
    input cbp_beat_t                                    sched_beat,
    input logic                                         rd_any,
    input logic      [SLOTS-1:0][ZMAX-1:0][PRIOR_W-1:0] prior_data
);

  localparam logic [3:0] FINAL_MAX = 4'd8;

  logic                       reset_seen;
  logic                       tlast_seen;
  logic            [3:0]      since_tlast;
  logic            [1:0]      sched_req_delay;
  logic            [1:0]      rd_delay;
  logic                       bank0_referenced;
  logic                       bank1_referenced;
  logic                       bank0_write;
  logic                       bank1_write;

  // Own copy of the bank state, rebuilt from the streams and the loader's verdict
  logic                       cfg_accept;
  logic                       image_start;
  logic                       image_busy;
  logic                       image_open_q;
  logic                       finishing_q;
  logic                       image_bank_q;
  logic                       image_slot_q;
  logic                       shadow_bank_q;
  logic            [1:0][1:0] shadow_valid_q;
  logic                       swap_expected;
  logic                       hold_off_expected;
  // Only the slot is read from the header
  // verilator lint_off UNUSEDSIGNAL
  cbp_img_header_t            cfg_header;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      tlast_seen      <= 1'b0;
      since_tlast     <= '0;
      sched_req_delay <= '0;
      rd_delay        <= '0;
    end else begin
      sched_req_delay <= {sched_req_delay[0], sched_req};
      rd_delay        <= {rd_delay[0], rd_any};
      if (s_cfg_tvalid && s_cfg_tready && s_cfg_tlast) begin
        tlast_seen  <= 1'b1;
        since_tlast <= '0;
      end else if (tlast_seen) begin
        since_tlast <= since_tlast + 1'b1;
      end
      if (tlast_seen && !loading) tlast_seen <= 1'b0;
    end
  end

  assign bank0_referenced = (ing_ref_valid && !ing_ref_bank) || (ctrl_ref_valid && !ctrl_ref_bank);
  assign bank1_referenced = (ing_ref_valid && ing_ref_bank) || (ctrl_ref_valid && ctrl_ref_bank);
  assign bank0_write = (prior_we && !prior_bank) || (str_we && !str_bank) ||
      (sched_we && !sched_bank) || (commit && !load_bank);
  assign bank1_write = (prior_we && prior_bank) || (str_we && str_bank) ||
      (sched_we && sched_bank) || (commit && load_bank);

  // Image bounds and slot valid bits
  assign cfg_accept = s_cfg_tvalid && s_cfg_tready;
  assign cfg_header = s_cfg_tdata;
  assign image_start = cfg_accept && !image_open_q && !finishing_q;
  assign image_busy = image_start || image_open_q || finishing_q;
  assign swap_expected = swap_req && !image_busy && (|shadow_valid_q[!shadow_bank_q]);
  assign hold_off_expected = (ing_ref_valid && ing_ref_bank != shadow_bank_q) ||
      (ctrl_ref_valid && ctrl_ref_bank != shadow_bank_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      image_open_q   <= 1'b0;
      finishing_q    <= 1'b0;
      image_bank_q   <= 1'b0;
      image_slot_q   <= 1'b0;
      shadow_bank_q  <= 1'b0;
      shadow_valid_q <= '0;
    end else begin
      if (cfg_accept) begin
        image_open_q <= !s_cfg_tlast;
        finishing_q  <= s_cfg_tlast;
      end else if (commit) begin
        finishing_q <= 1'b0;
      end

      if (image_start) begin
        image_bank_q <= !shadow_bank_q;
        image_slot_q <= cfg_header.slot;
        shadow_valid_q[!shadow_bank_q][cfg_header.slot] <= 1'b0;
      end
      if (commit) begin
        shadow_valid_q[image_bank_q][image_slot_q] <= commit_code == 4'(TBL_OK);
      end

      if (swap_expected) begin
        shadow_bank_q <= !shadow_bank_q;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Configuration stream
  a_tready_low_in_reset :
  assert property (!rst_n |-> !s_cfg_tready);
  a_tready_after_reset :
  assert property (rst_n && reset_seen && !hold_off |-> s_cfg_tready);
  a_tready_hold_off :
  assert property (disable iff (!rst_n) hold_off_expected |-> !s_cfg_tready);
  a_tvalid_held :
  assert property (disable iff (!rst_n) s_cfg_tvalid && !s_cfg_tready |=> s_cfg_tvalid && $stable(
      s_cfg_tdata
  ) && $stable(
      s_cfg_tlast
  ));

  // The code is final at most eight cycles after tlast, with tready low until then
  a_final_in_time :
  assert property (disable iff (!rst_n) tlast_seen |-> since_tlast < FINAL_MAX);
  a_tready_low_finishing :
  assert property (disable iff (!rst_n) tlast_seen && loading |-> !s_cfg_tready);
  a_done_after_commit :
  assert property (disable iff (!rst_n) commit |=> load_done && !loading);
  a_builder_idle_at_ok :
  assert property (disable iff (!rst_n) commit && commit_code == 4'(TBL_OK) |-> !builder_busy);

  // Swap
  a_no_swap_during_load :
  assert property (disable iff (!rst_n) image_busy |=> $stable(active_bank));
  a_swap_only_on_request :
  assert property (disable iff (!rst_n) active_bank == shadow_bank_q);
  a_swap_answered :
  assert property (disable iff (!rst_n) swap_refused == (swap_req && !swap_expected));

  // A referenced bank is never written
  a_bank0_protected :
  assert property (disable iff (!rst_n) bank0_write |-> !bank0_referenced);
  a_bank1_protected :
  assert property (disable iff (!rst_n) bank1_write |-> !bank1_referenced);
  a_load_into_inactive :
  assert property (disable iff (!rst_n) !(active_bank ? bank1_write : bank0_write));
  a_write_bank_is_load_bank :
  assert property (disable iff (!rst_n) !(load_bank ? bank0_write : bank1_write));

  // Schedule descriptors change only two cycles after a request
  a_sched_latency :
  assert property (disable iff (!rst_n || reset_seen) !sched_req_delay[1] |-> $stable(sched_beat));
  a_prior_latency :
  assert property (disable iff (!rst_n || reset_seen) !rd_delay[1] |-> $stable(prior_data));

  // Antecedents
  a_tready_low_in_reset_armed :
  cover property (!rst_n);
  a_tready_after_reset_armed :
  cover property (rst_n && reset_seen && !hold_off);
  a_tready_hold_off_armed :
  cover property (disable iff (!rst_n) hold_off_expected);
  a_tvalid_held_armed :
  cover property (disable iff (!rst_n) s_cfg_tvalid && !s_cfg_tready);
  a_final_in_time_armed :
  cover property (disable iff (!rst_n) tlast_seen);
  a_tready_low_finishing_armed :
  cover property (disable iff (!rst_n) tlast_seen && loading);
  a_done_after_commit_armed :
  cover property (disable iff (!rst_n) commit);
  a_builder_idle_at_ok_armed :
  cover property (disable iff (!rst_n) commit && commit_code == 4'(TBL_OK));
  a_no_swap_during_load_armed :
  cover property (disable iff (!rst_n) image_busy);
  a_bank0_protected_armed :
  cover property (disable iff (!rst_n) bank0_write);
  a_bank1_protected_armed :
  cover property (disable iff (!rst_n) bank1_write);
  a_sched_latency_armed :
  cover property (disable iff (!rst_n || reset_seen) !sched_req_delay[1]);
  a_prior_latency_armed :
  cover property (disable iff (!rst_n || reset_seen) !rd_delay[1]);

endmodule
