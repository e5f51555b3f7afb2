// Gate-level testbench for Icarus: one launch of a case, final memory written for the model check
`timescale 1ns / 1ps
module tb_aby_gate_icarus;

  localparam integer WINDOW_BEATS = 131072;
  localparam integer QUEUE = 64;
  localparam integer IDS = 64;
  localparam integer READ_LATENCY = 20;
  localparam integer HOST_TIMEOUT = 10000;
  localparam integer DEFAULT_MAX_CYCLES = 200000;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_K_PC = 12'h040;
  localparam [11:0] REG_K_LAUNCH = 12'h070;
  localparam [11:0] REG_K_LAUNCH_STATUS = 12'h074;
  localparam [11:0] REG_K_DONE = 12'h078;
  localparam [11:0] REG_FAULT_CAUSE = 12'h080;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_EXOKAY = 2'b01;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer max_cycles = DEFAULT_MAX_CYCLES;
  integer progress = 0;
  integer errors = 0;

  // AXI4 master side
  wire         awvalid;
  reg          awready;
  wire [5:0]   awid;
  wire [31:0]  awaddr;
  wire [7:0]   awlen;
  wire [2:0]   awsize;
  wire [1:0]   awburst;
  wire         awlock;
  wire         wvalid;
  reg          wready;
  wire [255:0] wdata;
  wire [31:0]  wstrb;
  wire         wlast;
  reg          bvalid;
  wire         bready;
  reg  [5:0]   bid;
  reg  [1:0]   bresp;
  wire         arvalid;
  reg          arready;
  wire [5:0]   arid;
  wire [31:0]  araddr;
  wire [7:0]   arlen;
  wire [2:0]   arsize;
  wire [1:0]   arburst;
  wire         arlock;
  reg          rvalid;
  wire         rready;
  reg  [5:0]   rid;
  reg  [255:0] rdata;
  reg  [1:0]   rresp;
  reg          rlast;

  // AXI4-Lite host side
  reg          s_awvalid = 1'b0;
  wire         s_awready;
  reg  [11:0]  s_awaddr = 12'd0;
  reg          s_wvalid = 1'b0;
  wire         s_wready;
  reg  [31:0]  s_wdata = 32'd0;
  wire         s_bvalid;
  reg          s_bready = 1'b0;
  wire [1:0]   s_bresp;
  reg          s_arvalid = 1'b0;
  wire         s_arready;
  reg  [11:0]  s_araddr = 12'd0;
  wire         s_rvalid;
  reg          s_rready = 1'b0;
  wire [31:0]  s_rdata;
  wire [1:0]   s_rresp;
  wire         irq;

  aby_sm u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (awvalid),
    .m_axi_awready (awready),
    .m_axi_awid    (awid),
    .m_axi_awaddr  (awaddr),
    .m_axi_awlen   (awlen),
    .m_axi_awsize  (awsize),
    .m_axi_awburst (awburst),
    .m_axi_awlock  (awlock),
    .m_axi_awcache (),
    .m_axi_awprot  (),
    .m_axi_wvalid  (wvalid),
    .m_axi_wready  (wready),
    .m_axi_wdata   (wdata),
    .m_axi_wstrb   (wstrb),
    .m_axi_wlast   (wlast),
    .m_axi_bvalid  (bvalid),
    .m_axi_bready  (bready),
    .m_axi_bid     (bid),
    .m_axi_bresp   (bresp),
    .m_axi_arvalid (arvalid),
    .m_axi_arready (arready),
    .m_axi_arid    (arid),
    .m_axi_araddr  (araddr),
    .m_axi_arlen   (arlen),
    .m_axi_arsize  (arsize),
    .m_axi_arburst (arburst),
    .m_axi_arlock  (arlock),
    .m_axi_arcache (),
    .m_axi_arprot  (),
    .m_axi_rvalid  (rvalid),
    .m_axi_rready  (rready),
    .m_axi_rid     (rid),
    .m_axi_rdata   (rdata),
    .m_axi_rresp   (rresp),
    .m_axi_rlast   (rlast),
    .s_axil_awvalid(s_awvalid),
    .s_axil_awready(s_awready),
    .s_axil_awaddr (s_awaddr),
    .s_axil_awprot (3'd0),
    .s_axil_wvalid (s_wvalid),
    .s_axil_wready (s_wready),
    .s_axil_wdata  (s_wdata),
    .s_axil_wstrb  (4'hF),
    .s_axil_bvalid (s_bvalid),
    .s_axil_bready (s_bready),
    .s_axil_bresp  (s_bresp),
    .s_axil_arvalid(s_arvalid),
    .s_axil_arready(s_arready),
    .s_axil_araddr (s_araddr),
    .s_axil_arprot (3'd0),
    .s_axil_rvalid (s_rvalid),
    .s_axil_rready (s_rready),
    .s_axil_rdata  (s_rdata),
    .s_axil_rresp  (s_rresp),
    .irq           (irq)
  );

  always #1 clk = ~clk;

  // Global window, one bus beat a word
  reg [255:0] memory [0:WINDOW_BEATS-1];
  reg [31:0] launch [0:12];
  reg [31:0] window_base;
  reg [31:0] window_limit;

  // Memory slave: in-order bursts, a fixed read latency and an exclusive monitor
  reg [5:0]  read_id [0:QUEUE-1];
  reg [31:0] read_addr [0:QUEUE-1];
  reg [7:0]  read_len [0:QUEUE-1];
  reg [2:0]  read_size [0:QUEUE-1];
  reg        read_lock [0:QUEUE-1];
  integer    read_due [0:QUEUE-1];
  integer    read_head, read_count, read_beat;

  reg [5:0]  write_id [0:QUEUE-1];
  reg [31:0] write_addr [0:QUEUE-1];
  reg [7:0]  write_len [0:QUEUE-1];
  reg [2:0]  write_size [0:QUEUE-1];
  reg        write_lock [0:QUEUE-1];
  integer    write_head, write_count, write_beat;
  reg        write_ok;

  reg [5:0]  response_id [0:QUEUE-1];
  reg [1:0]  response [0:QUEUE-1];
  integer    response_head, response_count;

  reg        reserved [0:IDS-1];
  reg [31:0] reserved_addr [0:IDS-1];
  reg [7:0]  reserved_len [0:IDS-1];
  reg [2:0]  reserved_size [0:IDS-1];

  function [31:0] beat_address(input [31:0] addr, input [2:0] size, input integer beat);
    reg [31:0] bytes;
    begin
      bytes = 32'd1 << size;
      beat_address = (addr & ~(bytes - 1)) + beat * bytes;
    end
  endfunction

  function integer beat_index(input [31:0] addr);
    begin
      if (addr < window_base || addr >= window_limit) begin
        $display("FAIL gate: bus access to 0x%08x outside the window in cycle %0d", addr, cycle);
        errors = errors + 1;
        beat_index = -1;
      end else begin
        beat_index = (addr - window_base) >> 5;
      end
    end
  endfunction

  integer slot, index, i;
  reg [255:0] word;
  reg [31:0] span;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head = 0;
      read_count = 0;
      read_beat = 0;
      write_head = 0;
      write_count = 0;
      write_beat = 0;
      response_head = 0;
      response_count = 0;
      for (i = 0; i < IDS; i = i + 1) reserved[i] = 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bvalid  <= 1'b0;
    end else begin

      // read address
      if (arvalid && arready) begin
        slot = (read_head + read_count) % QUEUE;
        read_id[slot]   = arid;
        read_addr[slot] = araddr;
        read_len[slot]  = arlen;
        read_size[slot] = arsize;
        read_lock[slot] = arlock;
        read_due[slot]  = cycle + READ_LATENCY;
        read_count = read_count + 1;
        if (arburst != 2'b01) begin
          $display("FAIL gate: read burst type %0d in cycle %0d", arburst, cycle);
          errors = errors + 1;
        end
        if (arlock) begin
          reserved[arid]      = 1'b1;
          reserved_addr[arid] = araddr;
          reserved_len[arid]  = arlen;
          reserved_size[arid] = arsize;
        end
      end
      arready <= read_count < QUEUE - 1;

      // read data
      if (rvalid && rready) begin
        if (read_beat == read_len[read_head]) begin
          read_head = (read_head + 1) % QUEUE;
          read_count = read_count - 1;
          read_beat = 0;
        end else begin
          read_beat = read_beat + 1;
        end
      end
      if (!rvalid || rready) begin
        if (read_count > 0 && read_due[read_head] <= cycle) begin
          index = beat_index(beat_address(read_addr[read_head], read_size[read_head], read_beat));
          rvalid <= 1'b1;
          rid    <= read_id[read_head];
          rdata  <= index < 0 ? 256'd0 : memory[index];
          rresp  <= read_lock[read_head] ? RESP_EXOKAY : RESP_OKAY;
          rlast  <= read_beat == read_len[read_head];
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write address
      if (awvalid && awready) begin
        slot = (write_head + write_count) % QUEUE;
        write_id[slot]   = awid;
        write_addr[slot] = awaddr;
        write_len[slot]  = awlen;
        write_size[slot] = awsize;
        write_lock[slot] = awlock;
        write_count = write_count + 1;
        if (awburst != 2'b01) begin
          $display("FAIL gate: write burst type %0d in cycle %0d", awburst, cycle);
          errors = errors + 1;
        end
      end
      awready <= write_count < QUEUE - 1;

      // write data, applied beat by beat once an exclusive write has passed the monitor
      if (wvalid && wready) begin
        slot = write_head;
        if (write_beat == 0) begin
          write_ok = !write_lock[slot] ||
                     reserved[write_id[slot]] && reserved_addr[write_id[slot]] == write_addr[slot] &&
                     reserved_len[write_id[slot]] == write_len[slot] &&
                     reserved_size[write_id[slot]] == write_size[slot];
          if (write_lock[slot]) reserved[write_id[slot]] = 1'b0;
        end
        if (write_ok) begin
          index = beat_index(beat_address(write_addr[slot], write_size[slot], write_beat));
          if (index >= 0) begin
            word = memory[index];
            for (i = 0; i < 32; i = i + 1) if (wstrb[i]) word[8*i+:8] = wdata[8*i+:8];
            memory[index] = word;
          end
        end
        if (wlast !== (write_beat == write_len[slot])) begin
          $display("FAIL gate: WLAST does not match AWLEN in cycle %0d", cycle);
          errors = errors + 1;
        end
        if (write_beat == write_len[slot]) begin
          if (write_ok) begin
            span = (write_len[slot] + 1) << write_size[slot];
            for (i = 0; i < IDS; i = i + 1)
              if (reserved[i] && write_addr[slot] < reserved_addr[i] + ((reserved_len[i] + 1) << reserved_size[i]) &&
                  reserved_addr[i] < write_addr[slot] + span)
                reserved[i] = 1'b0;
          end
          index = (response_head + response_count) % QUEUE;
          response_id[index] = write_id[slot];
          response[index] = write_lock[slot] && write_ok ? RESP_EXOKAY : RESP_OKAY;
          response_count = response_count + 1;
          write_head = (write_head + 1) % QUEUE;
          write_count = write_count - 1;
          write_beat = 0;
        end else begin
          write_beat = write_beat + 1;
        end
      end
      wready <= write_count > 0;

      // write responses, in order
      if (bvalid && bready) begin
        response_head = (response_head + 1) % QUEUE;
        response_count = response_count - 1;
      end
      if (!bvalid || bready) begin
        bvalid <= response_count > 0;
        bid    <= response_id[response_head];
        bresp  <= response[response_head];
      end
    end
  end

  // Host register access
  task host_write(input [11:0] addr, input [31:0] data);
    integer waited;
    reg address_done;
    reg data_done;
    begin
      waited = 0;
      address_done = 1'b0;
      data_done = 1'b0;
      s_awvalid <= 1'b1;
      s_awaddr  <= addr;
      s_wvalid  <= 1'b1;
      s_wdata   <= data;
      while (!(address_done && data_done)) begin
        @(posedge clk);
        if (s_awvalid && s_awready) begin
          address_done = 1'b1;
          s_awvalid <= 1'b0;
        end
        if (s_wvalid && s_wready) begin
          data_done = 1'b1;
          s_wvalid <= 1'b0;
        end
        waited = waited + 1;
        if (waited > HOST_TIMEOUT) fail("host write not accepted");
      end
      s_bready <= 1'b1;
      @(posedge clk);
      while (!(s_bvalid && s_bready)) begin
        @(posedge clk);
        waited = waited + 1;
        if (waited > HOST_TIMEOUT) fail("no host write response");
      end
      s_bready <= 1'b0;
      if (s_bresp !== 2'b00) fail("host write answered with an error");
    end
  endtask

  task host_read(input [11:0] addr, output [31:0] data);
    integer waited;
    begin
      waited = 0;
      s_arvalid <= 1'b1;
      s_araddr  <= addr;
      @(posedge clk);
      while (!(s_arvalid && s_arready)) begin
        @(posedge clk);
        waited = waited + 1;
        if (waited > HOST_TIMEOUT) fail("host read not accepted");
      end
      s_arvalid <= 1'b0;
      s_rready  <= 1'b1;
      @(posedge clk);
      while (!(s_rvalid && s_rready)) begin
        @(posedge clk);
        waited = waited + 1;
        if (waited > HOST_TIMEOUT) fail("no host read data");
      end
      data = s_rdata;
      s_rready <= 1'b0;
      if (s_rresp !== 2'b00) fail("host read answered with an error");
    end
  endtask

  task fail(input [8*48-1:0] message);
    begin
      $display("FAIL gate: %0s in cycle %0d", message, cycle);
      $finish;
    end
  endtask

  // Watchdog and progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail("watchdog expired");
    if (progress > 0 && cycle % progress == 0) begin
      $display("cycle %0d", cycle);
      $fflush;
    end
  end

  reg [8*256-1:0] memory_file;
  reg [8*256-1:0] launch_file;
  reg [8*256-1:0] final_file;
  reg [31:0] value;
  integer status;

  initial begin
    if (!$value$plusargs("memory=%s", memory_file) || !$value$plusargs("launch=%s", launch_file) ||
        !$value$plusargs("final=%s", final_file))
      fail("usage: +memory=<hex> +launch=<hex> +final=<hex>");
    for (i = 0; i < 13; i = i + 1) launch[i] = 32'hx;
    $readmemh(launch_file, launch);
    $readmemh(memory_file, memory);
    if (^launch[12] === 1'bx) fail("launch file is short");
    window_base = launch[10];
    window_limit = launch[11];
    if (launch[12] != 0) max_cycles = launch[12];
    status = $value$plusargs("max_cycles=%d", max_cycles);
    status = $value$plusargs("progress=%d", progress);

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    host_read(REG_ID, value);
    if (value !== 32'h4142_5931) fail("ID register does not read 0x41425931");

    // Kernel registers in order from K_PC to K_GLOB_LIMIT, then the launch
    for (i = 0; i < 12; i = i + 1) host_write(REG_K_PC + 4 * i, launch[i]);
    host_write(REG_K_LAUNCH, 32'd1);
    host_read(REG_K_LAUNCH_STATUS, value);
    if (value[3:0] !== 4'd0) fail("launch refused");

    // Idle when not busy and the launch queue is empty
    host_read(REG_STATUS, value);
    while (value[1] !== 1'b0 || value[4:2] !== 3'd0) begin
      repeat (50) @(posedge clk);
      host_read(REG_STATUS, value);
    end

    host_read(REG_K_DONE, value);
    if (value[16:0] !== 17'd1) fail("K_DONE does not read one kernel without fault");
    host_read(REG_FAULT_CAUSE, value);
    if (value !== 32'd0) fail("fault cause is not zero");

    $writememh(final_file, memory);
    if (errors != 0) begin
      $display("FAIL gate: %0d bus errors", errors);
    end else begin
      $display("DONE gate run in %0d cycles", cycle);
    end
    $finish;
  end

endmodule
