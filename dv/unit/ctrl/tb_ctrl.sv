// Unit testbench of the control unit
module tb_ctrl;
  import aby_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned ACTIVE_DEFAULT = aby_cfg_pkg::ACTIVE_DEFAULT;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned TIMEOUT = 200000;

  // IRQ bits
  localparam int unsigned IRQ_KERNEL_DONE = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_HALTED = 4;
  localparam int unsigned IRQ_LAUNCH_ERROR = 8;

  // Fault sources in record priority
  localparam int unsigned SRC_SCHED = 0;
  localparam int unsigned SRC_SIMT = 1;
  localparam int unsigned SRC_LSU = 2;
  localparam int unsigned SRC_L1D = 3;

  logic clk;
  logic rst_n;

  // Host port
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0]             s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0]             s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0]             s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0]             s_axil_rresp;
  logic                   irq;

  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_mrfwr_if hidden_wr ();
  aby_fault_if fault_sched ();
  aby_fault_if fault_simt ();
  aby_fault_if fault_lsu ();
  aby_fault_if fault_l1d ();
  aby_count_if count ();
  aby_debug_if dbg ();

  // Two counters start close to 2^32, so that their carry into the high word
  // happens within the run
  localparam logic [63:0] MRF_READS_START = 64'h0000_0000_FFFF_0000;
  localparam logic [63:0] CYCLES_START = 64'h0000_0000_FFFF_FF00;

  function automatic logic [COUNTERS-1:0][63:0] counter_start_values();
    logic [COUNTERS-1:0][63:0] values;
    values = '0;
    values[CNT_MRF_READS] = MRF_READS_START;
    values[CNT_CYCLES] = CYCLES_START;
    return values;
  endfunction

  localparam logic [COUNTERS-1:0][63:0] COUNTER_START = counter_start_values();

  aby_ctrl #(
    .COUNTER_RESET(COUNTER_START)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq),
    .ctx           (ctx.ctrl),
    .launch        (launch.ctrl),
    .hidden_wr     (hidden_wr.src),
    .fault_sched   (fault_sched.ctrl),
    .fault_simt    (fault_simt.ctrl),
    .fault_lsu     (fault_lsu.ctrl),
    .fault_l1d     (fault_l1d.ctrl),
    .count         (count.ctrl),
    .dbg           (dbg.ctrl)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Bookkeeping
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned run_cycles;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check_eq(input string what, input longint unsigned got,
                                   input longint unsigned expected);
    if (got !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      run_cycles <= 0;
    end else begin
      run_cycles <= run_cycles + 1;
    end
    if (cycle > TIMEOUT * 10) begin
      $fatal(1, "watchdog expired");
    end
  end

  // ------------------------------------------------------------------
  // AXI4-Lite host driver
  // ------------------------------------------------------------------
  int unsigned w_gap;
  int unsigned resp_delay_max;

  // One driver process carries out the host requests in order. Test steps
  // post requests and wait for their tickets, which keeps the number of
  // timing points small.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          check_resp;
    bit          check_data;
    logic [1:0]  expected_resp;
    logic [31:0] expected_data;
    int unsigned epoch;
  } host_req_t;

  // Requests still queued when a reset begins are dropped by the host
  int unsigned reset_epoch;
  bit          host_writing;
  bit          host_reading;

  host_req_t   host_queue[$];
  int unsigned host_posted;
  int unsigned host_completed;
  logic [31:0] host_rdata[int unsigned];
  logic [1:0]  host_resp[int unsigned];

  function automatic int unsigned host_post(input bit write, input logic [11:0] addr,
                                            input logic [31:0] data, input logic [3:0] strb = 4'hF);
    host_req_t req;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.check_resp = 0;
    req.check_data = 0;
    req.expected_resp = OKAY;
    req.expected_data = '0;
    req.epoch = reset_epoch;
    host_queue.push_back(req);
    host_posted++;
    return host_posted - 1;
  endfunction

  // Requests whose response the driver checks itself
  function automatic int unsigned host_post_checked(
    input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
    input logic [1:0] expected_resp, input bit check_data, input logic [31:0] expected_data);
    host_req_t req;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.check_resp = 1;
    req.check_data = check_data;
    req.expected_resp = expected_resp;
    req.expected_data = expected_data;
    req.epoch = reset_epoch;
    host_queue.push_back(req);
    host_posted++;
    return host_posted - 1;
  endfunction

  task automatic host_wait(input int unsigned ticket);
    wait (host_completed > ticket);
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int unsigned gap;
    int unsigned waited;
    bit aw_done;
    bit w_done;
    gap = (w_gap == 0) ? 0 : $urandom_range(w_gap);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= addr;
    s_axil_wdata <= data;
    s_axil_wstrb <= strb;
    s_axil_wvalid <= (gap == 0);
    aw_done = 0;
    w_done = 0;
    waited = 0;
    resp = 2'bxx;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid <= 1'b0;
        return;
      end
      waited++;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      if (waited == gap && !w_done) begin
        s_axil_wvalid <= 1'b1;
      end
      if (waited > TIMEOUT) begin
        fail("write address/data handshake timeout");
        return;
      end
    end
    waited = $urandom_range(resp_delay_max);
    while (waited != 0) begin
      @(posedge clk);
      if (!rst_n) return;
      waited--;
    end
    s_axil_bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_bready <= 1'b0;
        return;
      end
      waited++;
      if (waited > TIMEOUT) begin
        fail("write response timeout");
        return;
      end
    end while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= addr;
    waited = 0;
    data = 'x;
    resp = 2'bxx;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_arvalid <= 1'b0;
        return;
      end
      waited++;
      if (waited > TIMEOUT) begin
        fail("read address handshake timeout");
        return;
      end
    end while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    waited = $urandom_range(resp_delay_max);
    while (waited != 0) begin
      @(posedge clk);
      if (!rst_n) return;
      waited--;
    end
    s_axil_rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_rready <= 1'b0;
        return;
      end
      waited++;
      if (waited > TIMEOUT) begin
        fail("read response timeout");
        return;
      end
    end while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  initial begin
    host_req_t req;
    logic [31:0] data;
    logic [1:0] resp;
    host_posted = 0;
    host_completed = 0;
    reset_epoch = 0;
    host_writing = 0;
    host_reading = 0;
    forever begin
      wait (host_queue.size() != 0);
      if (host_queue[0].epoch != reset_epoch) begin
        void'(host_queue.pop_front());
        host_rdata[host_completed] = 'x;
        host_resp[host_completed]  = 2'bxx;
        host_completed++;
        continue;
      end
      if (!rst_n) begin
        wait (rst_n);
        @(posedge clk);
      end
      req = host_queue.pop_front();
      data = '0;
      if (req.write) begin
        host_writing = 1;
        axil_write(req.addr, req.data, req.strb, resp);
        host_writing = 0;
      end else begin
        host_reading = 1;
        axil_read(req.addr, data, resp);
        host_reading = 0;
      end
      if (req.check_resp && rst_n) begin
        check_eq($sformatf("%s 0x%03h response", req.write ? "write of" : "read of", req.addr),
                 resp, req.expected_resp);
        if (req.check_data && resp == OKAY) begin
          check_eq($sformatf("read of 0x%03h", req.addr), data, req.expected_data);
        end
      end
      host_rdata[host_completed] = data;
      host_resp[host_completed] = resp;
      host_completed++;
    end
  end

  task automatic host_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    int unsigned ticket;
    ticket = host_post(1, addr, data, strb);
    host_wait(ticket);
    resp = host_resp[ticket];
  endtask

  task automatic host_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned ticket;
    ticket = host_post(0, addr, 0);
    host_wait(ticket);
    data = host_rdata[ticket];
    resp = host_resp[ticket];
  endtask

  function automatic void check_write(input int unsigned ticket, input logic [1:0] expected);
    check_eq($sformatf("BRESP of write 0x%08h to 0x%03h", ticket, ticket), host_resp[ticket],
             expected);
  endfunction

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input logic [3:0] strb = 4'hF);
    host_wait(host_post_checked(1, addr, data, strb, expected, 0, 0));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp = OKAY);
    host_wait(host_post_checked(0, addr, 0, 4'hF, expected_resp, expected_resp == OKAY, expected));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    int unsigned ticket;
    ticket = host_post_checked(0, addr, 0, 4'hF, OKAY, 0, 0);
    host_wait(ticket);
    data = host_rdata[ticket];
  endtask

  // ------------------------------------------------------------------
  // Kernel descriptors and the expected launch outcome
  // ------------------------------------------------------------------
  typedef struct packed {
    int unsigned pc;
    int unsigned arg;
    int unsigned grid_x;
    int unsigned grid_y;
    int unsigned grid_z;
    int unsigned cta_x;
    int unsigned cta_y;
    int unsigned cta_z;
    int unsigned nx;
    int unsigned nf;
    int unsigned smem;
    int unsigned glob_base;
    int unsigned glob_limit;
  } desc_t;

  function automatic desc_t default_desc(input int unsigned pc);
    desc_t d;
    d.pc = pc;
    d.arg = 32'h8000_0000 + pc;
    d.grid_x = 2;
    d.grid_y = 1;
    d.grid_z = 1;
    d.cta_x = 64;
    d.cta_y = 1;
    d.cta_z = 1;
    d.nx = 16;
    d.nf = 0;
    d.smem = 0;
    d.glob_base = 32'h0010_0000;
    d.glob_limit = 32'h0020_0000;
    return d;
  endfunction

  function automatic int unsigned rows_per_warp(input desc_t d);
    return ((d.nx + d.nf + MRF_BANKS - 1) / MRF_BANKS) * BEATS;
  endfunction

  function automatic int unsigned usable_warps(input desc_t d);
    int unsigned n;
    n = MRF_ROWS / rows_per_warp(d);
    return (n < WARPS) ? n : WARPS;
  endfunction

  function automatic int unsigned smem_slice(input desc_t d);
    return ((d.smem + 127) / 128) * 128;
  endfunction

  function automatic int unsigned usable_ctas(input desc_t d);
    int unsigned n;
    if (smem_slice(d) == 0) begin
      return CTAS;
    end
    n = SMEM_BYTES / smem_slice(d);
    return (n < CTAS) ? n : CTAS;
  endfunction

  function automatic longint unsigned cta_threads(input desc_t d);
    return longint'(d.cta_x) * d.cta_y * d.cta_z;
  endfunction

  function automatic int unsigned cta_warps(input desc_t d);
    return int'((cta_threads(d) + 31) / 32);
  endfunction

  function automatic int unsigned expected_outcome(input desc_t d, input bit full);
    longint unsigned warps;
    warps = (cta_threads(d) + 31) / 32;
    if (full) return LAUNCH_QUEUE_FULL;
    if (d.grid_x == 0 || d.grid_y == 0 || d.grid_z == 0 || d.cta_x == 0 || d.cta_y == 0 ||
        d.cta_z == 0) begin
      return LAUNCH_ZERO_DIM;
    end
    if (d.nx == 0 || d.nx > 32 || d.nf > 32 || d.nx + d.nf > 64) return LAUNCH_REGS;
    if (d.cta_x > 1024 || d.cta_y > 1024 || d.cta_z > 64 || warps > usable_warps(d)) begin
      return LAUNCH_THREADS;
    end
    if (d.smem > SMEM_BYTES) return LAUNCH_SMEM;
    if (d.glob_base < 32'h0001_0000 || d.glob_limit <= d.glob_base || d.pc % 4 != 0) begin
      return LAUNCH_WINDOW;
    end
    return LAUNCH_OK;
  endfunction

  // Accepted kernels in launch order, and the one the DUT runs
  desc_t       kernel_queue[$];
  int unsigned kernel_id_queue[$];
  desc_t       running;
  bit          running_valid;
  int unsigned running_ctas;
  int unsigned kernel_starts;
  int unsigned next_kernel_id;
  int unsigned accepted;
  int unsigned last_outcome;

  // Post the twelve staging writes, returning the first ticket
  function automatic int unsigned post_stage(input desc_t d);
    int unsigned first;
    first = host_post(1, REG_K_PC, d.pc);
    void'(host_post(1, REG_K_ARG, d.arg));
    void'(host_post(1, REG_K_GRID_X, d.grid_x));
    void'(host_post(1, REG_K_GRID_Y, d.grid_y));
    void'(host_post(1, REG_K_GRID_Z, d.grid_z));
    void'(host_post(1, REG_K_CTA_X, d.cta_x));
    void'(host_post(1, REG_K_CTA_Y, d.cta_y));
    void'(host_post(1, REG_K_CTA_Z, d.cta_z));
    void'(host_post(1, REG_K_REGS, d.nx | (d.nf << 8)));
    void'(host_post(1, REG_K_SMEM, d.smem));
    void'(host_post(1, REG_K_GLOB_BASE, d.glob_base));
    void'(host_post(1, REG_K_GLOB_LIMIT, d.glob_limit));
    return first;
  endfunction

  task automatic stage(input desc_t d);
    int unsigned first;
    first = post_stage(d);
    host_wait(first + 11);
    for (int i = 0; i < 12; i++) check_write(first + i, OKAY);
  endtask

  // Stage, launch, read the status and, after a refusal, check and clear
  // LAUNCH_ERROR, all as one burst of host requests
  desc_t       launch_requests[$];
  bit          launch_full[$];
  int unsigned launch_posted;
  int unsigned launch_completed;

  task automatic launch_kernel(input desc_t d, input bit full = 0);
    int unsigned ticket;
    ticket = launch_posted;
    launch_posted++;
    launch_requests.push_back(d);
    launch_full.push_back(full);
    wait (launch_completed > ticket);
  endtask

  initial begin
    launch_posted = 0;
    launch_completed = 0;
    forever begin
      wait (launch_requests.size() != 0);
      do_launch(launch_requests.pop_front(), launch_full.pop_front());
      launch_completed++;
    end
  end

  task automatic do_launch(input desc_t d, input bit full);
    int unsigned expected;
    int unsigned first;
    int unsigned ticket;
    logic [31:0] status;
    expected = expected_outcome(d, full);
    if (expected == LAUNCH_OK) begin
      kernel_queue.push_back(d);
      kernel_id_queue.push_back(next_kernel_id);
    end
    first = post_stage(d);
    ticket = host_post(1, REG_K_LAUNCH, 32'h1);
    void'(host_post(0, REG_K_LAUNCH_STATUS, 0));
    void'(host_post(0, REG_IRQ_STATUS, 0));
    void'(host_post(1, REG_IRQ_STATUS, IRQ_LAUNCH_ERROR));
    host_wait(ticket + 3);
    for (int i = 0; i < 12; i++) check_write(first + i, OKAY);
    check_eq($sformatf("K_LAUNCH response for outcome %0d", expected), host_resp[ticket],
             (expected == LAUNCH_OK) ? OKAY : SLVERR);
    status = host_rdata[ticket+1];
    check_eq("K_LAUNCH_STATUS result", status[3:0], expected);
    if (expected == LAUNCH_OK) begin
      check_eq("K_LAUNCH_STATUS id", status[7:4], next_kernel_id % 16);
      next_kernel_id++;
      accepted++;
    end else begin
      check_eq("LAUNCH_ERROR raised", host_rdata[ticket+2] & IRQ_LAUNCH_ERROR, IRQ_LAUNCH_ERROR);
    end
    last_outcome = expected;
  endtask

  // ------------------------------------------------------------------
  // Scheduler, MRF write queue and L1 models
  // ------------------------------------------------------------------
  bit          hold_warps;
  int unsigned done_delay_max;
  int unsigned ready_percent;
  int unsigned pending_max;

  bit          warp_live[WARPS];
  bit          warp_written[WARPS][BEATS];
  lane_data_t  warp_beats[WARPS][BEATS];
  longint unsigned warp_done_at[WARPS];
  int unsigned warp_cta_model[WARPS];

  // CTA instances seen at the CTA slots
  bit          cta_open[CTAS];
  bit          cta_dead[CTAS];
  int unsigned cta_launched[CTAS];
  int unsigned cta_running[CTAS];
  int unsigned cta_number[CTAS];
  int unsigned live_warps;
  int unsigned live_ctas;
  int unsigned max_live_warps;
  int unsigned max_live_ctas;
  int unsigned max_warp_slot;
  int unsigned max_cta_slot;
  int unsigned kills_seen;
  int unsigned kill_log[$];
  int unsigned pending_count;
  int unsigned withdrawn_beats;

  function automatic logic [31:0] expected_tid(input desc_t d, input int unsigned t);
    int unsigned x;
    int unsigned y;
    int unsigned z;
    x = t % d.cta_x;
    y = (t / d.cta_x) % d.cta_y;
    z = t / (d.cta_x * d.cta_y);
    return (z << 20) | (y << 10) | x;
  endfunction

  task automatic model_reset();
    for (int w = 0; w < WARPS; w++) begin
      warp_live[w] = 0;
      for (int b = 0; b < BEATS; b++) warp_written[w][b] = 0;
    end
    for (int c = 0; c < CTAS; c++) begin
      cta_open[c] = 0;
      cta_dead[c] = 0;
      cta_launched[c] = 0;
      cta_running[c] = 0;
    end
    live_warps = 0;
    live_ctas = 0;
    kernel_queue.delete();
    kernel_id_queue.delete();
    running_valid = 0;
    running_ctas = 0;
    pending_count = 0;
  endtask

  // Hidden register beats
  always @(posedge clk) begin
    if (!rst_n) begin
      hidden_wr.ready <= 1'b0;
    end else begin
      hidden_wr.ready <= ($urandom_range(99) < ready_percent);
      if (hidden_wr.valid && hidden_wr.ready) begin
        if (hidden_wr.rd != reg_t'(HIDDEN_REG)) fail("hidden write to a register other than 0");
        if (hidden_wr.mask != '1) fail("hidden write without a full lane mask");
        if (warp_live[hidden_wr.warp]) fail("hidden write into a live warp slot");
        // A warp withdrawn after a kill leaves its beats behind, and the
        // next warp in that slot writes them again
        if (warp_written[hidden_wr.warp][hidden_wr.beat]) withdrawn_beats++;
        warp_written[hidden_wr.warp][hidden_wr.beat] = 1;
        warp_beats[hidden_wr.warp][hidden_wr.beat] = hidden_wr.data;
      end
    end
  end

  // Launch checks against the running kernel
  task automatic check_launch(input int unsigned w, input int unsigned c);
    desc_t d;
    int unsigned index;
    longint unsigned threads;
    mask_t mask;
    int unsigned n;
    d = running;
    if (!running_valid) begin
      fail("warp launch without a running kernel");
      return;
    end
    if (warp_live[w]) fail($sformatf("launch into live warp slot %0d", w));
    if (w >= usable_warps(d)) fail($sformatf("launch into unusable warp slot %0d", w));
    if (c >= usable_ctas(d)) fail($sformatf("launch into unusable CTA slot %0d", c));
    if (w > max_warp_slot) max_warp_slot = w;
    if (c > max_cta_slot) max_cta_slot = c;
    if (cta_dead[c]) fail($sformatf("launch into killed CTA slot %0d", c));

    // New CTA instance
    if (!cta_open[c]) begin
      cta_open[c] = 1;
      cta_launched[c] = 0;
      cta_running[c] = 0;
      cta_number[c] = running_ctas;
      n = running_ctas;
      running_ctas++;
      live_ctas++;
      if (live_ctas > max_live_ctas) max_live_ctas = live_ctas;
      check_eq("cta_id.x", ctx.cta_id[c].x, n % d.grid_x);
      check_eq("cta_id.y", ctx.cta_id[c].y, (n / d.grid_x) % d.grid_y);
      check_eq("cta_id.z", ctx.cta_id[c].z, n / (d.grid_x * d.grid_y));
      check_eq("cta_smem_base", ctx.cta_smem_base[c], c * smem_slice(d));
    end
    index = cta_launched[c];
    if (index >= cta_warps(d)) fail("more warps launched than the CTA holds");
    cta_launched[c]++;
    cta_running[c]++;

    check_eq("ctx.warp_cta", ctx.warp_cta[w], c);
    check_eq("ctx.warp_index", ctx.warp_index[w], index);
    check_eq("launch.pc", launch.pc, d.pc);

    threads = cta_threads(d);
    mask = '0;
    for (int t = 0; t < THREADS; t++) mask[t] = (index * THREADS + t) < threads;
    check_eq("launch.mask", launch.mask, mask);

    for (int b = 0; b < BEATS; b++) begin
      if (!warp_written[w][b]) fail($sformatf("warp %0d launched before hidden beat %0d", w, b));
      for (int l = 0; l < LANES; l++) begin
        if (mask[b*LANES+l]) begin
          check_eq($sformatf("hidden index of warp %0d thread %0d", index, b * LANES + l),
                   warp_beats[w][b][l], expected_tid(d, index * THREADS + b * LANES + l));
        end
      end
      warp_written[w][b] = 0;
    end

    warp_live[w] = 1;
    warp_cta_model[w] = c;
    warp_done_at[w] = cycle + 1 + $urandom_range(done_delay_max);
    live_warps++;
    if (live_warps > max_live_warps) max_live_warps = live_warps;
  endtask

  // Close a CTA instance when its last launched warp ends and no more can come
  task automatic warp_end(input int unsigned w);
    int unsigned c;
    c = warp_cta_model[w];
    warp_live[w] = 0;
    live_warps--;
    cta_running[c]--;
    if (cta_running[c] == 0 && (cta_dead[c] || cta_launched[c] == cta_warps(running))) begin
      cta_open[c] = 0;
      cta_dead[c] = 0;
      live_ctas--;
    end
  endtask

  always @(posedge clk) begin
    int pick;
    if (!rst_n) begin
      launch.done_valid <= 1'b0;
      launch.done_warp <= '0;
      ctx.l1_writes_pending <= 1'b0;
      ctx.icache_idle <= 1'b1;
    end else begin
      // Kernel start
      if (ctx.kernel_start) begin
        kernel_starts++;
        if (live_warps != 0) fail("kernel_start with warps still live");
        if (pending_count != 0) fail("kernel_start with L1 writes pending");
        if (running_valid && running_ctas != running.grid_x * running.grid_y * running.grid_z) begin
          fail($sformatf(
               "kernel_start after %0d of %0d CTAs",
               running_ctas,
               running.grid_x * running.grid_y * running.grid_z
               ));
        end
        if (kernel_queue.size() == 0) begin
          fail("kernel_start with no kernel accepted");
        end else begin
          running = kernel_queue.pop_front();
          void'(kernel_id_queue.pop_front());
          running_valid = 1;
          running_ctas = 0;
          check_eq("kparam.entry_pc", ctx.kparam.entry_pc, running.pc);
          check_eq("kparam.arg_ptr", ctx.kparam.arg_ptr, running.arg);
          check_eq("kparam.grid_x", ctx.kparam.grid_x, running.grid_x);
          check_eq("kparam.cta_y", ctx.kparam.cta_y, running.cta_y);
          check_eq("kparam.nx", ctx.kparam.nx, running.nx);
          check_eq("kparam.nf", ctx.kparam.nf, running.nf);
          check_eq("kparam.glob_limit", ctx.kparam.glob_limit, running.glob_limit);
        end
      end
      if (ctx.kernel_active && running_valid && !ctx.kernel_start) begin
        check_eq("kparam.regs", ctx.kparam.regs, running.nx + running.nf);
        check_eq("kparam.rows_per_warp", ctx.kparam.rows_per_warp, rows_per_warp(running));
        check_eq("kparam.warps_per_cta", ctx.kparam.warps_per_cta, cta_warps(running));
        check_eq("kparam.smem_bytes", ctx.kparam.smem_bytes, running.smem);
      end

      // Kills
      if (ctx.kill_valid) begin
        kills_seen++;
        kill_log.push_back(ctx.kill_cta);
        if (!cta_open[ctx.kill_cta]) fail($sformatf("kill of idle CTA slot %0d", ctx.kill_cta));
        if (cta_dead[ctx.kill_cta]) fail($sformatf("CTA slot %0d killed twice", ctx.kill_cta));
        cta_dead[ctx.kill_cta] = 1;
      end
      for (int w = 0; w < WARPS; w++) begin
        bit should;
        should = warp_live[w] && cta_dead[warp_cta_model[w]];
        if (ctx.warp_killed[w] && !warp_live[w] &&
            !(launch.done_valid && launch.done_warp == warp_t'(w))) begin
          fail($sformatf("warp_killed on idle slot %0d", w));
        end
        if (should && !ctx.warp_killed[w])
          fail($sformatf("warp %0d of a killed CTA not marked", w));
        if (ctx.warp_killed[w] && warp_live[w] && !cta_dead[warp_cta_model[w]]) begin
          fail($sformatf("warp %0d marked killed without a kill", w));
        end
      end

      // Launch
      if (launch.valid) begin
        check_launch(launch.warp, launch.cta);
      end

      // One warp end per cycle
      launch.done_valid <= 1'b0;
      pick = -1;
      for (int w = WARPS - 1; w >= 0; w--) begin
        if (warp_live[w] && (ctx.warp_killed[w] || (!hold_warps && cycle >= warp_done_at[w]))) begin
          pick = w;
        end
      end
      if (pick >= 0) begin
        launch.done_valid <= 1'b1;
        launch.done_warp <= warp_t'(pick);
        warp_end(pick);
        pending_count = $urandom_range(pending_max);
      end else if (pending_count != 0) begin
        pending_count--;
      end
      ctx.l1_writes_pending <= (pending_count != 0) || (pick >= 0 && pending_max != 0);
    end
  end

  // ------------------------------------------------------------------
  // Fault, counter and debug models
  // ------------------------------------------------------------------
  // The L1 fault port is shared by directed faults and the timed race fault
  logic        l1d_valid;
  fault_e      l1d_cause;
  logic [31:0] l1d_pc;
  logic [4:0]  l1d_lane;
  logic        l1d_warp_valid;
  warp_t       l1d_warp;

  logic        race_valid;
  fault_e      race_cause;
  logic [31:0] race_pc;
  logic [4:0]  race_lane;

  assign fault_l1d.valid = l1d_valid || race_valid;
  assign fault_l1d.cause = race_valid ? race_cause : l1d_cause;
  assign fault_l1d.pc = race_valid ? race_pc : l1d_pc;
  assign fault_l1d.lane = race_valid ? race_lane : l1d_lane;
  assign fault_l1d.warp_valid = race_valid ? 1'b0 : l1d_warp_valid;
  assign fault_l1d.warp = race_valid ? '0 : l1d_warp;

  task automatic drive_fault(input int unsigned src, input fault_e cause, input logic [31:0] pc,
                             input logic [4:0] lane, input bit with_warp, input int unsigned w);
    unique case (src)
      SRC_SCHED: begin
        fault_sched.valid <= 1'b1;
        fault_sched.cause <= cause;
        fault_sched.pc <= pc;
        fault_sched.lane <= lane;
        fault_sched.warp_valid <= with_warp;
        fault_sched.warp <= warp_t'(w);
      end
      SRC_SIMT: begin
        fault_simt.valid <= 1'b1;
        fault_simt.cause <= cause;
        fault_simt.pc <= pc;
        fault_simt.lane <= lane;
        fault_simt.warp_valid <= with_warp;
        fault_simt.warp <= warp_t'(w);
      end
      SRC_LSU: begin
        fault_lsu.valid <= 1'b1;
        fault_lsu.cause <= cause;
        fault_lsu.pc <= pc;
        fault_lsu.lane <= lane;
        fault_lsu.warp_valid <= with_warp;
        fault_lsu.warp <= warp_t'(w);
      end
      default: begin
        l1d_valid <= 1'b1;
        l1d_cause <= cause;
        l1d_pc <= pc;
        l1d_lane <= lane;
        l1d_warp_valid <= with_warp;
        l1d_warp <= warp_t'(w);
      end
    endcase
  endtask

  task automatic faults_idle();
    fault_sched.valid <= 1'b0;
    fault_simt.valid <= 1'b0;
    fault_lsu.valid <= 1'b0;
    l1d_valid <= 1'b0;
  endtask

  bit counting;
  longint unsigned counter_sum[COUNTERS];

  always @(posedge clk) begin
    if (!rst_n || !counting) begin
      count.mrf_reads <= '0;
      count.mrf_writes <= '0;
      count.bank_conflicts <= '0;
      count.rfc_hits <= '0;
      count.rfc_misses <= '0;
      count.elided <= '0;
      count.issue_used <= '0;
      count.issue_idle <= '0;
      count.demotion <= '0;
      count.l1_hits <= '0;
      count.l1_misses <= '0;
      count.smem_replay <= '0;
      count.fma_issue <= '0;
    end else begin
      count.mrf_reads <= 8'($urandom);
      count.mrf_writes <= 8'($urandom);
      count.bank_conflicts <= 8'($urandom);
      count.rfc_hits <= 3'($urandom);
      count.rfc_misses <= 3'($urandom);
      count.elided <= 3'($urandom);
      count.issue_used <= 2'($urandom);
      count.issue_idle <= 2'($urandom);
      count.demotion <= 1'($urandom);
      count.l1_hits <= 3'($urandom);
      count.l1_misses <= 3'($urandom);
      count.smem_replay <= 1'($urandom);
      count.fma_issue <= 2'($urandom);
    end
    if (rst_n) begin
      counter_sum[CNT_MRF_READS] += count.mrf_reads;
      counter_sum[CNT_MRF_WRITES] += count.mrf_writes;
      counter_sum[CNT_BANK_CONFL] += count.bank_conflicts;
      counter_sum[CNT_RFC_HITS] += count.rfc_hits;
      counter_sum[CNT_RFC_MISSES] += count.rfc_misses;
      counter_sum[CNT_ELIDED] += count.elided;
      counter_sum[CNT_ISSUE_USED] += count.issue_used;
      counter_sum[CNT_ISSUE_IDLE] += count.issue_idle;
      counter_sum[CNT_DEMOTIONS] += count.demotion;
      counter_sum[CNT_L1_HITS] += count.l1_hits;
      counter_sum[CNT_L1_MISSES] += count.l1_misses;
      counter_sum[CNT_SMEM_REPLAYS] += count.smem_replay;
      counter_sum[CNT_FMA_ISSUE] += count.fma_issue;
    end else begin
      for (int i = 0; i < COUNTERS; i++) counter_sum[i] = 0;
    end
  end

  // Debug: the halt drains after a few cycles, a register read answers later
  int unsigned halt_timer;
  int unsigned dbg_reads;
  int unsigned dbg_timer;

  function automatic logic [31:0] dbg_value(input int unsigned w, input int unsigned r,
                                            input int unsigned l);
    return 32'hD000_0000 | (w << 16) | (r << 8) | l;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dbg.halted <= 1'b0;
      dbg.rd_valid <= 1'b0;
      halt_timer = 0;
      dbg_timer = 0;
    end else begin
      if (ctx.halt_req && !dbg.halted) begin
        halt_timer++;
        if (halt_timer == 12) dbg.halted <= 1'b1;
      end else if (!ctx.halt_req) begin
        halt_timer = 0;
        dbg.halted <= 1'b0;
      end
      dbg.rd_valid <= 1'b0;
      if (dbg.rd_req) begin
        dbg_reads++;
        if (dbg_timer != 0) fail("debug read requested while one is outstanding");
        dbg_timer = 1 + $urandom_range(6);
      end else if (dbg_timer != 0) begin
        dbg_timer--;
        if (dbg_timer == 0) begin
          dbg.rd_valid <= 1'b1;
          dbg.rd_data <= dbg_value(dbg.sel_warp, dbg.sel_reg, dbg.sel_lane);
        end
      end
    end
  end

  assign dbg.pc = 32'h0000_4000 + 32'(dbg.sel_warp) * 4;
  assign dbg.active = {16'hA5A5, 10'h0, 6'(dbg.sel_warp)};
  assign dbg.live = {16'h5A5A, 10'h0, 6'(dbg.sel_warp)};

  // ------------------------------------------------------------------
  // Test steps
  // ------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done_count(input int unsigned n);
    logic [31:0] value;
    int unsigned tries;
    tries = 0;
    do begin
      read_reg(REG_K_DONE, value);
      tries++;
      if (tries > 20000) begin
        fail($sformatf("K_DONE count stuck at %0d, waiting for %0d", value[15:0], n));
        return;
      end
      if (value[15:0] < n) wait_cycles(20);
    end while (value[15:0] < n);
    check_eq("K_DONE count", value[15:0], n);
  endtask

  task automatic wait_resident(input bit level);
    logic [31:0] value;
    int unsigned tries;
    tries = 0;
    do begin
      read_reg(REG_STATUS, value);
      tries++;
      if (tries > 20000) begin
        fail("STATUS.RESIDENT never reached the expected level");
        return;
      end
    end while (value[5] != level);
  endtask

  task automatic do_reset(input int unsigned cycles);
    reset_epoch++;
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    faults_idle();
    repeat (cycles) begin
      @(posedge clk);
      model_reset();
    end
    next_kernel_id = 0;
    accepted = 0;
    kernel_starts = 0;
    rst_n <= 1'b1;
  endtask

  // A read presented in the first cycle after reset ends
  task automatic first_cycle_read();
    logic [31:0] data;
    logic [1:0] resp;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= REG_ID;
    @(posedge clk);
    if (!s_axil_arready) fail("read not accepted in the first cycle after reset");
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    s_axil_rready <= 1'b0;
    check_eq("ID in the first cycle after reset", s_axil_rdata, 32'h4142_5931);
    check_eq("RRESP in the first cycle after reset", s_axil_rresp, OKAY);
  endtask

  // Every register: reset value, access type and side effect of a write
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_DBG
  } access_e;
  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_entry_t;

  function automatic logic [31:0] build_value();
    return (ISSUE_W << 24) | (CTAS << 16) | (WARPS << 8) | LANES;
  endfunction

  task automatic register_table(output reg_entry_t table_out[$]);
    table_out.delete();
    table_out.push_back('{REG_ID, ACC_RO, 32'h4142_5931, 0});
    table_out.push_back('{REG_BUILD, ACC_RO, build_value(), 0});
    table_out.push_back('{REG_CTRL, ACC_RW, 0, 32'h1});
    table_out.push_back('{REG_STATUS, ACC_RO, 0, 0});
    table_out.push_back('{REG_IRQ_STATUS, ACC_W1C, 0, 32'hF});
    table_out.push_back('{REG_IRQ_ENABLE, ACC_RW, 0, 32'hF});
    table_out.push_back('{REG_ACTIVE_LIMIT, ACC_RW, ACTIVE_DEFAULT, 0});
    table_out.push_back('{REG_CONFIG, ACC_RW, 0, 32'h1});
    table_out.push_back('{REG_K_PC, ACC_RW, 0, 32'hFFFF_FFFF});
    table_out.push_back('{REG_K_ARG, ACC_RW, 0, 32'hFFFF_FFFF});
    table_out.push_back('{REG_K_GRID_X, ACC_RW, 0, 32'hFFFF});
    table_out.push_back('{REG_K_GRID_Y, ACC_RW, 0, 32'hFFFF});
    table_out.push_back('{REG_K_GRID_Z, ACC_RW, 0, 32'hFFFF});
    table_out.push_back('{REG_K_CTA_X, ACC_RW, 0, 32'h7FF});
    table_out.push_back('{REG_K_CTA_Y, ACC_RW, 0, 32'h7FF});
    table_out.push_back('{REG_K_CTA_Z, ACC_RW, 0, 32'h7F});
    table_out.push_back('{REG_K_REGS, ACC_RW, 0, 32'h3F3F});
    table_out.push_back('{REG_K_SMEM, ACC_RW, 0, 32'h1FFFF});
    table_out.push_back('{REG_K_GLOB_BASE, ACC_RW, 0, 32'hFFFF_FFFF});
    table_out.push_back('{REG_K_GLOB_LIMIT, ACC_RW, 0, 32'hFFFF_FFFF});
    table_out.push_back('{REG_K_LAUNCH, ACC_WO, 0, 0});
    table_out.push_back('{REG_K_LAUNCH_STATUS, ACC_RO, 0, 0});
    table_out.push_back('{REG_K_DONE, ACC_RO, 0, 0});
    table_out.push_back('{REG_FAULT_CAUSE, ACC_RW, 0, 0});
    table_out.push_back('{REG_FAULT_PC, ACC_RO, 0, 0});
    table_out.push_back('{REG_FAULT_WHERE, ACC_RO, 0, 0});
    table_out.push_back('{REG_FAULT_COUNT, ACC_RO, 0, 0});
    table_out.push_back('{REG_DBG_SEL, ACC_RW, 0, ((1 << WARP_W) - 1) | 32'h1F_3F00});
    table_out.push_back('{REG_DBG_DATA, ACC_DBG, 0, 0});
    table_out.push_back('{REG_DBG_PC, ACC_DBG, 0, 0});
    table_out.push_back('{REG_DBG_ACTIVE, ACC_DBG, 0, 0});
    table_out.push_back('{REG_DBG_LIVE, ACC_DBG, 0, 0});
    for (int i = 0; i < COUNTERS; i++) begin
      if (i != CNT_CYCLES) begin
        table_out.push_back('{REG_CNT_BASE + 12'(8 * i), ACC_RO, COUNTER_START[i][31:0], 0});
        table_out.push_back('{REG_CNT_BASE + 12'(8 * i + 4), ACC_RO, 0, 0});
      end
    end
  endtask

  task automatic test_registers();
    reg_entry_t regs[$];
    bit mapped[1024];
    logic [31:0] value;
    logic [1:0] resp;
    $display("[%0d] registers: reset values and access types", cycle);
    register_table(regs);
    foreach (mapped[i]) mapped[i] = 0;
    mapped[(REG_CNT_BASE >> 2) + 2 * CNT_CYCLES] = 1;
    mapped[(REG_CNT_BASE >> 2) + 2 * CNT_CYCLES + 1] = 1;

    // Reset values
    foreach (regs[i]) begin
      mapped[regs[i].addr>>2] = 1;
      if (regs[i].access == ACC_DBG) begin
        read_expect(regs[i].addr, 0, SLVERR);
      end else begin
        read_expect(regs[i].addr, regs[i].reset);
      end
    end

    // Access types
    foreach (regs[i]) begin
      unique case (regs[i].access)
        ACC_RO, ACC_DBG: begin
          write_expect(regs[i].addr, 32'hFFFF_FFFF, SLVERR);
          if (regs[i].access == ACC_RO) read_expect(regs[i].addr, regs[i].reset);
        end
        ACC_RW: begin
          if (regs[i].mask != 0) begin
            write_expect(regs[i].addr, 32'hFFFF_FFFF, OKAY);
            read_expect(regs[i].addr, regs[i].mask);
            write_expect(regs[i].addr, 32'h1234_5678, SLVERR, 4'h3);
            read_expect(regs[i].addr, regs[i].mask);
            write_expect(regs[i].addr, 32'h0, OKAY);
            read_expect(regs[i].addr, 32'h0);
          end
        end
        ACC_W1C: begin
          write_expect(regs[i].addr, 32'hFFFF_FFFF, OKAY);
          read_expect(regs[i].addr, 32'h0);
        end
        ACC_WO: begin
          read_expect(regs[i].addr, 32'h0);
        end
        default: begin
        end
      endcase
    end

    // ACTIVE_LIMIT range
    write_expect(REG_ACTIVE_LIMIT, 1, SLVERR);
    write_expect(REG_ACTIVE_LIMIT, WARPS + 1, SLVERR);
    read_expect(REG_ACTIVE_LIMIT, ACTIVE_DEFAULT);
    write_expect(REG_ACTIVE_LIMIT, 2, OKAY);
    check_eq("ctx.active_limit", ctx.active_limit, 2);
    write_expect(REG_ACTIVE_LIMIT, WARPS, OKAY);
    read_expect(REG_ACTIVE_LIMIT, WARPS);
    write_expect(REG_ACTIVE_LIMIT, ACTIVE_DEFAULT, OKAY);
    write_expect(REG_CONFIG, 1, OKAY);
    check_eq("ctx.rfc_bypass", ctx.rfc_bypass, 1);
    write_expect(REG_CONFIG, 0, OKAY);

    // Cycle counter runs
    host_read(REG_CNT_BASE + 12'(8 * CNT_CYCLES), value, resp);
    check_eq("cycle counter response", resp, OKAY);
    if (value == 0) fail("cycle counter does not run");

    // Every unmapped word, read and write
    for (int a = 0; a < 1024; a++) begin
      if (!mapped[a]) begin
        read_expect(12'(a * 4), 0, SLVERR);
        write_expect(12'(a * 4), 32'hFFFF_FFFF, SLVERR);
      end
    end
    // Byte lanes inside a register address still decode to the register
    read_expect(REG_ID + 12'd2, 32'h4142_5931);
  endtask

  task automatic test_refusals();
    desc_t d;
    $display("[%0d] launch refusals, each followed by a valid launch", cycle);
    hold_warps = 0;
    for (int reason = 0; reason < 15; reason++) begin
      d = default_desc(32'h1000 + reason * 16);
      unique case (reason)
        0: d.grid_y = 0;
        1: d.cta_z = 0;
        2: d.nx = 0;
        3: d.nx = 33;
        4: d.nf = 33;
        5: d.cta_x = 1025;
        6: d.cta_y = 1025;
        7: d.cta_z = 65;
        8: begin
          d.nx = 32;
          d.nf = 32;
          d.cta_x = usable_warps(d) * 32 + 1;
        end
        9: d.smem = SMEM_BYTES + 1;
        10: d.glob_base = 32'h0000_FFFF;
        11: d.glob_limit = d.glob_base;
        12: d.pc = d.pc + 2;
        13: begin
          d.grid_x = 0;
          d.glob_base = 0;
        end
        default: begin
          d.cta_x = WARPS * 32 + 32;
          d.nx = 1;
        end
      endcase
      launch_kernel(d);
      if (last_outcome == LAUNCH_OK) fail($sformatf("refusal case %0d was accepted", reason));
      d = default_desc(32'h2000 + reason * 16);
      launch_kernel(d);
    end
    wait_done_count(accepted);
  endtask

  task automatic test_queue_order();
    desc_t d;
    logic [31:0] status;
    int unsigned base_done;
    int unsigned base_starts;
    $display("[%0d] queue full and in-order kernels", cycle);
    base_done = accepted;
    base_starts = kernel_starts;
    hold_warps = 1;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      d = default_desc(32'h3000 + k * 256);
      d.grid_x = 1 + k;
      d.cta_x = 33 + 17 * k;
      launch_kernel(d);
    end
    read_reg(REG_STATUS, status);
    check_eq("STATUS.QUEUED with a full queue", status[4:2], QUEUE_DEPTH);
    check_eq("STATUS.BUSY", status[1], 1);
    launch_kernel(default_desc(32'h3F00), 1);
    read_reg(REG_STATUS, status);
    check_eq("STATUS.QUEUED after a refusal", status[4:2], QUEUE_DEPTH);
    wait_cycles(200);
    check_eq("kernel starts while the first kernel holds", kernel_starts, base_starts + 1);
    hold_warps = 0;
    wait_done_count(accepted);
    check_eq("kernel starts", kernel_starts, base_starts + QUEUE_DEPTH);
    read_reg(REG_STATUS, status);
    check_eq("STATUS after the queue drained", status, 0);
  endtask

  task automatic run_shape(input desc_t d, input bit hold);
    max_live_warps = 0;
    max_live_ctas = 0;
    max_warp_slot = 0;
    max_cta_slot = 0;
    hold_warps = hold;
    launch_kernel(d);
    if (hold) begin
      wait_cycles(40 * usable_warps(d) * BEATS + 200);
      hold_warps = 0;
    end
    wait_done_count(accepted);
  endtask

  task automatic test_carve_out();
    desc_t d;
    int unsigned expect_warps;
    $display("[%0d] carve-out and hidden registers", cycle);

    // 64 registers per warp, the largest CTA that fits
    d = default_desc(32'h4000);
    d.nx = 32;
    d.nf = 32;
    d.cta_x = usable_warps(d) * 32;
    d.grid_x = 3;
    $display("  64 registers: %0d rows per warp, %0d usable warp slots", rows_per_warp(d),
             usable_warps(d));
    run_shape(d, 1);
    check_eq("64 registers: peak live warps", max_live_warps, usable_warps(d));
    check_eq("64 registers: highest warp slot", max_warp_slot, usable_warps(d) - 1);

    // All warp slots of the build in one CTA
    d = default_desc(32'h4100);
    d.nx = (LANES == 32) ? 20 : 16;
    d.cta_x = 512;
    d.cta_y = WARPS * 32 / 512;
    d.grid_x = 2;
    expect_warps = WARPS;
    check_eq("all slots usable", usable_warps(d), expect_warps);
    run_shape(d, 1);
    check_eq("full CTA: peak live warps", max_live_warps, expect_warps);

    // Several CTAs side by side, limited by shared memory
    d = default_desc(32'h4200);
    d.nx = 8;
    d.cta_x = 3;
    d.cta_y = 5;
    d.cta_z = 7;
    d.smem = SMEM_BYTES / 3 - 100;
    d.grid_x = 3;
    d.grid_y = 2;
    d.grid_z = 2;
    run_shape(d, 1);
    check_eq("shared-memory limit: peak live CTAs", max_live_ctas, usable_ctas(d));

    // Thread index walks with small x and y
    d = default_desc(32'h4300);
    d.cta_x = 1;
    d.cta_y = 1;
    d.cta_z = 40;
    d.grid_y = 3;
    run_shape(d, 0);
    d = default_desc(32'h4400);
    d.cta_x = 7;
    d.grid_x = 5;
    d.smem = 1;
    run_shape(d, 0);
    d = default_desc(32'h4500);
    d.cta_x = 2;
    d.cta_y = 3;
    d.cta_z = 11;
    d.nf = 8;
    run_shape(d, 0);
    d = default_desc(32'h4600);
    d.nx = 4;
    d.cta_x = 1000;
    d.cta_y = 1;
    d.grid_x = 1;
    run_shape(d, 0);
    d = default_desc(32'h4700);
    d.nx = 4;
    d.cta_x = 13;
    d.cta_y = 9;
    d.cta_z = 3;
    d.grid_x = 2;
    run_shape(d, 0);
  endtask

  task automatic test_resident_config();
    desc_t d;
    $display("[%0d] ACTIVE_LIMIT and CONFIG while CTAs are resident", cycle);
    hold_warps = 1;
    d = default_desc(32'h5000);
    launch_kernel(d);
    wait_resident(1);
    write_expect(REG_ACTIVE_LIMIT, 3, SLVERR);
    read_expect(REG_ACTIVE_LIMIT, ACTIVE_DEFAULT);
    write_expect(REG_CONFIG, 1, SLVERR);
    read_expect(REG_CONFIG, 0);
    check_eq("ctx.active_limit while resident", ctx.active_limit, ACTIVE_DEFAULT);
    check_eq("ctx.rfc_bypass while resident", ctx.rfc_bypass, 0);
    hold_warps = 0;
    wait_done_count(accepted);
    wait_resident(0);
    write_expect(REG_ACTIVE_LIMIT, 3, OKAY);
    write_expect(REG_CONFIG, 1, OKAY);
    check_eq("ctx.active_limit", ctx.active_limit, 3);
    check_eq("ctx.rfc_bypass", ctx.rfc_bypass, 1);
    write_expect(REG_ACTIVE_LIMIT, ACTIVE_DEFAULT, OKAY);
    write_expect(REG_CONFIG, 0, OKAY);
  endtask

  task automatic test_irq();
    $display("[%0d] interrupt enable and clear", cycle);
    write_expect(REG_IRQ_STATUS, 32'hF, OKAY);
    write_expect(REG_IRQ_ENABLE, 0, OKAY);
    launch_kernel(default_desc(32'h6000));
    wait_done_count(accepted);
    read_expect(REG_IRQ_STATUS, IRQ_KERNEL_DONE);
    if (irq) fail("irq high with every source disabled");
    write_expect(REG_IRQ_ENABLE, IRQ_FAULT, OKAY);
    if (irq) fail("irq high for a disabled source");
    write_expect(REG_IRQ_ENABLE, IRQ_FAULT | IRQ_KERNEL_DONE, OKAY);
    if (!irq) fail("irq low with an enabled status bit set");
    write_expect(REG_IRQ_STATUS, IRQ_FAULT, OKAY);
    if (!irq) fail("clearing another bit dropped irq");
    write_expect(REG_IRQ_STATUS, IRQ_KERNEL_DONE, OKAY);
    if (irq) fail("irq high after the status bit was cleared");
    read_expect(REG_IRQ_STATUS, 0);

    // A refused launch raises LAUNCH_ERROR
    write_expect(REG_IRQ_ENABLE, IRQ_LAUNCH_ERROR, OKAY);
    stage(default_desc(32'h6001));
    write_expect(REG_K_LAUNCH, 1, SLVERR);
    if (!irq) fail("irq low after a refused launch");
    read_expect(REG_IRQ_STATUS, IRQ_LAUNCH_ERROR);
    write_expect(REG_IRQ_STATUS, IRQ_LAUNCH_ERROR, OKAY);
    if (irq) fail("irq high after clearing LAUNCH_ERROR");
    write_expect(REG_IRQ_ENABLE, 0, OKAY);
  endtask

  // Find a live warp of a given CTA instance order, or of any CTA slot
  function automatic int live_warp_of(input int unsigned c);
    for (int w = 0; w < WARPS; w++) begin
      if (warp_live[w] && warp_cta_model[w] == c) return w;
    end
    return -1;
  endfunction

  task automatic test_faults();
    desc_t d;
    int w0;
    int w1;
    int w2;
    int unsigned c0;
    int unsigned c1;
    int unsigned c2;
    int unsigned kills_before;
    logic [31:0] value;
    $display("[%0d] fault record, kill and faulted kernel", cycle);
    write_expect(REG_FAULT_CAUSE, 0, OKAY);
    write_expect(REG_IRQ_STATUS, 32'hF, OKAY);
    write_expect(REG_IRQ_ENABLE, IRQ_FAULT, OKAY);
    hold_warps = 1;
    d = default_desc(32'h7000);
    d.cta_x = 96;
    d.grid_x = 4;
    launch_kernel(d);
    wait_cycles(300);
    if (live_ctas < 3) fail($sformatf("only %0d CTAs resident for the fault test", live_ctas));

    // First fault: recorded and kills one CTA
    w0 = -1;
    for (int c = 0; c < CTAS && w0 < 0; c++) begin
      if (cta_open[c]) begin
        w0 = live_warp_of(c);
        c0 = c;
      end
    end
    kills_before = kills_seen;
    @(posedge clk);
    drive_fault(SRC_SCHED, FAULT_ILLEGAL, 32'h7044, 5'd9, 1, w0);
    @(posedge clk);
    faults_idle();
    wait_cycles(10);
    check_eq("kills after one fault", kills_seen, kills_before + 1);
    check_eq("killed CTA", kill_log[kill_log.size()-1], c0);
    if (!irq) fail("irq low after a fault with FAULT enabled");
    read_expect(REG_FAULT_CAUSE, FAULT_ILLEGAL);
    read_expect(REG_FAULT_PC, 32'h7044);
    read_expect(REG_FAULT_WHERE,
                32'h8000_0000 | (next_kernel_id - 1) % 16 << 24 | c0 << 16 | w0 << 8 | 9);
    read_expect(REG_FAULT_COUNT, 0);

    // Two faults in one cycle on two other CTAs: both killed, both counted
    w1 = -1;
    w2 = -1;
    for (int c = 0; c < CTAS; c++) begin
      if (cta_open[c] && !cta_dead[c] && c != c0) begin
        if (w1 < 0) begin
          w1 = live_warp_of(c);
          c1 = c;
        end else if (w2 < 0) begin
          w2 = live_warp_of(c);
          c2 = c;
        end
      end
    end
    if (w1 < 0 || w2 < 0) fail("not enough resident CTAs for the double fault");
    kills_before = kills_seen;
    @(posedge clk);
    drive_fault(SRC_LSU, FAULT_WINDOW, 32'h7100, 5'd1, 1, w1);
    drive_fault(SRC_SIMT, FAULT_STACK, 32'h7200, 5'd2, 1, w2);
    @(posedge clk);
    faults_idle();
    wait_cycles(10);
    check_eq("kills after two faults", kills_seen, kills_before + 2);
    read_expect(REG_FAULT_CAUSE, FAULT_ILLEGAL);
    read_expect(REG_FAULT_COUNT, 2);

    // A bus error without a warp is counted
    @(posedge clk);
    drive_fault(SRC_L1D, FAULT_BUS, 32'h0, 5'd0, 0, 0);
    @(posedge clk);
    faults_idle();
    wait_cycles(4);
    read_expect(REG_FAULT_COUNT, 3);
    check_eq("no kill for a bus error without a warp", kills_seen, kills_before + 2);

    // The kernel still completes, faulted
    hold_warps = 0;
    wait_done_count(accepted);
    read_reg(REG_K_DONE, value);
    check_eq("K_DONE.FAULTED", value[16], 1);
    check_eq("K_DONE.ID", value[23:20], (next_kernel_id - 1) % 16);

    // Clearing the record, then a bus error without a warp is recorded
    write_expect(REG_FAULT_CAUSE, 32'h1234, OKAY);
    read_expect(REG_FAULT_CAUSE, 0);
    read_expect(REG_FAULT_PC, 0);
    read_expect(REG_FAULT_WHERE, 0);
    read_expect(REG_FAULT_COUNT, 0);
    hold_warps = 1;
    launch_kernel(default_desc(32'h7400));
    wait_cycles(100);
    @(posedge clk);
    drive_fault(SRC_L1D, FAULT_BUS, 32'h7404, 5'd3, 0, 0);
    @(posedge clk);
    faults_idle();
    wait_cycles(4);
    read_expect(REG_FAULT_CAUSE, FAULT_BUS);
    read_expect(REG_FAULT_WHERE, ((next_kernel_id - 1) % 16) << 24 | 3);
    hold_warps = 0;
    wait_done_count(accepted);
    read_reg(REG_K_DONE, value);
    check_eq("K_DONE.FAULTED after a bus error", value[16], 1);

    // A clean kernel afterwards is not faulted
    launch_kernel(default_desc(32'h7500));
    wait_done_count(accepted);
    read_reg(REG_K_DONE, value);
    check_eq("K_DONE.FAULTED of a clean kernel", value[16], 0);

    // A fault while the CTA is still being dispatched stops its later warps
    ready_percent = 20;
    hold_warps = 1;
    d = default_desc(32'h7600);
    d.nx = 8;
    d.cta_x = 32 * WARPS / 2;
    d.grid_x = 3;
    kills_before = kills_seen;
    launch_kernel(d);
    while (live_warps == 0) @(posedge clk);
    w0 = -1;
    for (int w = 0; w < WARPS; w++) if (warp_live[w] && w0 < 0) w0 = w;
    drive_fault(SRC_SCHED, FAULT_ILLEGAL, 32'h7600, 5'd0, 1, w0);
    @(posedge clk);
    faults_idle();
    wait_cycles(40);
    check_eq("kills during dispatch", kills_seen, kills_before + 1);
    hold_warps = 0;
    ready_percent = 70;
    wait_done_count(accepted);
    check_eq("CTAs of the kernel with a kill during dispatch", running_ctas, d.grid_x);
    write_expect(REG_FAULT_CAUSE, 0, OKAY);
    write_expect(REG_IRQ_STATUS, 32'hF, OKAY);
    write_expect(REG_IRQ_ENABLE, 0, OKAY);
  endtask

  // A bus error without a warp, timed to the cycle in which a write to
  // race_addr takes effect (the cycle after its handshake)
  bit          race_armed;
  logic [11:0] race_addr;
  bit          race_fired;

  always @(posedge clk) begin
    if (race_fired) begin
      race_valid <= 1'b0;
      race_fired <= 1'b0;
    end
    if (rst_n && race_armed && s_axil_awvalid && s_axil_awready && s_axil_awaddr == race_addr) begin
      race_valid <= 1'b1;
      race_cause <= FAULT_BUS;
      race_pc <= 32'hB0B0_0000 | 32'(race_addr);
      race_lane <= 5'd4;
      race_fired <= 1'b1;
      race_armed = 0;
    end
  end

  task automatic test_same_cycle();
    $display("[%0d] requests meeting in one cycle", cycle);
    write_expect(REG_FAULT_CAUSE, 0, OKAY);
    write_expect(REG_IRQ_STATUS, 32'hF, OKAY);
    read_expect(REG_IRQ_STATUS, 0);

    // A fault and a clear of the record: the fault is recorded afresh
    drive_fault(SRC_L1D, FAULT_BUS, 32'h0000_1111, 5'd1, 0, 0);
    @(posedge clk);
    faults_idle();
    @(posedge clk);
    drive_fault(SRC_L1D, FAULT_BUS, 32'h0000_2222, 5'd2, 0, 0);
    @(posedge clk);
    faults_idle();
    read_expect(REG_FAULT_COUNT, 1);
    race_addr = REG_FAULT_CAUSE;
    race_armed = 1;
    write_expect(REG_FAULT_CAUSE, 0, OKAY);
    if (race_armed) fail("race fault never fired");
    read_expect(REG_FAULT_CAUSE, FAULT_BUS);
    read_expect(REG_FAULT_PC, 32'hB0B0_0000 | 32'(REG_FAULT_CAUSE));
    read_expect(REG_FAULT_COUNT, 0);

    // An event and a write-one-to-clear of its bit: the bit stays set
    race_addr = REG_IRQ_STATUS;
    race_armed = 1;
    write_expect(REG_IRQ_STATUS, IRQ_FAULT, OKAY);
    if (race_armed) fail("race fault never fired");
    read_expect(REG_IRQ_STATUS, IRQ_FAULT);
    read_expect(REG_FAULT_COUNT, 1);
    write_expect(REG_IRQ_STATUS, IRQ_FAULT, OKAY);
    read_expect(REG_IRQ_STATUS, 0);
    write_expect(REG_FAULT_CAUSE, 0, OKAY);
  endtask

  task automatic test_debug();
    logic [31:0] value;
    int unsigned reads_before;
    int unsigned starts_before;
    $display("[%0d] debug halt and register reads", cycle);
    read_expect(REG_DBG_DATA, 0, SLVERR);
    write_expect(REG_CTRL, 1, OKAY);
    check_eq("ctx.halt_req", ctx.halt_req, 1);
    wait_cycles(20);
    read_reg(REG_STATUS, value);
    check_eq("STATUS.HALTED", value[0], 1);
    read_reg(REG_IRQ_STATUS, value);
    check_eq("IRQ HALTED", value & IRQ_HALTED, IRQ_HALTED);
    write_expect(REG_IRQ_STATUS, IRQ_HALTED, OKAY);

    reads_before = dbg_reads;
    for (int i = 0; i < 6; i++) begin
      int unsigned w;
      int unsigned r;
      int unsigned l;
      w = $urandom_range(WARPS - 1);
      r = $urandom_range(63);
      l = $urandom_range(31);
      write_expect(REG_DBG_SEL, w | (r << 8) | (l << 16), OKAY);
      read_expect(REG_DBG_DATA, dbg_value(w, r, l));
      read_expect(REG_DBG_PC, 32'h0000_4000 + w * 4);
      read_expect(REG_DBG_ACTIVE, {16'hA5A5, 10'h0, 6'(w)});
      read_expect(REG_DBG_LIVE, {16'h5A5A, 10'h0, 6'(w)});
    end
    check_eq("debug read requests", dbg_reads, reads_before + 6);

    // No CTA starts while halted
    starts_before = kernel_starts;
    launch_kernel(default_desc(32'h8000));
    wait_cycles(200);
    if (live_warps != 0) fail("warps launched while halted");
    write_expect(REG_CTRL, 0, OKAY);
    wait_cycles(4);
    read_expect(REG_DBG_PC, 0, SLVERR);
    wait_done_count(accepted);
    check_eq("kernel started once", kernel_starts, starts_before + 1);
  endtask

  task automatic test_counters();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned cycles_before;
    longint unsigned cycles_after;
    $display("[%0d] event counters", cycle);
    counting = 1;
    wait_cycles(700);
    counting = 0;
    wait_cycles(4);
    for (int i = 0; i < COUNTERS; i++) begin
      if (i == CNT_CYCLES) continue;
      read_reg(REG_CNT_BASE + 12'(8 * i), low);
      read_reg(REG_CNT_BASE + 12'(8 * i + 4), high);
      check_eq($sformatf("counter %0d", i), {high, low}, COUNTER_START[i] + counter_sum[i]);
    end
    if (COUNTER_START[CNT_MRF_READS] + counter_sum[CNT_MRF_READS] < 64'h1_0000_0000) begin
      fail("MRF read counter did not cross 2^32");
    end
    cycles_before = COUNTER_START[CNT_CYCLES] + run_cycles;
    read_reg(REG_CNT_BASE + 12'(8 * CNT_CYCLES), low);
    cycles_after = COUNTER_START[CNT_CYCLES] + run_cycles;
    read_reg(REG_CNT_BASE + 12'(8 * CNT_CYCLES + 4), high);
    if ({high, low} < cycles_before || {high, low} > cycles_after) begin
      fail($sformatf(
           "cycle counter %0d outside [%0d, %0d]", {high, low}, cycles_before, cycles_after));
    end
  endtask

  // A CNT_LO read captures the high word, so a carry between the CNT_LO and
  // CNT_HI reads must not show. The cycle counter crosses 2^32 a fixed time
  // after reset, and the pair of reads is moved across that moment one cycle
  // at a time.
  localparam longint unsigned CROSSING = 64'h1_0000_0000 - CYCLES_START;

  task automatic test_counter_snapshot();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] other_high;
    longint unsigned lower;
    longint unsigned upper;
    int unsigned straddled;
    $display("[%0d] counter high-word capture across 2^32", cycle);
    straddled = 0;
    for (int offset = 1; offset <= 32; offset++) begin
      do_reset(2);
      wait_cycles(1);
      while (run_cycles + offset < CROSSING) @(posedge clk);
      lower = CYCLES_START + run_cycles;
      read_reg(REG_CNT_BASE + 12'(8 * CNT_CYCLES), low);
      upper = CYCLES_START + run_cycles;
      read_reg(REG_CNT_BASE + 12'(8 * CNT_CYCLES + 4), high);
      if ({high, low} < lower || {high, low} > upper) begin
        fail($sformatf("cycle counter read as 0x%0h, outside [0x%0h, 0x%0h]", {high, low}, lower,
                       upper));
      end
      // The live high word was already 1 when CNT_HI was requested
      if (high == 0 && upper >= 64'h1_0000_0000) straddled++;
    end
    if (straddled == 0) fail("no CNT_LO, CNT_HI pair straddled the carry");

    // Event counter counting while it is read, past its carry
    counting = 1;
    for (int n = 0; n < 1000; n++) begin
      if (MRF_READS_START + counter_sum[CNT_MRF_READS] >= 64'h1_0001_0000) break;
      lower = MRF_READS_START + counter_sum[CNT_MRF_READS];
      read_reg(REG_CNT_BASE + 12'(8 * CNT_MRF_READS), low);
      upper = MRF_READS_START + counter_sum[CNT_MRF_READS];
      read_reg(REG_CNT_BASE + 12'(8 * CNT_MRF_READS + 4), high);
      if ({high, low} < lower || {high, low} > upper) begin
        fail($sformatf("MRF read counter read as 0x%0h, outside [0x%0h, 0x%0h]", {high, low},
                       lower, upper));
      end
    end
    counting = 0;
    wait_cycles(4);
    if (MRF_READS_START + counter_sum[CNT_MRF_READS] < 64'h1_0000_0000) begin
      fail("MRF read counter did not cross 2^32 while read");
    end

    // Each counter keeps its own captured high word
    read_reg(REG_CNT_BASE + 12'(8 * CNT_MRF_READS), low);
    read_reg(REG_CNT_BASE + 12'(8 * CNT_DEMOTIONS), low);
    read_reg(REG_CNT_BASE + 12'(8 * CNT_MRF_READS + 4), high);
    read_reg(REG_CNT_BASE + 12'(8 * CNT_DEMOTIONS + 4), other_high);
    check_eq("captured high word of the MRF read counter", high, 1);
    check_eq("captured high word of the demotion counter", other_high, 0);
    $display("[%0d] %0d of 32 read pairs straddled the carry", cycle, straddled);
  endtask

  task automatic test_reset_mid_traffic();
    desc_t d;
    logic [31:0] data;
    logic [1:0] resp;
    $display("[%0d] reset in mid-traffic", cycle);
    ready_percent = 30;
    hold_warps = 1;
    d = default_desc(32'h9000);
    d.cta_x = 32 * WARPS / 2;
    d.grid_x = 4;
    launch_kernel(d);
    while (live_warps < 3) @(posedge clk);
    write_expect(REG_CTRL, 1, OKAY);
    fork
      host_read(REG_K_DONE, data, resp);
      begin
        wait_cycles(1);
        rst_n <= 1'b0;
      end
    join
    do_reset(5);
    first_cycle_read();
    ready_percent = 70;
    hold_warps = 0;
    check_eq("no warp valid after reset", ctx.warp_valid, 0);
    check_eq("halt released by reset", ctx.halt_req, 0);
    test_registers_brief();
    launch_kernel(default_desc(32'h9100));
    wait_done_count(1);
  endtask

  // Resets that hold rst_n low for one edge while the host has reads and
  // writes in flight and a kernel is being dispatched. Each is followed by a
  // read in the first cycle, the reset values and a whole kernel.
  localparam int unsigned ONE_EDGE_RESETS = 8;

  task automatic test_one_edge_resets();
    desc_t d;
    int unsigned writes;
    int unsigned reads;
    int unsigned dispatching;
    $display("[%0d] one-edge resets in mid-traffic", cycle);
    writes = 0;
    reads = 0;
    dispatching = 0;
    for (int i = 0; i < ONE_EDGE_RESETS; i++) begin
      ready_percent = 30;
      hold_warps = 1;
      d = default_desc(32'h9200 + 32'(i) * 32'h100);
      d.cta_x = 32 * WARPS / 2;
      d.grid_x = 4;
      launch_kernel(d);
      wait_cycles($urandom_range(0, 40));

      // Host traffic of reads and staging writes, cut at a random point
      for (int n = 0; n < 6; n++) begin
        if ($urandom_range(0, 1) == 0) begin
          void'(host_post(0, (n % 2 == 0) ? REG_STATUS : REG_K_DONE, 0));
        end else begin
          void'(host_post(1, REG_K_ARG, $urandom));
        end
      end
      wait_cycles($urandom_range(1, 24));
      writes += host_writing;
      reads += host_reading;
      dispatching += (live_warps != 0 || hidden_wr.valid) ? 1 : 0;
      $display("[%0d] reset: write %0d, read %0d, %0d live warps, %0d requests queued", cycle + 1,
               host_writing, host_reading, live_warps, host_queue.size());
      do_reset(1);
      wait (host_completed == host_posted);
      first_cycle_read();
      ready_percent = 70;
      hold_warps = 0;
      check_eq("no warp valid after reset", ctx.warp_valid, 0);
      check_eq("halt released by reset", ctx.halt_req, 0);
      test_registers_brief();
      launch_kernel(default_desc(32'h9100));
      wait_done_count(1);
    end
    $display(
        "[%0d] one-edge resets %0d: %0d during a write, %0d during a read, %0d during dispatch",
        cycle, ONE_EDGE_RESETS, writes, reads, dispatching);
    if (writes == 0 || reads == 0 || dispatching == 0) begin
      fail("a one-edge reset case was never reached");
    end
  endtask

  task automatic test_registers_brief();
    reg_entry_t regs[$];
    register_table(regs);
    foreach (regs[i]) begin
      if (regs[i].access != ACC_DBG) read_expect(regs[i].addr, regs[i].reset);
    end
  endtask

  // Reset must keep every port quiet
  logic rst_q = 1'b1;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n && !rst_q) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        fail("AXI4-Lite handshake signal high during reset");
      end
      if (launch.valid || hidden_wr.valid || ctx.kill_valid || ctx.kernel_start) begin
        fail("control pulse during reset");
      end
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    w_gap = 2;
    resp_delay_max = 2;
    hold_warps = 0;
    done_delay_max = 60;
    ready_percent = 70;
    pending_max = 8;
    counting = 0;
    dbg_reads = 0;
    race_armed = 0;
    race_fired = 0;
    kills_seen = 0;
    withdrawn_beats = 0;
    s_axil_awprot = 3'b000;
    s_axil_arprot = 3'b000;
    fault_sched.valid = 1'b0;
    fault_simt.valid = 1'b0;
    fault_lsu.valid = 1'b0;
    l1d_valid = 1'b0;
    race_valid = 1'b0;
    rst_n = 1'b0;
    model_reset();

    do_reset(4);
    first_cycle_read();
    test_registers();
    test_refusals();
    test_queue_order();
    test_carve_out();
    test_resident_config();
    test_irq();
    test_faults();
    test_same_cycle();
    test_debug();
    test_counters();
    test_counter_snapshot();
    test_reset_mid_traffic();
    test_one_edge_resets();

    wait_cycles(20);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_ctrl: %0d errors", errors);
    end
    $display(
      "PASS tb_ctrl (LANES=%0d WARPS=%0d CTAS=%0d, %0d kills, %0d rewritten beats, %0d cycles)",
      LANES, WARPS, CTAS, kills_seen, withdrawn_beats, cycle);
    $finish;
  end

endmodule
