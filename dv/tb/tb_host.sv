// Host loader: runs host.txt as AXI4-Lite master and configuration-stream driver.
// Every task starts and ends just after a falling clock edge, so the next command can
// drive the bus in the very next cycle (this is how an access right after a reset is made).
module tb_host
  import cbp_pkg::*;
(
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

    output logic              s_cfg_tvalid,
    input  logic              s_cfg_tready,
    output logic [AXIS_W-1:0] s_cfg_tdata,
    output logic              s_cfg_tlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned STATUS_LOADING = 1;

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
    s_cfg_tvalid   = 1'b0;
    s_cfg_tdata    = '0;
    s_cfg_tlast    = 1'b0;
  end

  // Cycles from the start of the last write to its handshakes and to its response
  longint write_taken = -1;
  longint write_response = -1;

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input logic [1:0] expected = RESP_OKAY);
    bit address_done;
    bit data_done;
    longint start;
    start = tb_pkg::cycle;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = '1;
    address_done = 0;
    data_done = 0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
    end
    write_taken   = tb_pkg::cycle - 1 - start;

    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    write_response = tb_pkg::cycle - start;
    tb_pkg::check(s_axil_bresp == expected, $sformatf(
                  "write %02h: response %0d, expected %0d", addr, s_axil_bresp, expected));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // Rising edges of the last read up to and including its address handshake
  int read_waited = 0;

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                           output logic [1:0] resp);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    read_waited = 0;
    do begin
      @(posedge clk);
      read_waited++;
    end while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;

    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Overlapping requests
  // The second request goes on the bus in the cycle after the first one's handshakes, and the
  // first response is then held back for stall cycles, so the slave must keep its response
  // valid and the master must keep its second request on the bus.
  task automatic axil_write_pair(
      input logic [AXIL_ADDR_W-1:0] first_addr, input logic [AXIL_DATA_W-1:0] first_data,
      input logic [AXIL_ADDR_W-1:0] second_addr, input logic [AXIL_DATA_W-1:0] second_data,
      input int stall, input int line);
    bit address_done;
    bit data_done;
    bit answered;
    int held;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = first_addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = first_data;
    s_axil_wstrb   = '1;
    while (s_axil_awvalid || s_axil_wvalid) begin
      @(posedge clk);
      address_done = s_axil_awvalid && s_axil_awready;
      data_done = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
    end

    s_axil_awvalid = 1'b1;
    s_axil_awaddr = second_addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = second_data;
    answered = 0;
    held = 0;
    while (!answered) begin
      @(posedge clk);
      address_done = s_axil_awvalid && s_axil_awready;
      data_done = s_axil_wvalid && s_axil_wready;
      if (s_axil_bvalid && s_axil_bready) begin
        tb_pkg::check(s_axil_bresp == RESP_OKAY, $sformatf(
                      "host.txt command %0d: first write response %0d", line, s_axil_bresp));
        answered = 1;
      end else if (s_axil_bvalid) begin
        held++;
      end
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
      s_axil_bready = !answered && held >= stall;
    end

    while (s_axil_awvalid || s_axil_wvalid) begin
      @(posedge clk);
      address_done = s_axil_awvalid && s_axil_awready;
      data_done = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    tb_pkg::check(s_axil_bresp == RESP_OKAY, $sformatf(
                  "host.txt command %0d: second write response %0d", line, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read_pair(input logic [AXIL_ADDR_W-1:0] first_addr,
                                input logic [AXIL_ADDR_W-1:0] second_addr, input int stall,
                                output logic [AXIL_DATA_W-1:0] first_data,
                                output logic [AXIL_DATA_W-1:0] second_data, input int line);
    bit answered;
    bit taken;
    int held;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = first_addr;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);

    s_axil_araddr = second_addr;
    answered = 0;
    taken = 0;
    held = 0;
    while (!answered) begin
      @(posedge clk);
      taken = taken || s_axil_arvalid && s_axil_arready;
      if (s_axil_rvalid && s_axil_rready) begin
        tb_pkg::check(s_axil_rresp == RESP_OKAY, $sformatf(
                      "host.txt command %0d: first read response %0d", line, s_axil_rresp));
        first_data = s_axil_rdata;
        answered   = 1;
      end else if (s_axil_rvalid) begin
        held++;
      end
      @(negedge clk);
      if (taken) s_axil_arvalid = 1'b0;
      s_axil_rready = !answered && held >= stall;
    end

    if (!taken) begin
      do @(posedge clk); while (!s_axil_arready);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
    end
    s_axil_rready = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    tb_pkg::check(s_axil_rresp == RESP_OKAY, $sformatf(
                  "host.txt command %0d: second read response %0d", line, s_axil_rresp));
    second_data = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic load_image(input string file);
    tb_pkg::text_file image;
    image = new({tb_pkg::tc.folder, "/", file});
    if (!image.found || image.lines.size() == 0) begin
      tb_pkg::fail($sformatf("missing or empty image %s", image.path));
      return;
    end
    foreach (image.lines[n]) begin
      s_cfg_tvalid = 1'b1;
      s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
      s_cfg_tlast  = n == image.lines.size() - 1;
      do @(posedge clk); while (!s_cfg_tready);
      @(negedge clk);
    end
    s_cfg_tvalid = 1'b0;
    s_cfg_tlast  = 1'b0;
  endtask

  // Image sent in the background by load_start. A reset cuts it: its beat stays on the bus
  // through the reset and is dropped before the first cycle after it.
  bit image_running = 0;
  bit image_cut = 0;
  bit image_was_cut = 0;
  int image_beats = 0;

  task automatic load_start(input string file);
    tb_pkg::text_file image;
    image = new({tb_pkg::tc.folder, "/", file});
    if (!image.found || image.lines.size() == 0) begin
      tb_pkg::fail($sformatf("missing or empty image %s", image.path));
      return;
    end
    image_running = 1;
    image_cut = 0;
    image_was_cut = 0;
    image_beats = 0;
    fork
      begin
        foreach (image.lines[n]) begin
          s_cfg_tvalid = 1'b1;
          s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
          s_cfg_tlast  = n == image.lines.size() - 1;
          do @(posedge clk); while (!s_cfg_tready && !image_cut);
          if (image_cut) break;
          image_beats++;
          @(negedge clk);
        end
        if (!image_cut) begin
          s_cfg_tvalid = 1'b0;
          s_cfg_tlast  = 1'b0;
        end
        image_was_cut = image_cut;
        image_running = 0;
      end
    join_none
  endtask

  // Called at the falling edge before the first reset cycle, where no beat can be taken
  task automatic cut_image();
    if (image_running) image_cut = 1;
  endtask

  task automatic drop_cut_image();
    if (image_cut) begin
      s_cfg_tvalid = 1'b0;
      s_cfg_tlast  = 1'b0;
      image_cut    = 0;
    end
  endtask

  task automatic wait_load();
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] resp;
    do begin
      axil_read(REG_STATUS, data, resp);
      tb_pkg::check(resp == RESP_OKAY, "STATUS read response");
    end while (data[STATUS_LOADING]);
  endtask

  task automatic wait_done();
    while (tb_pkg::corrections_received < tb_pkg::corrections_due() || !tb_pkg::exports_complete())
      @(negedge clk);
  endtask

  // Reset commands. While rst_n is low the host keeps a write, a read and a configuration beat
  // on the bus, to show that no port takes them, and drops them before the first cycle after.
  task automatic requests_in_reset(input logic on);
    s_axil_awvalid = on;
    s_axil_awaddr  = REG_BUDGET;
    s_axil_wvalid  = on;
    s_axil_wdata   = 32'h0000_0040;
    s_axil_wstrb   = '1;
    s_axil_arvalid = on;
    s_axil_araddr  = REG_ID;
    if (!(on && image_running)) begin
      s_cfg_tvalid = on;
      s_cfg_tdata  = '0;
      s_cfg_tlast  = on;
    end
  endtask

  task automatic reset_at(input string when, input int length);
    longint target;
    target = tb_pkg::cycle;
    if (when != "now") target = tb_pkg::traffic_start + longint'(tb_pkg::dec_value(when));
    if (tb_pkg::cycle > target) begin
      tb_pkg::fail(
          $sformatf(
          "reset_at %s: traffic cycle %0d has passed", when, tb_pkg::cycle - tb_pkg::traffic_start
          ));
    end
    while (tb_pkg::cycle < target) @(negedge clk);
    tb_pkg::reset_request = length;
    cut_image();
    requests_in_reset(1'b1);
    wait (tb_pkg::reset_request == 0);
    requests_in_reset(1'b0);
    drop_cut_image();
  endtask

  // A write and a read whose responses are left waiting, then a reset. Neither response may
  // be offered while rst_n is low or after it.
  task automatic reset_pending(input logic [AXIL_ADDR_W-1:0] write_addr,
                               input logic [AXIL_DATA_W-1:0] write_data,
                               input logic [AXIL_ADDR_W-1:0] read_addr, input int length);
    bit address_done;
    bit data_done;
    bit read_done;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = write_addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = write_data;
    s_axil_wstrb = '1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = read_addr;
    address_done = 0;
    data_done = 0;
    read_done = 0;
    while (!(address_done && data_done && read_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1;
      if (s_axil_arvalid && s_axil_arready) read_done = 1;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
      if (read_done) s_axil_arvalid = 1'b0;
    end

    while (!(s_axil_bvalid && s_axil_rvalid)) @(negedge clk);
    tb_pkg::reset_request = length;
    cut_image();
    wait (tb_pkg::reset_request == 0);
    drop_cut_image();
  endtask

  // Only the address or only the data of a write, then a reset. A design that kept the half
  // it took would pair it with the next write. Made right after a reset, where both channels
  // must be ready.
  task automatic reset_half(input string channel, input logic [AXIL_DATA_W-1:0] value,
                            input int length);
    if (channel == "aw") begin
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = value[AXIL_ADDR_W-1:0];
    end else begin
      s_axil_wvalid = 1'b1;
      s_axil_wdata  = value;
      s_axil_wstrb  = '1;
    end
    do
      @(posedge clk);
    while (!(s_axil_awvalid && s_axil_awready || s_axil_wvalid && s_axil_wready));
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    tb_pkg::reset_request = length;
    cut_image();
    wait (tb_pkg::reset_request == 0);
    drop_cut_image();
  endtask

  // Sends the first beats of an image, keeps the next one on the bus into a reset and drops
  // the rest of the image. With every beat sent the reset lands while the checks finish. A
  // carried image instead keeps that beat on the bus through the reset and sends the rest
  // from the first cycle after it.
  task automatic load_reset(input string file, input int beats, input int length,
                            input bit carry = 1'b0);
    tb_pkg::text_file image;
    image = new({tb_pkg::tc.folder, "/", file});
    if (!image.found || beats < 1 || beats + int'(carry) > image.lines.size()) begin
      tb_pkg::fail($sformatf(
                   "load_reset: %s is missing or shorter than %0d beats", image.path, beats));
      return;
    end
    for (int n = 0; n < beats; n++) begin
      s_cfg_tvalid = 1'b1;
      s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
      s_cfg_tlast  = n == image.lines.size() - 1;
      do @(posedge clk); while (!s_cfg_tready);
      @(negedge clk);
    end
    s_cfg_tvalid = beats < image.lines.size();
    s_cfg_tlast  = beats == image.lines.size() - 1;
    if (s_cfg_tvalid) s_cfg_tdata = tb_pkg::hex_value(image.lines[beats][0]);
    tb_pkg::reset_request = length;
    if (carry) begin
      for (int n = beats; n < image.lines.size(); n++) begin
        s_cfg_tvalid = 1'b1;
        s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
        s_cfg_tlast  = n == image.lines.size() - 1;
        do @(posedge clk); while (!(s_cfg_tready && rst_n));
        @(negedge clk);
      end
      s_cfg_tvalid = 1'b0;
      s_cfg_tlast  = 1'b0;
      return;
    end
    @(negedge clk);
    s_cfg_tvalid = 1'b0;
    s_cfg_tlast  = 1'b0;
    wait (tb_pkg::reset_request == 0);
  endtask

  // A bank swap write with rst_n low from the cycle its response would become valid, moved by
  // offset, and the first beat of an image offered in the first reset cycle. The design
  // decides when a response comes, so a write of 0 to CONTROL, which does nothing, measures
  // it first on the same idle port.
  task automatic reset_swap(input string file, input int offset, input int length);
    tb_pkg::text_file image;
    longint start;
    longint target;
    longint taken;
    longint response;
    bit address_done;
    bit data_done;
    bit image_used;
    image_used = file != "-";
    if (image_used) begin
      image = new({tb_pkg::tc.folder, "/", file});
      if (!image.found || image.lines.size() == 0) begin
        tb_pkg::fail($sformatf("missing or empty image %s", image.path));
        return;
      end
    end

    axil_write(REG_CONTROL, '0);
    start  = tb_pkg::cycle;
    target = start + write_response + longint'(offset);
    if (target < start) begin
      tb_pkg::fail($sformatf("reset_swap: offset %0d comes before the write", offset));
      return;
    end

    s_axil_awvalid = 1'b1;
    s_axil_awaddr = REG_CONTROL;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = AXIL_DATA_W'(1);
    s_axil_wstrb = '1;
    address_done = 0;
    data_done = 0;
    taken = -1;
    response = -1;
    while (tb_pkg::cycle < target) begin
      @(posedge clk);
      if (s_axil_bvalid && response < 0) response = tb_pkg::cycle - start;
      if (s_axil_awvalid && s_axil_awready) address_done = 1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1;
      if (address_done && data_done && taken < 0) taken = tb_pkg::cycle - start;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
      s_axil_bready = address_done && data_done;
    end
    tb_pkg::check(
        taken < 0 || taken == write_taken, $sformatf(
        "reset_swap: write taken after %0d cycles, the probe write after %0d", taken, write_taken));
    tb_pkg::check(offset > 0 ? response == write_response : response < 0, $sformatf(
                  "reset_swap: response after %0d cycles, the probe's after %0d, offset %0d",
                  response,
                  write_response,
                  offset
                  ));

    if (image_used) begin
      s_cfg_tvalid = 1'b1;
      s_cfg_tdata  = tb_pkg::hex_value(image.lines[0][0]);
      s_cfg_tlast  = image.lines.size() == 1;
    end
    tb_pkg::reset_request = length;
    wait (tb_pkg::reset_request == 0);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_cfg_tvalid = 1'b0;
    s_cfg_tlast = 1'b0;
  endtask

  // A write, a read and the first beat of an image in the same cycle. Made right after a
  // reset, the port checker's record of that cycle must show every port taking its transfer.
  task automatic access_all(input string tokens[$], input int line);
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] value;
    logic [AXIL_DATA_W-1:0] mask;
    logic [1:0] resp;
    longint first;
    first = tb_pkg::cycle;
    value = AXIL_DATA_W'(tb_pkg::hex_value(tokens[4]));
    mask  = AXIL_DATA_W'(tb_pkg::hex_value(tokens[5]));
    fork
      axil_write(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                 tokens[2])));
      begin
        axil_read(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[3])), data, resp);
        tb_pkg::check(resp == RESP_OKAY, $sformatf(
                      "host.txt command %0d: read response %0d", line, resp));
        tb_pkg::check((data & mask) == (value & mask), $sformatf(
                      "host.txt command %0d: read %s gave %08h, expected %08h mask %08h",
                      line,
                      tokens[3],
                      data,
                      value,
                      mask
                      ));
      end
      load_image(tokens[6]);
    join
    tb_pkg::check(tb_pkg::first_cycle == first, $sformatf(
                  "host.txt command %0d: access made in cycle %0d, first cycle after reset %0d",
                  line,
                  first,
                  tb_pkg::first_cycle
                  ));
    tb_pkg::check(&tb_pkg::first_cycle_moves, $sformatf(
                  "host.txt command %0d: first cycle after reset moved only %b (post_ready, cor_ready, syn, cfg, ar, w, aw)",
                  line,
                  tb_pkg::first_cycle_moves
                  ));
  endtask

  // A read whose address must be taken in traffic cycle tokens[1], so that it samples exactly
  // that cycle
  task automatic read_at(input string tokens[$], input int line);
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] value;
    logic [AXIL_DATA_W-1:0] mask;
    logic [1:0] resp;
    longint target;
    target = longint'(tb_pkg::dec_value(tokens[1]));
    value  = AXIL_DATA_W'(tb_pkg::hex_value(tokens[3]));
    mask   = AXIL_DATA_W'(tb_pkg::hex_value(tokens[4]));
    tb_pkg::check(tb_pkg::cycle - tb_pkg::traffic_start <= target, $sformatf(
                  "host.txt command %0d: read_at %0d reached in traffic cycle %0d",
                  line,
                  target,
                  tb_pkg::cycle - tb_pkg::traffic_start
                  ));
    while (tb_pkg::cycle - tb_pkg::traffic_start < target) @(negedge clk);
    tb_pkg::release_origin = 0;
    axil_read(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[2])), data, resp);
    tb_pkg::check(read_waited == 1, $sformatf(
                  "host.txt command %0d: read address taken %0d cycles after traffic cycle %0d",
                  line,
                  read_waited - 1,
                  target
                  ));
    tb_pkg::check(resp == RESP_OKAY, $sformatf("host.txt command %0d: read response %0d", line, resp
                  ));
    tb_pkg::check((data & mask) == (value & mask), $sformatf(
                  "host.txt command %0d: read %s in traffic cycle %0d gave %08h, expected %08h mask %08h",
                  line,
                  tokens[2],
                  target,
                  data,
                  value,
                  mask
                  ));
  endtask

  // Commands that drive the configuration stream, which an image of load_start still holds
  function automatic bit drives_cfg(input string command);
    case (command)
      "load", "load_reset", "load_carry", "reset_swap", "access", "load_write", "load_with_write",
          "load_window", "load_start":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_command(input string tokens[$], input int line);
    string state;
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] value;
    logic [AXIL_DATA_W-1:0] mask;
    logic [1:0] resp;
    case (tokens[0])
      "write": begin
        axil_write(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                   tokens[2])));
      end
      "read": begin
        value = AXIL_DATA_W'(tb_pkg::hex_value(tokens[2]));
        mask  = AXIL_DATA_W'(tb_pkg::hex_value(tokens[3]));
        axil_read(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), data, resp);
        tb_pkg::check(resp == RESP_OKAY, $sformatf(
                      "host.txt command %0d: read response %0d", line, resp));
        tb_pkg::check((data & mask) == (value & mask), $sformatf(
                      "host.txt command %0d: read %s gave %08h, expected %08h mask %08h",
                      line,
                      tokens[1],
                      data,
                      value,
                      mask
                      ));
      end
      "write_err": begin
        axil_write(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                   tokens[2])), RESP_SLVERR);
      end
      "read_err": begin
        axil_read(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), data, resp);
        tb_pkg::check(resp == RESP_SLVERR && data == '0, $sformatf(
                      "host.txt command %0d: read %s gave response %0d data %08h, expected SLVERR and 0",
                      line,
                      tokens[1],
                      resp,
                      data
                      ));
      end
      "load": load_image(tokens[1]);
      "wait_load": wait_load();
      "idle": repeat (tb_pkg::dec_value(tokens[1])) @(negedge clk);
      "start": begin
        tb_pkg::traffic_start = tb_pkg::cycle;
        tb_pkg::starts++;
      end
      "wait_done": wait_done();
      "reset": begin
        tb_pkg::reset_request = tb_pkg::dec_value(tokens[1]);
        cut_image();
        wait (tb_pkg::reset_request == 0);
        drop_cut_image();
      end
      "reset_at": reset_at(tokens[1], tb_pkg::dec_value(tokens[2]));
      "reset_pending": begin
        reset_pending(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                      tokens[2])), AXIL_ADDR_W'(tb_pkg::hex_value(tokens[3])), tb_pkg::dec_value(
                      tokens[4]));
      end
      "load_reset":
      load_reset(tokens[1], tb_pkg::dec_value(tokens[2]), tb_pkg::dec_value(tokens[3]));
      "load_carry":
      load_reset(tokens[1], tb_pkg::dec_value(tokens[2]), tb_pkg::dec_value(tokens[3]), 1'b1);
      "reset_swap":
      reset_swap(tokens[1], tb_pkg::dec_value(tokens[2]), tb_pkg::dec_value(tokens[3]));
      "carry": tb_pkg::carry_packet[int'(tb_pkg::hex_value(tokens[1]))] = 1;
      "access": access_all(tokens, line);
      "reset_half": begin
        reset_half(tokens[1], AXIL_DATA_W'(tb_pkg::hex_value(tokens[2])), tb_pkg::dec_value(
                   tokens[3]));
      end
      "load_start": load_start(tokens[1]);
      "load_cut": begin
        if (image_running) state = "still running";
        else if (image_was_cut) state = "cut";
        else state = "complete";
        tb_pkg::check(!image_running && image_was_cut && image_beats == tb_pkg::dec_value(tokens[1]
                      ), $sformatf(
                      "host.txt command %0d: image of load_start %s after %0d beats, expected a cut after %s",
                      line,
                      state,
                      image_beats,
                      tokens[1]
                      ));
      end
      "read_at": read_at(tokens, line);
      "write_pair": begin
        axil_write_pair(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                        tokens[2])), AXIL_ADDR_W'(tb_pkg::hex_value(tokens[3])),
                        AXIL_DATA_W'(tb_pkg::hex_value(tokens[4])), tb_pkg::dec_value(tokens[5]),
                        line);
      end
      "read_pair": begin
        axil_read_pair(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_ADDR_W'(tb_pkg::hex_value(
                       tokens[4])), tb_pkg::dec_value(tokens[7]), data, value, line);
        tb_pkg::check((data & AXIL_DATA_W'(tb_pkg::hex_value(tokens[3]
                      ))) == (AXIL_DATA_W'(tb_pkg::hex_value(tokens[2]
                      )) & AXIL_DATA_W'(tb_pkg::hex_value(tokens[3]))), $sformatf(
                      "host.txt command %0d: first read %s gave %08h, expected %s mask %s",
                      line,
                      tokens[1],
                      data,
                      tokens[2],
                      tokens[3]
                      ));
        tb_pkg::check((value & AXIL_DATA_W'(tb_pkg::hex_value(tokens[6]
                      ))) == (AXIL_DATA_W'(tb_pkg::hex_value(tokens[5]
                      )) & AXIL_DATA_W'(tb_pkg::hex_value(tokens[6]))), $sformatf(
                      "host.txt command %0d: second read %s gave %08h, expected %s mask %s",
                      line,
                      tokens[4],
                      value,
                      tokens[5],
                      tokens[6]
                      ));
      end
      "irq": begin
        tb_pkg::irq_expected  = tb_pkg::dec_value(tokens[1]) != 0;
        tb_pkg::irq_check_due = 1;
        @(negedge clk);
      end
      default: run_swap_command(tokens, line);
    endcase
  endtask

  function automatic int arguments_of(input string command);
    case (command)
      "write", "write_err": return 2;
      "read": return 3;
      "load", "idle", "reset", "read_err": return 1;
      "reset_at": return 2;
      "load_reset", "load_carry", "reset_swap": return 3;
      "carry": return 1;
      "access": return 6;
      "reset_pending": return 4;
      "reset_half": return 3;
      "irq": return 1;
      "load_start", "load_cut": return 1;
      "read_at": return 4;
      "write_pair": return 5;
      "read_pair": return 7;
      default: return swap_arguments_of(command);
    endcase
  endfunction

  // Commands with cycle-exact timing for the bank swap cases

  // Image with an optional write whose response cycle must accept beat hold_beat, and an
  // optional window for the cycle the first beat is accepted
  task automatic send_image(input string file, input int hold_beat,
                            input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input bit timed, input longint first, input longint last);
    tb_pkg::text_file image;
    bit write_done;
    longint response;
    longint origin;
    image = new({tb_pkg::tc.folder, "/", file});
    if (!image.found || image.lines.size() == 0) begin
      tb_pkg::fail($sformatf("missing or empty image %s", image.path));
      return;
    end
    write_done = 1;
    response   = -1;
    foreach (image.lines[n]) begin
      if (n == hold_beat) begin
        s_cfg_tvalid = 1'b0;
        s_cfg_tlast  = 1'b0;
        write_done   = 0;
        fork
          begin
            axil_write(addr, data);
            write_done = 1;
          end
        join_none
        while (!s_axil_bvalid) @(negedge clk);
        response = tb_pkg::cycle;
      end
      s_cfg_tvalid = 1'b1;
      s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
      s_cfg_tlast  = n == image.lines.size() - 1;
      do @(posedge clk); while (!s_cfg_tready);
      if (n == hold_beat) begin
        tb_pkg::check(tb_pkg::cycle == response, $sformatf(
                      "%s beat %0d: accepted in cycle %0d, write response in cycle %0d",
                      file,
                      n,
                      tb_pkg::cycle,
                      response
                      ));
      end
      if (n == 0 && timed) begin
        origin = tb_pkg::release_origin > tb_pkg::traffic_start ? tb_pkg::release_origin :
            tb_pkg::traffic_start;
        tb_pkg::check(tb_pkg::cycle - origin >= first && tb_pkg::cycle - origin <= last, $sformatf(
                      "%s: first beat accepted in cycle %0d, expected %0d to %0d",
                      file,
                      tb_pkg::cycle - origin,
                      first,
                      last
                      ));
      end
      @(negedge clk);
    end
    s_cfg_tvalid = 1'b0;
    s_cfg_tlast  = 1'b0;
    wait (write_done);
  endtask

  // Image whose first beat waits at the port while a write is made; the beat must get in
  // only after the write has taken effect
  task automatic load_with_write(input string file, input logic [AXIL_ADDR_W-1:0] addr,
                                 input logic [AXIL_DATA_W-1:0] data);
    tb_pkg::text_file image;
    bit write_done;
    longint response;
    image = new({tb_pkg::tc.folder, "/", file});
    if (!image.found || image.lines.size() == 0) begin
      tb_pkg::fail($sformatf("missing or empty image %s", image.path));
      return;
    end
    write_done = 0;
    response   = -1;
    fork
      begin
        axil_write(addr, data);
        write_done = 1;
      end
      begin
        while (!s_axil_bvalid) @(negedge clk);
        response = tb_pkg::cycle;
      end
    join_none
    foreach (image.lines[n]) begin
      s_cfg_tvalid = 1'b1;
      s_cfg_tdata  = tb_pkg::hex_value(image.lines[n][0]);
      s_cfg_tlast  = n == image.lines.size() - 1;
      do @(posedge clk); while (!s_cfg_tready);
      if (n == 0) begin
        tb_pkg::check(response >= 0 && tb_pkg::cycle > response, $sformatf(
                      "%s: first beat accepted in cycle %0d, write response in cycle %0d",
                      file,
                      tb_pkg::cycle,
                      response
                      ));
      end
      @(negedge clk);
    end
    s_cfg_tvalid = 1'b0;
    s_cfg_tlast  = 1'b0;
    wait (write_done);
  endtask

  task automatic run_swap_command(input string tokens[$], input int line);
    longint target;
    case (tokens[0])
      "idle_until": begin
        target = longint'(tb_pkg::dec_value(tokens[1]));
        tb_pkg::check(tb_pkg::cycle - tb_pkg::traffic_start <= target, $sformatf(
                      "host.txt command %0d: idle_until %0d reached in traffic cycle %0d",
                      line,
                      target,
                      tb_pkg::cycle - tb_pkg::traffic_start
                      ));
        while (tb_pkg::cycle - tb_pkg::traffic_start < target) @(negedge clk);
        tb_pkg::release_origin = 0;
      end
      "park": begin
        tb_pkg::park_beat[int'(tb_pkg::hex_value(tokens[1]))] = tb_pkg::dec_value(tokens[2]);
      end
      "write_release": begin
        wait (tb_pkg::parked);
        tb_pkg::release_armed = 1;
        axil_write(AXIL_ADDR_W'(tb_pkg::hex_value(tokens[1])), AXIL_DATA_W'(tb_pkg::hex_value(
                   tokens[2])));
        tb_pkg::check(!tb_pkg::parked && !tb_pkg::release_armed, $sformatf(
                      "host.txt command %0d: the write response released no syndrome beat", line));
      end
      "load_write": begin
        send_image(tokens[1], tb_pkg::dec_value(tokens[2]), AXIL_ADDR_W'(tb_pkg::hex_value(tokens[3]
                   )), AXIL_DATA_W'(tb_pkg::hex_value(tokens[4])), 0, 0, 0);
      end
      "load_with_write": begin
        load_with_write(tokens[1], AXIL_ADDR_W'(tb_pkg::hex_value(tokens[2])),
                        AXIL_DATA_W'(tb_pkg::hex_value(tokens[3])));
      end
      "load_window": begin
        send_image(tokens[1], -1, '0, '0, 1, longint'(tb_pkg::dec_value(tokens[2])),
                   longint'(tb_pkg::dec_value(tokens[3])));
      end
      default: tb_pkg::fail($sformatf("host.txt command %0d: unknown command %s", line, tokens[0]));
    endcase
  endtask

  function automatic int swap_arguments_of(input string command);
    case (command)
      "idle_until": return 1;
      "park", "write_release": return 2;
      "load_window", "load_with_write": return 3;
      "load_write": return 4;
      default: return 0;
    endcase
  endfunction

  // Script
  initial begin
    wait (tb_pkg::tc != null && rst_n === 1'b1);
    @(negedge clk);
    foreach (tb_pkg::tc.host.lines[n]) begin
      if (tb_pkg::tc.host.lines[n].size() != 1 + arguments_of(tb_pkg::tc.host.lines[n][0])) begin
        tb_pkg::fail($sformatf("host.txt command %0d: wrong number of fields", n + 1));
        continue;
      end
      if (image_running && drives_cfg(tb_pkg::tc.host.lines[n][0])) begin
        tb_pkg::fail($sformatf(
                     "host.txt command %0d: the image of load_start still holds the configuration stream",
                     n + 1
                     ));
        continue;
      end
      run_command(tb_pkg::tc.host.lines[n], n + 1);
    end
    tb_pkg::check(!image_running, "host.txt ends while an image of load_start is still being sent");
    tb_pkg::host_done = 1;
  end

endmodule
