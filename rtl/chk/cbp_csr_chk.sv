// AXI4-Lite protocol and CONTROL pulse checks of the register file
module cbp_csr_chk
  import cbp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [            3:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp,
    input logic                   swap_req
);

  // Requests accepted and not yet answered
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (awvalid && awready) aw_open <= 1'b1;
      if (wvalid && wready) w_open <= 1'b1;
      if (bvalid && bready) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (arvalid && arready) ar_open <= 1'b1;
      if (rvalid && rready) ar_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  // Reset and the first cycle after it
  a_ready_low_in_reset :
  assert property (!rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);
  a_ready_after_reset :
  assert property (rst_n && reset_seen |-> awready && wready && arready);

  // Slave outputs hold until accepted
  a_bvalid_held :
  assert property (disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp));
  a_rvalid_held :
  assert property (disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // Master inputs hold until accepted
  a_awvalid_held :
  assert property (disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(awaddr));
  a_wvalid_held :
  assert property (disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ));
  a_arvalid_held :
  assert property (disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(araddr));

  // One outstanding request per direction and one response per request
  a_one_write :
  assert property (disable iff (!rst_n) awvalid && awready |-> !aw_open);
  a_one_wdata :
  assert property (disable iff (!rst_n) wvalid && wready |-> !w_open);
  a_one_read :
  assert property (disable iff (!rst_n) arvalid && arready |-> !ar_open);
  a_b_answers_write :
  assert property (disable iff (!rst_n) bvalid |-> aw_open && w_open);
  a_r_answers_read :
  assert property (disable iff (!rst_n) rvalid |-> ar_open);
  a_b_not_repeated :
  assert property (disable iff (!rst_n) bvalid && bready |=> !bvalid);
  a_r_not_repeated :
  assert property (disable iff (!rst_n) rvalid && rready |=> !rvalid);

  // SWAP is a single pulse in the first cycle of its write response
  a_swap_pulse :
  assert property (disable iff (!rst_n) swap_req |=> !swap_req);
  a_swap_with_b :
  assert property (disable iff (!rst_n) swap_req |-> bvalid && !$past(bvalid));

  // Antecedents
  a_ready_low_in_reset_armed :
  cover property (!rst_n);
  a_ready_after_reset_armed :
  cover property (rst_n && reset_seen);
  a_bvalid_held_armed :
  cover property (disable iff (!rst_n) bvalid && !bready);
  a_rvalid_held_armed :
  cover property (disable iff (!rst_n) rvalid && !rready);
  a_awvalid_held_armed :
  cover property (disable iff (!rst_n) awvalid && !awready);
  a_wvalid_held_armed :
  cover property (disable iff (!rst_n) wvalid && !wready);
  a_arvalid_held_armed :
  cover property (disable iff (!rst_n) arvalid && !arready);
  a_one_write_armed :
  cover property (disable iff (!rst_n) awvalid && awready);
  a_one_wdata_armed :
  cover property (disable iff (!rst_n) wvalid && wready);
  a_one_read_armed :
  cover property (disable iff (!rst_n) arvalid && arready);
  a_b_answers_write_armed :
  cover property (disable iff (!rst_n) bvalid);
  a_r_answers_read_armed :
  cover property (disable iff (!rst_n) rvalid);
  a_b_not_repeated_armed :
  cover property (disable iff (!rst_n) bvalid && bready);
  a_r_not_repeated_armed :
  cover property (disable iff (!rst_n) rvalid && rready);
  a_swap_pulse_armed :
  cover property (disable iff (!rst_n) swap_req);
  a_swap_with_b_armed :
  cover property (disable iff (!rst_n) swap_req);

endmodule
