// AXI4-Lite host driver: register reads and writes as tasks
module aby_tb_host
  import aby_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  output logic                   awvalid,
  input  logic                   awready,
  output logic [AXIL_ADDR_W-1:0] awaddr,
  output logic [            2:0] awprot,
  output logic                   wvalid,
  input  logic                   wready,
  output logic [AXIL_DATA_W-1:0] wdata,
  output logic [            3:0] wstrb,
  input  logic                   bvalid,
  output logic                   bready,
  input  logic [            1:0] bresp,
  output logic                   arvalid,
  input  logic                   arready,
  output logic [AXIL_ADDR_W-1:0] araddr,
  output logic [            2:0] arprot,
  input  logic                   rvalid,
  output logic                   rready,
  input  logic [AXIL_DATA_W-1:0] rdata,
  input  logic [            1:0] rresp
);

  localparam int TIMEOUT = 10000;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  // Address and data are offered together and may be taken in either order
  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp);
    bit address_done;
    bit data_done;
    int waited;
    address_done = 0;
    data_done = 0;
    waited = 0;
    awvalid <= 1;
    awaddr  <= addr;
    wvalid  <= 1;
    wdata   <= data;
    wstrb   <= 4'hF;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        data_done = 1;
        wvalid <= 0;
      end
      if (++waited > TIMEOUT) $fatal(1, "host: write of 0x%03x not accepted", addr);
    end
    bready <= 1;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) $fatal(1, "host: no write response for 0x%03x", addr);
    end while (!(bvalid && bready));
    resp = bresp;
    bready <= 0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited;
    waited = 0;
    arvalid <= 1;
    araddr  <= addr;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) $fatal(1, "host: read of 0x%03x not accepted", addr);
    end while (!(arvalid && arready));
    arvalid <= 0;
    rready  <= 1;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) $fatal(1, "host: no read data for 0x%03x", addr);
    end while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    rready <= 0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00) $fatal(1, "host: write of 0x%03x answered %0d", addr, resp);
  endtask

  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00) $fatal(1, "host: read of 0x%03x answered %0d", addr, resp);
  endtask

  // A counter is read low word first, which captures the high word of the same cycle
  task automatic read_counter(input int index, output logic [63:0] value);
    logic [31:0] word;
    read_ok(REG_CNT_BASE + 12'(8 * index), word);
    value[31:0] = word;
    read_ok(REG_CNT_BASE + 12'(8 * index + 4), word);
    value[63:32] = word;
  endtask

  // An accepted transfer while reset is asserted breaks the reset rule
  assert property (@(posedge clk) !rst_n |-> !(awvalid && awready) && !(arvalid && arready) &&
                                              !(wvalid && wready))
  else $error("host: AXI4-Lite transfer accepted during reset");

endmodule
