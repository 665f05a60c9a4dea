// Port trace for the register check: resets, round, packet, correction and commit events,
// stall runs and every register access, one line each in port_trace.txt of the case folder
module tb_window_port_trace
  import cbp_window_pkg::AXIL_ADDR_W;
  import cbp_window_pkg::AXIL_DATA_W;
  import cbp_window_pkg::AXIS_W;
  import cbp_window_pkg::RND_USER_W;
  import cbp_window_pkg::SYN_USER_W;
  import cbp_window_pkg::COR_USER_W;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,

    input logic                  s_rnd_tvalid,
    input logic                  s_rnd_tready,
    input logic                  s_rnd_tlast,
    input logic [RND_USER_W-1:0] s_rnd_tuser,

    input logic                  m_syn_tvalid,
    input logic                  m_syn_tready,
    input logic                  m_syn_tlast,
    input logic [SYN_USER_W-1:0] m_syn_tuser,

    input logic                  s_cor_tvalid,
    input logic                  s_cor_tready,
    input logic                  s_cor_tlast,
    // Only the sequence number is traced
    // verilator lint_off UNUSEDSIGNAL
    input logic [COR_USER_W-1:0] s_cor_tuser,
    // verilator lint_on UNUSEDSIGNAL

    input logic              m_commit_tvalid,
    input logic              m_commit_tready,
    input logic [AXIS_W-1:0] m_commit_tdata,
    input logic              m_commit_tlast
);

  localparam int unsigned SEQ_W = 16;

  int trace;
  bit in_reset;

  // Rounds
  bit round_started;
  longint round_offer;
  longint round_first;
  int unsigned round_beats;
  logic [RND_USER_W-1:0] round_user;

  // Packets
  bit syn_started;
  longint syn_offer;

  // Corrections
  int unsigned cor_beats;
  longint cor_first;

  // Stall runs
  bit stalling;
  longint stall_from;

  // Register port. The host may have several writes and reads in flight, so requests queue up
  // in order until their response.
  typedef struct {
    longint cycle;
    logic [AXIL_ADDR_W-1:0] addr;
  } address_t;
  typedef struct {
    logic [AXIL_DATA_W-1:0]   value;
    logic [AXIL_DATA_W/8-1:0] strobes;
  } data_t;
  address_t write_addresses[$];
  data_t write_data[$];
  longint write_data_cycles[$];
  longint write_response;
  address_t reads[$];
  longint read_response;

  initial begin
    trace = 0;
    in_reset = 1;
    round_started = 0;
    syn_started = 0;
    cor_beats = 0;
    stalling = 0;
    write_addresses.delete();
    write_data.delete();
    write_data_cycles.delete();
    write_response = -1;
    reads.delete();
    read_response = -1;
    wait (tb_window_pkg::tc != null);
    trace = $fopen({tb_window_pkg::tc.folder, "/port_trace.txt"}, "w");
    if (trace == 0) tb_pkg::fail("cannot write port_trace.txt");
  end

  function automatic void emit(input string line);
    if (trace == 0) return;
    $fdisplay(trace, "%s", line);
    $fflush(trace);
  endfunction

  function automatic void drop_all();
    round_started = 0;
    syn_started = 0;
    cor_beats = 0;
    stalling = 0;
    write_addresses.delete();
    write_data.delete();
    write_data_cycles.delete();
    write_response = -1;
    reads.delete();
    read_response = -1;
  endfunction

  // Monitor variables are updated in order within the edge, so they use blocking assignments.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        if (stalling) emit($sformatf("stall %0d %0d", stall_from, tb_pkg::cycle - 1));
        emit($sformatf("reset %0d", tb_pkg::cycle));
      end
      in_reset = 1;
      drop_all();
    end else begin
      if (in_reset) emit($sformatf("run %0d", tb_pkg::cycle));
      in_reset = 0;

      // Rounds on s_rnd
      if (s_rnd_tvalid && !round_started) begin
        round_started = 1;
        round_offer = tb_pkg::cycle;
        round_beats = 0;
        round_user = s_rnd_tuser;
      end
      if (s_rnd_tvalid && s_rnd_tready) begin
        if (round_beats == 0) begin
          round_first = tb_pkg::cycle;
          emit($sformatf("rnd_first %0d %0d %0d", round_offer, round_first, round_user));
        end
        round_beats++;
        if (s_rnd_tlast) begin
          emit($sformatf(
               "rnd %0d %0d %0d %0d %0d",
               round_offer,
               round_first,
               tb_pkg::cycle,
               round_user,
               round_beats
               ));
          round_started = 0;
        end
      end
      if (s_rnd_tvalid && !s_rnd_tready && !stalling) begin
        stalling   = 1;
        stall_from = tb_pkg::cycle;
      end else if (!(s_rnd_tvalid && !s_rnd_tready) && stalling) begin
        stalling = 0;
        emit($sformatf("stall %0d %0d", stall_from, tb_pkg::cycle - 1));
      end

      // Packets on m_syn
      if (m_syn_tvalid && !syn_started) begin
        syn_started = 1;
        syn_offer   = tb_pkg::cycle;
        emit($sformatf("syn_start %0d", syn_offer));
      end
      if (m_syn_tvalid && m_syn_tready && m_syn_tlast) begin
        emit($sformatf("syn %0d %0d %05h", syn_offer, tb_pkg::cycle, m_syn_tuser));
        syn_started = 0;
      end

      // Corrections on s_cor
      if (s_cor_tvalid && s_cor_tready) begin
        if (cor_beats == 0) begin
          cor_first = tb_pkg::cycle;
          emit($sformatf("cor_start %0d %04h", cor_first, s_cor_tuser[SEQ_W-1:0]));
        end
        cor_beats++;
        if (s_cor_tlast) begin
          emit($sformatf("cor %0d %0d %0d", cor_first, tb_pkg::cycle, cor_beats));
          cor_beats = 0;
        end
      end

      // Commit status beats
      if (m_commit_tvalid && m_commit_tready && m_commit_tlast) begin
        emit($sformatf("commit %0d %016h", tb_pkg::cycle, m_commit_tdata));
      end

      // Register writes, reported at their response
      if (s_axil_awvalid && s_axil_awready)
        write_addresses.push_back('{tb_pkg::cycle, s_axil_awaddr});
      if (s_axil_wvalid && s_axil_wready) begin
        write_data.push_back('{s_axil_wdata, s_axil_wstrb});
        write_data_cycles.push_back(tb_pkg::cycle);
      end
      if (s_axil_bvalid && write_response < 0 && write_addresses.size() > 0 &&
          write_data.size() > 0)
        write_response = tb_pkg::cycle;
      if (s_axil_bvalid && s_axil_bready && write_addresses.size() > 0 && write_data.size() > 0)
      begin
        emit($sformatf(
             "write %0d %0d %03h %08h %01h %0d",
             write_addresses[0].cycle > write_data_cycles[0] ?
                 write_addresses[0].cycle : write_data_cycles[0],
             write_response < 0 ? tb_pkg::cycle : write_response,
             write_addresses[0].addr,
             write_data[0].value,
             write_data[0].strobes,
             s_axil_bresp
             ));
        void'(write_addresses.pop_front());
        void'(write_data.pop_front());
        void'(write_data_cycles.pop_front());
        write_response = -1;
      end

      // Register reads, reported at their response
      if (s_axil_arvalid && s_axil_arready) reads.push_back('{tb_pkg::cycle, s_axil_araddr});
      if (s_axil_rvalid && read_response < 0 && reads.size() > 0) read_response = tb_pkg::cycle;
      if (s_axil_rvalid && s_axil_rready && reads.size() > 0) begin
        emit($sformatf(
             "read %0d %0d %03h %08h %0d",
             reads[0].cycle,
             read_response < 0 ? tb_pkg::cycle : read_response,
             reads[0].addr,
             s_axil_rdata,
             s_axil_rresp
             ));
        void'(reads.pop_front());
        read_response = -1;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // The last stall run of the test
  final begin
    if (trace != 0 && stalling) begin
      $fdisplay(trace, "stall %0d %0d", stall_from, tb_pkg::cycle - 1);
      $fflush(trace);
    end
  end

endmodule
