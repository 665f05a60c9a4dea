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

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input logic [1:0] expected = RESP_OKAY);
    bit address_done;
    bit data_done;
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

    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    tb_pkg::check(s_axil_bresp == expected, $sformatf(
                  "write %02h: response %0d, expected %0d", addr, s_axil_bresp, expected));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                           output logic [1:0] resp);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;

    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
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

  task automatic run_command(input string tokens[$], input int line);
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
        wait (tb_pkg::reset_request == 0);
      end
      default: tb_pkg::fail($sformatf("host.txt command %0d: unknown command %s", line, tokens[0]));
    endcase
  endtask

  function automatic int arguments_of(input string command);
    case (command)
      "write", "write_err": return 2;
      "read": return 3;
      "load", "idle", "reset", "read_err": return 1;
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
      run_command(tb_pkg::tc.host.lines[n], n + 1);
    end
    tb_pkg::host_done = 1;
  end

endmodule
