// Host of the window front end: runs the host script of every segment on the AXI4-Lite port.
// Every task starts and ends just after a falling clock edge, so the access after a reset
// drives the bus in the first cycle after it.
module tb_window_host
  import cbp_window_pkg::AXIL_ADDR_W;
  import cbp_window_pkg::AXIL_DATA_W;
#(
    // In the joined testbench the decoder's host runs first
    parameter bit AFTER_DECODER_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    output logic                     s_axil_awvalid,
    input  logic                     s_axil_awready,
    output logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    output logic [              2:0] s_axil_awprot,
    output logic                     s_axil_wvalid,
    input  logic                     s_axil_wready,
    output logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    output logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_bvalid,
    output logic                     s_axil_bready,
    input  logic [              1:0] s_axil_bresp,
    output logic                     s_axil_arvalid,
    input  logic                     s_axil_arready,
    output logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_rvalid,
    output logic                     s_axil_rready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input  logic [              1:0] s_axil_rresp,
    input  logic                     irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = cbp_window_pkg::REG_ID;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = cbp_window_pkg::REG_IRQ_ENABLE;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = cbp_window_pkg::REG_STATUS;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DRAINED = cbp_window_pkg::REG_COUNTERS + 12'(
      4 * cbp_window_pkg::CNT_DRAINED);
  localparam int unsigned WAIT_DONE_CYCLES = 64;

  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_rready  = 1'b0;
  end

  // The segment whose script runs. A reset of the front end ends it, and every wait below
  // gives up once that happens.
  int segment = 0;

  function automatic bit cut();
    return tb_window_pkg::epoch() != segment;
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  // First response of the running command, noted at the falling edge before the rising edge
  // that samples it, so that the decoder model can still offer a beat in that cycle
  always @(negedge clk) begin
    int command;
    bit noted;
    command = tb_window_pkg::host_command;
    noted   = command < 0 || tb_window_pkg::host_response.exists(command);
    if (rst_n && (s_axil_bvalid || s_axil_rvalid) && !noted)
      tb_window_pkg::host_response[command] = tb_pkg::cycle;
  end

  // Register port
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input logic [AXIL_DATA_W/8-1:0] strobes, output logic [1:0] resp,
                            output bit done);
    bit address_done;
    bit data_done;
    done = 0;
    resp = '1;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = strobes;
    address_done = 0;
    data_done = 0;
    while (!(address_done && data_done) && !cut()) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
    end

    // A reset that cut the request leaves the task at once, so that a reset of one cycle still
    // finds the host ready for the access after it
    if (cut()) return;

    s_axil_bready = 1'b1;
    while (!cut()) begin
      @(posedge clk);
      if (s_axil_bvalid) begin
        resp = s_axil_bresp;
        done = 1;
        break;
      end
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                           output logic [1:0] resp, output bit done);
    done = 0;
    data = '0;
    resp = '1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    while (!cut()) begin
      @(posedge clk);
      if (s_axil_arready) break;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    if (cut()) return;

    s_axil_rready = 1'b1;
    while (!cut()) begin
      @(posedge clk);
      if (s_axil_rvalid) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        done = 1;
        break;
      end
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Two writes and then two reads of one register. The second request of each pair goes up
  // while the response of the first is offered and held back for hold cycles, so that the
  // register file sees a request it cannot take and a response left waiting.
  task automatic overlapped(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input logic [AXIL_DATA_W-1:0] mask, input int hold, input int line);
    int requests;
    int responses;
    int held;
    bit address_fire;
    bit data_fire;
    bit read_fire;

    // Writes
    requests = 0;
    responses = 0;
    held = 0;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = '1;
    while (responses < 2 && !cut()) begin
      @(posedge clk);
      address_fire = s_axil_awvalid && s_axil_awready;
      data_fire = s_axil_wvalid && s_axil_wready;
      if (s_axil_bvalid && !s_axil_bready) held++;
      if (s_axil_bvalid && s_axil_bready) begin
        responses++;
        tb_pkg::check(s_axil_bresp == RESP_OKAY, $sformatf(
                      "segment %0d command %0d: overlapped write %03h response %0d",
                      segment,
                      line,
                      addr,
                      s_axil_bresp
                      ));
      end
      @(negedge clk);
      if (address_fire) s_axil_awvalid = 1'b0;
      if (data_fire) s_axil_wvalid = 1'b0;
      if (requests == 0 && s_axil_bvalid) begin
        requests = 1;
        s_axil_awvalid = 1'b1;
        s_axil_wvalid = 1'b1;
      end
      s_axil_bready = (responses > 0) || (held >= hold);
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    if (cut()) return;

    // Reads
    requests = 0;
    responses = 0;
    held = 0;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    while (responses < 2 && !cut()) begin
      @(posedge clk);
      read_fire = s_axil_arvalid && s_axil_arready;
      if (s_axil_rvalid && !s_axil_rready) held++;
      if (s_axil_rvalid && s_axil_rready) begin
        responses++;
        tb_pkg::check(s_axil_rresp == RESP_OKAY && (s_axil_rdata & mask) == (data & mask),
                      $sformatf(
                      "segment %0d command %0d: overlapped read %03h gave %08h response %0d, expected %08h mask %08h",
                      segment,
                      line,
                      addr,
                      s_axil_rdata,
                      s_axil_rresp,
                      data,
                      mask
                      ));
      end
      @(negedge clk);
      if (read_fire) s_axil_arvalid = 1'b0;
      if (requests == 0 && s_axil_rvalid) begin
        requests = 1;
        s_axil_arvalid = 1'b1;
      end
      s_axil_rready = (responses > 0) || (held >= hold);
    end
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  task automatic write_checked(
      input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
      input logic [AXIL_DATA_W/8-1:0] strobes, input logic [1:0] expected, input int line);
    logic [1:0] resp;
    bit done;
    axil_write(addr, data, strobes, resp, done);
    if (!done) return;
    tb_pkg::check(resp == expected, $sformatf(
                  "segment %0d command %0d: write %03h response %0d, expected %0d",
                  segment,
                  line,
                  addr,
                  resp,
                  expected
                  ));
  endtask

  task automatic read_checked(
      input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] value,
      input logic [AXIL_DATA_W-1:0] mask, input logic [1:0] expected, input int line);
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] resp;
    bit done;
    axil_read(addr, data, resp, done);
    if (!done) return;
    tb_pkg::check(resp == expected && (data & mask) == (value & mask), $sformatf(
                  "segment %0d command %0d: read %03h gave %08h response %0d, expected %08h mask %08h response %0d",
                  segment,
                  line,
                  addr,
                  data,
                  resp,
                  value,
                  mask,
                  expected
                  ));
  endtask

  task automatic read_at_least(input logic [AXIL_ADDR_W-1:0] addr,
                               input logic [AXIL_DATA_W-1:0] value, input int line);
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] resp;
    bit done;
    axil_read(addr, data, resp, done);
    if (!done) return;
    tb_pkg::check(resp == RESP_OKAY && data >= value, $sformatf(
                  "segment %0d command %0d: read %03h gave %0d response %0d, expected at least %0d",
                  segment,
                  line,
                  addr,
                  data,
                  resp,
                  value
                  ));
  endtask

  // Reads a register until the masked value matches, for at most limit cycles
  task automatic wait_register(
      input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] value,
      input logic [AXIL_DATA_W-1:0] mask, input longint limit, input int line);
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] resp;
    bit done;
    longint first;
    first = tb_pkg::cycle;
    while (!cut()) begin
      axil_read(addr, data, resp, done);
      if (!done) return;
      if (resp == RESP_OKAY && (data & mask) == (value & mask)) begin
        tb_pkg::check(1, "");
        return;
      end
      if (tb_pkg::cycle - first > limit) begin
        tb_pkg::fail($sformatf(
                     "segment %0d command %0d: register %03h is %08h after %0d cycles, expected %08h mask %08h",
                     segment,
                     line,
                     addr,
                     data,
                     tb_pkg::cycle - first,
                     value,
                     mask
                     ));
        return;
      end
    end
  endtask

  // Bursts: writes and reads issued back to back on their own channels, with gap cycles of
  // low valid before every request and ready held low for stall cycles at every response
  typedef struct {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] mask;
    logic [AXIL_DATA_W/8-1:0] strobes;
    logic [1:0] resp;
  } request_t;

  task automatic wait_cycles(input int count);
    repeat (count) begin
      if (cut()) break;
      next_cycle();
    end
  endtask

  task automatic send_addresses(input request_t requests[$], input int gap, input bit read);
    foreach (requests[k]) begin
      wait_cycles(gap);
      if (cut()) return;
      if (read) begin
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = requests[k].addr;
      end else begin
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = requests[k].addr;
      end
      while (!cut()) begin
        @(posedge clk);
        if (read ? s_axil_arready : s_axil_awready) break;
      end
      @(negedge clk);
      if (read) s_axil_arvalid = 1'b0;
      else s_axil_awvalid = 1'b0;
    end
  endtask

  task automatic send_data(input request_t requests[$], input int gap);
    foreach (requests[k]) begin
      wait_cycles(gap);
      if (cut()) return;
      s_axil_wvalid = 1'b1;
      s_axil_wdata  = requests[k].data;
      s_axil_wstrb  = requests[k].strobes;
      while (!cut()) begin
        @(posedge clk);
        if (s_axil_wready) break;
      end
      @(negedge clk);
      s_axil_wvalid = 1'b0;
    end
  endtask

  task automatic take_responses(input request_t requests[$], input int stall, input bit read,
                                input int line);
    int held;
    foreach (requests[k]) begin
      held = 0;
      if (read) s_axil_rready = stall == 0;
      else s_axil_bready = stall == 0;
      while (!cut()) begin
        @(posedge clk);
        if (read && s_axil_rvalid && s_axil_rready) begin
          tb_pkg::check(
              s_axil_rresp == requests[k].resp &&
                            (s_axil_rdata & requests[k].mask) == (requests[k].data & requests[k].mask),
              $sformatf(
              "segment %0d command %0d: read %0d of %03h gave %08h response %0d, expected %08h mask %08h response %0d",
              segment,
              line,
              k,
              requests[k].addr,
              s_axil_rdata,
              s_axil_rresp,
              requests[k].data,
              requests[k].mask,
              requests[k].resp
              ));
          break;
        end
        if (!read && s_axil_bvalid && s_axil_bready) begin
          tb_pkg::check(s_axil_bresp == requests[k].resp, $sformatf(
                        "segment %0d command %0d: write %0d to %03h response %0d, expected %0d",
                        segment,
                        line,
                        k,
                        requests[k].addr,
                        s_axil_bresp,
                        requests[k].resp
                        ));
          break;
        end
        if (read ? s_axil_rvalid : s_axil_bvalid) held++;
        @(negedge clk);
        if (held >= stall) begin
          if (read) s_axil_rready = 1'b1;
          else s_axil_bready = 1'b1;
        end
      end
      @(negedge clk);
      if (read) s_axil_rready = 1'b0;
      else s_axil_bready = 1'b0;
    end
  endtask

  task automatic burst(input int gaps[5], input request_t writes[$], input request_t reads[$],
                       input int line);
    fork
      send_addresses(writes, gaps[0], 1'b0);
      send_data(writes, gaps[1]);
      take_responses(writes, gaps[2], 1'b0, line);
      send_addresses(reads, gaps[3], 1'b1);
      take_responses(reads, gaps[4], 1'b1, line);
    join
  endtask

  // burst <aw gap> <w gap> <b stall> <ar gap> <r stall> <writes> <reads>, then
  // <address> <data> <strobes> <response> per write and <address> <value> <mask> <response>
  // per read
  function automatic bit burst_fields(input string tokens[$]);
    int writes;
    int reads;
    if (tokens.size() < 8) return 0;
    writes = tb_pkg::dec_value(tokens[6]);
    reads  = tb_pkg::dec_value(tokens[7]);
    return writes >= 0 && reads >= 0 && tokens.size() == 8 + 4 * (writes + reads);
  endfunction

  task automatic write_strobed(input logic [AXIL_ADDR_W-1:0] addr,
                               input logic [AXIL_DATA_W-1:0] data,
                               input logic [AXIL_DATA_W/8-1:0] strobes, input int line);
    int gaps[5] = '{default: 0};
    request_t writes[$];
    request_t reads[$];
    writes.push_back('{addr, data, '0, strobes, RESP_OKAY});
    burst(gaps, writes, reads, line);
  endtask

  task automatic run_burst(input string tokens[$], input int line);
    int gaps[5];
    request_t writes[$];
    request_t reads[$];
    request_t item;
    int at;
    for (int g = 0; g < 5; g++) gaps[g] = tb_pkg::dec_value(tokens[1+g]);
    at = 8;
    for (int k = 0; k < tb_pkg::dec_value(tokens[6]); k++) begin
      item.addr = AXIL_ADDR_W'(tb_pkg::hex_value(tokens[at]));
      item.data = AXIL_DATA_W'(tb_pkg::hex_value(tokens[at+1]));
      item.strobes = (AXIL_DATA_W / 8)'(tb_pkg::hex_value(tokens[at+2]));
      item.resp = 2'(tb_pkg::hex_value(tokens[at+3]));
      item.mask = '0;
      writes.push_back(item);
      at += 4;
    end
    for (int k = 0; k < tb_pkg::dec_value(tokens[7]); k++) begin
      item.addr = AXIL_ADDR_W'(tb_pkg::hex_value(tokens[at]));
      item.data = AXIL_DATA_W'(tb_pkg::hex_value(tokens[at+1]));
      item.mask = AXIL_DATA_W'(tb_pkg::hex_value(tokens[at+2]));
      item.resp = 2'(tb_pkg::hex_value(tokens[at+3]));
      item.strobes = '0;
      reads.push_back(item);
      at += 4;
    end
    burst(gaps, writes, reads, line);
  endtask

  // A write and a read on the bus while rst_n is low, to show that neither is taken. They are
  // dropped before the first cycle after the reset, or replaced by the segment's access.
  task automatic requests_in_reset(input logic on);
    s_axil_awvalid = on;
    s_axil_awaddr  = REG_IRQ_ENABLE;
    s_axil_wvalid  = on;
    s_axil_wdata   = '1;
    s_axil_wstrb   = '1;
    s_axil_arvalid = on;
    s_axil_araddr  = REG_ID;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  task automatic access (input tb_window_pkg::segment_item item);
    longint first;
    first = tb_pkg::cycle;
    fork
      write_checked(item.write_addr, item.write_data, '1, RESP_OKAY, 0);
      read_checked(item.read_addr, item.read_value, item.read_mask, RESP_OKAY, 0);
    join
    tb_pkg::check(tb_pkg::first_cycle == first, $sformatf(
                  "segment %0d: access made in cycle %0d, first cycle after reset %0d",
                  segment,
                  first,
                  tb_pkg::first_cycle
                  ));
    tb_pkg::check(
        tb_pkg::first_cycle_moves[tb_pkg::FIRST_AW] &&
                  tb_pkg::first_cycle_moves[tb_pkg::FIRST_W] &&
                  tb_pkg::first_cycle_moves[tb_pkg::FIRST_AR] &&
                  tb_pkg::first_cycle_moves[tb_pkg::FIRST_COR_READY],
        $sformatf(
        "segment %0d: first cycle after reset moved only %b (cor_ready at 5, ar, w, aw)",
        segment,
        tb_pkg::first_cycle_moves
        ));
  endtask

  function automatic int type_of(input string token);
    return tb_pkg::dec_value(token) & 1;
  endfunction

  function automatic int arguments_of(input string command);
    case (command)
      "write", "write_err", "read_min": return 2;
      "write_strobe", "write_strb": return 3;
      "read", "wait_status": return 3;
      "wait_reg", "overlap": return 4;
      "read_err", "read_drained", "idle", "wait_rounds", "irq": return 1;
      "wait_syn", "wait_commit": return 2;
      "wait_done": return 0;
      default: return -1;
    endcase
  endfunction

  task automatic run_command(input string tokens[$], input int line);
    int kind;
    case (tokens[0])
      "burst": run_burst(tokens, line);
      "write_strobe": begin
        write_strobed(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), (AXIL_DATA_W / 8)'(tb_pkg::hex_value(tokens[3])), line);
      end
      "write": begin
        write_checked(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), '1, RESP_OKAY, line);
      end
      "write_strb": begin
        write_checked(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), (AXIL_DATA_W / 8)'(tb_pkg::hex_value(tokens[3])), RESP_OKAY,
                      line);
      end
      "write_err": begin
        write_checked(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), '1, RESP_SLVERR, line);
      end
      "read": begin
        read_checked(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                     tokens[2])), AXIL_DATA_W'(tb_pkg::hex_value(tokens[3])), RESP_OKAY, line);
      end
      "read_err": begin
        read_checked(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), '0, '1, RESP_SLVERR, line);
      end
      "read_drained": begin
        read_checked(REG_CNT_DRAINED, AXIL_DATA_W'(tb_pkg::hex_value(tokens[1]
                     )) + AXIL_DATA_W'(tb_window_pkg::stale_corrections), '1, RESP_OKAY, line);
      end
      "read_min": begin
        read_at_least(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), line);
      end
      "wait_status": begin
        wait_register(REG_STATUS, AXIL_DATA_W'(tb_pkg::hex_value(tokens[1])),
                      AXIL_DATA_W'(tb_pkg::hex_value(tokens[2])), longint'(tb_pkg::dec_value(
                      tokens[3])), line);
      end
      "wait_reg": begin
        wait_register(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), AXIL_DATA_W'(tb_pkg::hex_value(tokens[3])),
                      longint'(tb_pkg::dec_value(tokens[4])), line);
      end
      "overlap": begin
        overlapped(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                   tokens[2])), AXIL_DATA_W'(tb_pkg::hex_value(tokens[3])), tb_pkg::dec_value(
                   tokens[4]), line);
      end
      "idle": begin
        repeat (tb_pkg::dec_value(
            tokens[1]
        )) begin
          if (cut()) break;
          next_cycle();
        end
      end
      "wait_rounds": begin
        while (!cut() && tb_window_pkg::rounds_done < tb_pkg::dec_value(tokens[1])) next_cycle();
      end
      "wait_syn": begin
        kind = type_of(tokens[1]);
        while (!cut() && tb_window_pkg::seen_windows(
            segment, kind
        ) <= tb_pkg::dec_value(
            tokens[2]
        ))
        next_cycle();
      end
      "wait_commit": begin
        kind = type_of(tokens[1]);
        while (!cut() && tb_window_pkg::seen_commits(
            segment, kind
        ) <= tb_pkg::dec_value(
            tokens[2]
        ))
        next_cycle();
      end
      "wait_done": begin
        while (!cut() && !tb_window_pkg::segment_done()) next_cycle();
        repeat (WAIT_DONE_CYCLES) begin
          if (cut()) break;
          next_cycle();
        end
      end
      "irq": begin
        @(posedge clk);
        if (!cut()) begin
          tb_pkg::check(irq === (tb_pkg::dec_value(tokens[1]) != 0), $sformatf(
                        "segment %0d command %0d: irq %b in cycle %0d, expected %s",
                        segment,
                        line,
                        irq,
                        tb_pkg::cycle,
                        tokens[1]
                        ));
        end
        @(negedge clk);
      end
      default: begin
        tb_pkg::fail($sformatf(
                     "segment %0d command %0d: unknown command %s", segment, line, tokens[0]));
      end
    endcase
  endtask

  // Scripts, one per segment. The script of a segment starts in the first cycle after the
  // reset that begins it.
  initial begin
    string tokens[$];
    wait (tb_window_pkg::tc != null && rst_n === 1'b1);
    if (AFTER_DECODER_HOST) wait (tb_pkg::host_done);
    foreach (tb_window_pkg::tc.segments[s]) begin
      if (s > 0) begin
        while (tb_window_pkg::epoch() < s) @(negedge clk);
        segment = s;
        requests_in_reset(1'b1);
        wait (rst_n === 1'b1);
        requests_in_reset(1'b0);
        if (tb_window_pkg::tc.segments[s].access) access (tb_window_pkg::tc.segments[s]);
      end
      segment = s;
      if (tb_window_pkg::tc.host.exists(s)) begin
        foreach (tb_window_pkg::tc.host[s][n]) begin
          if (cut()) break;
          tokens = tb_window_pkg::tc.host[s][n];
          if (tb_window_pkg::host_segment != s) begin
            tb_window_pkg::host_started.delete();
            tb_window_pkg::host_response.delete();
          end
          tb_window_pkg::host_segment = s;
          tb_window_pkg::host_started[n] = tb_pkg::cycle;
          if (tokens[0] == "burst" ? !burst_fields(
                  tokens
              ) : tokens.size() != 1 + arguments_of(
                  tokens[0]
              )) begin
            tb_pkg::fail(
                $sformatf(
                "segment %0d command %0d: unknown command or wrong number of fields", s, n + 1));
            continue;
          end
          tb_window_pkg::host_command = n;
          run_command(tokens, n + 1);
          tb_window_pkg::host_command = -1;
        end
      end
      if (!cut()) tb_window_pkg::host_finished = s;
    end
    tb_window_pkg::host_done = 1;
  end

endmodule
