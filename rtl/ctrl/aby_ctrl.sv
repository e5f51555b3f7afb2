// The control unit holds the host's AXI4-Lite registers, the kernel queue and
// CTA dispatch, the fault record, debug access, interrupt and event counters.
// The slave takes one write and one read at a time. A write is carried out in
// the cycle after its handshake (a launch waits for its check), and a read is
// decoded in the cycle after its handshake (a debug register read waits for
// the MRF).
module aby_ctrl
  import aby_pkg::*;
#(
  // Counter values after reset, set only by the unit testbench
  parameter logic [COUNTERS-1:0][63:0] COUNTER_RESET = '0
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                s_axil_awvalid,
  output logic                                s_axil_awready,
  input  logic              [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic              [            2:0] s_axil_awprot,
  input  logic                                s_axil_wvalid,
  output logic                                s_axil_wready,
  input  logic              [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic              [            3:0] s_axil_wstrb,
  output logic                                s_axil_bvalid,
  input  logic                                s_axil_bready,
  output logic              [            1:0] s_axil_bresp,
  input  logic                                s_axil_arvalid,
  output logic                                s_axil_arready,
  input  logic              [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic              [            2:0] s_axil_arprot,
  output logic                                s_axil_rvalid,
  input  logic                                s_axil_rready,
  output logic              [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic              [            1:0] s_axil_rresp,
  output logic                                irq,
         aby_ctx_if.ctrl                      ctx,
         aby_launch_if.ctrl                   launch,
         aby_mrfwr_if.src                     hidden_wr,
         aby_fault_if.ctrl                    fault_sched,
         aby_fault_if.ctrl                    fault_simt,
         aby_fault_if.ctrl                    fault_lsu,
         aby_fault_if.ctrl                    fault_l1d,
         aby_count_if.ctrl                    count,
         aby_debug_if.ctrl                    dbg
);

  localparam int unsigned KERNEL_ID_W = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FAULT_SOURCES = 4;
  localparam int unsigned IRQ_BITS = 4;
  localparam logic [31:0] ID_VALUE = 32'h4142_5931;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_KERNEL_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;
  localparam int unsigned IRQ_HALTED = 2;
  localparam int unsigned IRQ_LAUNCH_ERROR = 3;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_EXEC,
    WR_LAUNCH,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_DECODE,
    RD_DEBUG,
    RD_RESP
  } rd_state_e;

  // Host-visible state
  logic                          halt_q;
  logic [IRQ_BITS-1:0]           irq_status_q;
  logic [IRQ_BITS-1:0]           irq_enable_q;
  logic [ACTIVE_LIMIT_W-1:0]     active_limit_q;
  logic                          rfc_bypass_q;
  logic [31:0]                   stage_rd_data;
  logic [AXIL_ADDR_W-1:0]        rd_addr_q;
  launch_e                       launch_result_q;
  logic [KERNEL_ID_W-1:0]        launch_id_q;
  logic [15:0]                   done_count_q;
  logic                          done_faulted_q;
  logic [KERNEL_ID_W-1:0]        done_id_q;
  fault_e                        fault_cause_q;
  logic [31:0]                   fault_pc_q;
  logic [4:0]                    fault_lane_q;
  warp_t                         fault_warp_q;
  cta_t                          fault_cta_q;
  logic [KERNEL_ID_W-1:0]        fault_kernel_q;
  logic                          fault_warp_valid_q;
  logic [31:0]                   fault_count_q;
  warp_t                         dbg_warp_q;
  reg_t                          dbg_reg_q;
  logic [4:0]                    dbg_lane_q;
  logic                          halted_q;

  // Unit-internal connections
  logic                          check_start;
  logic                          check_valid;
  launch_e                       check_result;
  logic [KERNEL_ID_W-1:0]        check_id;
  logic                          head_valid;
  kparam_t                       head_param;
  logic [KERNEL_ID_W-1:0]        head_id;
  logic [4:0]                    head_last_lanes;
  logic                          queue_pop;
  logic [QUEUE_COUNT_W-1:0]      queue_count;
  logic                          kernel_done;
  logic                          kernel_faulted;
  logic [KERNEL_ID_W-1:0]        running_id;
  logic                          resident;
  logic [FAULT_SOURCES-1:0]      fault_valid;
  logic [FAULT_SOURCES-1:0]      fault_warp_valid;
  warp_t [FAULT_SOURCES-1:0]     fault_warp;
  fault_e [FAULT_SOURCES-1:0]    fault_cause;
  logic [FAULT_SOURCES-1:0][31:0] fault_pc;
  logic [FAULT_SOURCES-1:0][4:0] fault_lane;
  logic [WARPS-1:0]              warp_busy;
  logic [WARPS-1:0]              warp_usable;
  logic [CTAS-1:0]               cta_busy;
  logic [CTAS-1:0]               cta_usable;
  logic [CTAS-1:0]               cta_killed;
  logic [WARP_W:0]               free_warps;
  logic                          hidden_valid;
  warp_t                         hidden_warp;
  beat_t                         hidden_beat;
  lane_data_t                    hidden_data;
  logic                          launch_valid;
  warp_t                         launch_warp;
  cta_t                          launch_cta;
  logic                          hidden_ready;
  logic [WARPS-1:0]              warp_valid;
  cta_t [WARPS-1:0]              warp_cta;
  logic [WARPS-1:0]              warp_killed;
  logic                          kernel_start;
  logic                          kill_valid;
  cta_t                          kill_cta;
  logic                          done_valid;
  warp_t                         done_warp;

  // Protection attributes carry no meaning here
  logic unused_prot;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Write channel
  wr_state_e                     wr_state_q;
  logic [AXIL_ADDR_W-1:0]        wr_addr_q;
  logic [AXIL_DATA_W-1:0]        wr_data_q;
  logic [3:0]                    wr_strb_q;
  logic [1:0]                    bresp_q;
  logic                          wr_accept;

  assign wr_accept = rst_n && (wr_state_q == WR_IDLE) && s_axil_awvalid && s_axil_wvalid;
  assign s_axil_awready = wr_accept;
  assign s_axil_wready = wr_accept;
  assign s_axil_bvalid = rst_n && (wr_state_q == WR_RESP);
  assign s_axil_bresp = bresp_q;

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_q <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
      wr_data_q <= s_axil_wdata;
      wr_strb_q <= s_axil_wstrb;
    end
  end

  // Write decode
  logic wr_exec;
  logic wr_mapped;
  logic wr_read_only;
  logic wr_refused;
  logic wr_error;
  logic wr_ok;

  assign wr_exec = wr_state_q == WR_EXEC;

  always_comb begin
    wr_mapped = 1'b1;
    wr_read_only = 1'b0;
    wr_refused = 1'b0;
    unique case (wr_addr_q)
      REG_ID, REG_BUILD, REG_STATUS, REG_K_LAUNCH_STATUS, REG_K_DONE, REG_FAULT_PC,
      REG_FAULT_WHERE, REG_FAULT_COUNT, REG_DBG_DATA, REG_DBG_PC, REG_DBG_ACTIVE,
      REG_DBG_LIVE: begin
        wr_read_only = 1'b1;
      end
      REG_ACTIVE_LIMIT: begin
        wr_refused = resident || (wr_data_q < 32'(ACTIVE_LIMIT_MIN)) || (wr_data_q > 32'(WARPS));
      end
      REG_CONFIG: begin
        wr_refused = resident;
      end
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_K_PC, REG_K_ARG, REG_K_GRID_X,
      REG_K_GRID_Y, REG_K_GRID_Z, REG_K_CTA_X, REG_K_CTA_Y, REG_K_CTA_Z, REG_K_REGS,
      REG_K_SMEM, REG_K_GLOB_BASE, REG_K_GLOB_LIMIT, REG_K_LAUNCH, REG_FAULT_CAUSE,
      REG_DBG_SEL: begin
      end
      default: begin
        wr_mapped = 1'b0;
      end
    endcase
  end

  assign wr_error = !wr_mapped || wr_read_only || wr_refused || (wr_strb_q != 4'hF);
  assign wr_ok = wr_exec && !wr_error;
  assign check_start = wr_ok && (wr_addr_q == REG_K_LAUNCH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      bresp_q <= RESP_OKAY;
    end else begin
      unique case (wr_state_q)
        WR_IDLE: begin
          if (wr_accept) begin
            wr_state_q <= WR_EXEC;
          end
        end
        WR_EXEC: begin
          bresp_q <= wr_error ? RESP_SLVERR : RESP_OKAY;
          wr_state_q <= check_start ? WR_LAUNCH : WR_RESP;
        end
        WR_LAUNCH: begin
          if (check_valid) begin
            bresp_q <= (check_result == LAUNCH_OK) ? RESP_OKAY : RESP_SLVERR;
            wr_state_q <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (s_axil_bready) begin
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // Control and configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_q <= 1'b0;
      irq_enable_q <= '0;
      active_limit_q <= ACTIVE_LIMIT_W'(aby_cfg_pkg::ACTIVE_DEFAULT);
      rfc_bypass_q <= 1'b0;
      dbg_warp_q <= '0;
      dbg_reg_q <= '0;
      dbg_lane_q <= '0;
    end else if (wr_ok) begin
      unique case (wr_addr_q)
        REG_CTRL: halt_q <= wr_data_q[0];
        REG_IRQ_ENABLE: irq_enable_q <= wr_data_q[IRQ_BITS-1:0];
        REG_ACTIVE_LIMIT: active_limit_q <= wr_data_q[ACTIVE_LIMIT_W-1:0];
        REG_CONFIG: rfc_bypass_q <= wr_data_q[0];
        REG_DBG_SEL: begin
          dbg_warp_q <= wr_data_q[WARP_W-1:0];
          dbg_reg_q <= wr_data_q[8+:REG_W];
          dbg_lane_q <= wr_data_q[20:16];
        end
        default: begin
        end
      endcase
    end
  end

  // Launch check and queue
  aby_ctrl_launch #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .KERNEL_ID_W(KERNEL_ID_W)
  ) u_launch (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_ok           (wr_ok),
    .wr_addr         (wr_addr_q),
    .wr_data         (wr_data_q),
    .rd_addr         (rd_addr_q),
    .stage_rd_data   (stage_rd_data),
    .check_start     (check_start),
    .result_valid    (check_valid),
    .result          (check_result),
    .result_id       (check_id),
    .head_valid      (head_valid),
    .head_param      (head_param),
    .head_id         (head_id),
    .head_last_lanes (head_last_lanes),
    .pop             (queue_pop),
    .queue_count     (queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_result_q <= LAUNCH_OK;
      launch_id_q <= '0;
    end else if (check_valid) begin
      launch_result_q <= check_result;
      launch_id_q <= check_id;
    end
  end

  // Fault inputs, lowest index wins the record
  assign fault_valid = {fault_l1d.valid, fault_lsu.valid, fault_simt.valid, fault_sched.valid};
  assign fault_warp_valid = {
    fault_l1d.warp_valid, fault_lsu.warp_valid, fault_simt.warp_valid, fault_sched.warp_valid
  };
  assign fault_warp = {fault_l1d.warp, fault_lsu.warp, fault_simt.warp, fault_sched.warp};
  assign fault_cause = {fault_l1d.cause, fault_lsu.cause, fault_simt.cause, fault_sched.cause};
  assign fault_pc = {fault_l1d.pc, fault_lsu.pc, fault_simt.pc, fault_sched.pc};
  assign fault_lane = {fault_l1d.lane, fault_lsu.lane, fault_simt.lane, fault_sched.lane};

  // CTA and warp dispatch
  aby_ctrl_dispatch #(
    .KERNEL_ID_W  (KERNEL_ID_W),
    .FAULT_SOURCES(FAULT_SOURCES)
  ) u_dispatch (
    .clk              (clk),
    .rst_n            (rst_n),
    .head_valid       (head_valid),
    .head_param       (head_param),
    .head_id          (head_id),
    .head_last_lanes  (head_last_lanes),
    .pop              (queue_pop),
    .halt_req         (halt_q),
    .l1_writes_pending(ctx.l1_writes_pending),
    .icache_idle      (ctx.icache_idle),
    .fault_valid      (fault_valid),
    .fault_warp_valid (fault_warp_valid),
    .fault_warp       (fault_warp),
    .done_valid       (done_valid),
    .done_warp        (done_warp),
    .kparam           (ctx.kparam),
    .kernel_start     (kernel_start),
    .kernel_active    (ctx.kernel_active),
    .warp_valid       (warp_valid),
    .warp_cta         (warp_cta),
    .warp_index       (ctx.warp_index),
    .cta_id           (ctx.cta_id),
    .cta_smem_base    (ctx.cta_smem_base),
    .kill_valid       (kill_valid),
    .kill_cta         (kill_cta),
    .warp_killed      (warp_killed),
    .launch_valid     (launch_valid),
    .launch_warp      (launch_warp),
    .launch_cta       (launch_cta),
    .launch_pc        (launch.pc),
    .launch_mask      (launch.mask),
    .hidden_valid     (hidden_valid),
    .hidden_ready     (hidden_ready),
    .hidden_warp      (hidden_warp),
    .hidden_beat      (hidden_beat),
    .hidden_data      (hidden_data),
    .kernel_done      (kernel_done),
    .kernel_faulted   (kernel_faulted),
    .running_id       (running_id),
    .resident         (resident),
    .warp_busy        (warp_busy),
    .warp_usable      (warp_usable),
    .cta_busy         (cta_busy),
    .cta_usable       (cta_usable),
    .cta_killed       (cta_killed),
    .free_warps       (free_warps)
  );

  assign done_valid = launch.done_valid;
  assign done_warp = launch.done_warp;
  assign hidden_ready = hidden_wr.ready;
  assign launch.valid = launch_valid;
  assign launch.warp = launch_warp;
  assign launch.cta = launch_cta;
  assign ctx.kernel_start = kernel_start;
  assign ctx.warp_valid = warp_valid;
  assign ctx.warp_cta = warp_cta;
  assign ctx.kill_valid = kill_valid;
  assign ctx.kill_cta = kill_cta;
  assign ctx.warp_killed = warp_killed;
  assign hidden_wr.valid = hidden_valid;
  assign hidden_wr.warp = hidden_warp;
  assign hidden_wr.rd = reg_t'(HIDDEN_REG);
  assign hidden_wr.beat = hidden_beat;
  assign hidden_wr.mask = '1;
  assign hidden_wr.data = hidden_data;
  assign hidden_wr.seq = '0;
  assign hidden_wr.cause = MRFWR_LAUNCH;

  assign ctx.rfc_bypass = rfc_bypass_q;
  assign ctx.active_limit = active_limit_q;
  assign ctx.halt_req = halt_q;

  // Kernel completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_count_q <= '0;
      done_faulted_q <= 1'b0;
      done_id_q <= '0;
    end else if (kernel_done) begin
      done_count_q <= done_count_q + 1'b1;
      done_faulted_q <= kernel_faulted;
      done_id_q <= running_id;
    end
  end

  // Fault record
  logic fault_any;
  logic fault_clear;

  assign fault_any = |fault_valid;
  assign fault_clear = wr_ok && (wr_addr_q == REG_FAULT_CAUSE);

  aby_ctrl_fault #(
    .KERNEL_ID_W  (KERNEL_ID_W),
    .FAULT_SOURCES(FAULT_SOURCES)
  ) u_fault (
    .clk             (clk),
    .rst_n           (rst_n),
    .fault_valid     (fault_valid),
    .fault_cause     (fault_cause),
    .fault_pc        (fault_pc),
    .fault_lane      (fault_lane),
    .fault_warp_valid(fault_warp_valid),
    .fault_warp      (fault_warp),
    .warp_cta        (warp_cta),
    .running_id      (running_id),
    .clear           (fault_clear),
    .cause           (fault_cause_q),
    .pc              (fault_pc_q),
    .lane            (fault_lane_q),
    .warp_valid      (fault_warp_valid_q),
    .warp            (fault_warp_q),
    .cta             (fault_cta_q),
    .kernel          (fault_kernel_q),
    .count           (fault_count_q)
  );

  // Interrupt status, a new event wins over a clear in the same cycle
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_KERNEL_DONE] = kernel_done;
    irq_set[IRQ_FAULT] = fault_any;
    irq_set[IRQ_HALTED] = dbg.halted && !halted_q;
    irq_set[IRQ_LAUNCH_ERROR] = check_valid && (check_result != LAUNCH_OK);
    irq_clear = (wr_ok && (wr_addr_q == REG_IRQ_STATUS)) ? wr_data_q[IRQ_BITS-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      halted_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      halted_q <= dbg.halted;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Event counters
  logic [COUNTERS-1:0][7:0] counter_add;

  always_comb begin
    counter_add = '0;
    counter_add[CNT_MRF_READS] = count.mrf_reads;
    counter_add[CNT_MRF_WRITES] = count.mrf_writes;
    counter_add[CNT_RFC_HITS] = 8'(count.rfc_hits);
    counter_add[CNT_RFC_MISSES] = 8'(count.rfc_misses);
    counter_add[CNT_ELIDED] = 8'(count.elided);
    counter_add[CNT_BANK_CONFL] = count.bank_conflicts;
    counter_add[CNT_ISSUE_USED] = 8'(count.issue_used);
    counter_add[CNT_ISSUE_IDLE] = 8'(count.issue_idle);
    counter_add[CNT_DEMOTIONS] = 8'(count.demotion);
    counter_add[CNT_L1_HITS] = 8'(count.l1_hits);
    counter_add[CNT_L1_MISSES] = 8'(count.l1_misses);
    counter_add[CNT_CYCLES] = 8'd1;
    counter_add[CNT_SMEM_REPLAYS] = 8'(count.smem_replay);
    counter_add[CNT_FMA_ISSUE] = 8'(count.fma_issue);
  end

  // Read channel
  rd_state_e              rd_state_q;
  logic [31:0]            rdata_q;
  logic [1:0]             rresp_q;
  logic                   rd_accept;
  logic                   rd_decode;

  assign rd_accept = rst_n && (rd_state_q == RD_IDLE) && s_axil_arvalid;
  assign rd_decode = rd_state_q == RD_DECODE;
  assign s_axil_arready = rst_n && (rd_state_q == RD_IDLE);
  assign s_axil_rvalid = rst_n && (rd_state_q == RD_RESP);
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  always_ff @(posedge clk) begin
    if (rd_accept) begin
      rd_addr_q <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
    end
  end

  // Read decode
  logic [31:0]                  rd_value;
  logic                         rd_error;
  logic                         rd_debug;
  logic                         is_counter_rd;
  logic [$clog2(COUNTERS)-1:0]  rd_counter;
  logic                         rd_counter_high;
  logic [31:0]                  counter_data;

  assign is_counter_rd = (rd_addr_q >= REG_CNT_BASE) &&
                         (rd_addr_q < REG_CNT_BASE + AXIL_ADDR_W'(8 * COUNTERS));
  assign rd_counter = rd_addr_q[3+:$clog2(COUNTERS)];
  assign rd_counter_high = rd_addr_q[2];

  aby_ctrl_counters #(
    .RESET_VALUE(COUNTER_RESET)
  ) u_counters (
    .clk       (clk),
    .rst_n     (rst_n),
    .add       (counter_add),
    .read_valid(rd_decode && is_counter_rd),
    .read_index(rd_counter),
    .read_high (rd_counter_high),
    .read_data (counter_data)
  );

  always_comb begin
    rd_value = '0;
    rd_error = 1'b0;
    rd_debug = 1'b0;
    unique case (rd_addr_q)
      REG_ID: rd_value = ID_VALUE;
      REG_BUILD: begin
        rd_value[7:0] = 8'(LANES);
        rd_value[15:8] = 8'(WARPS);
        rd_value[23:16] = 8'(CTAS);
        rd_value[27:24] = 4'(ISSUE_W);
      end
      REG_CTRL: rd_value[0] = halt_q;
      REG_STATUS: begin
        rd_value[0] = dbg.halted;
        rd_value[1] = queue_count != '0;
        rd_value[4:2] = 3'(queue_count);
        rd_value[5] = resident;
      end
      REG_IRQ_STATUS: rd_value[IRQ_BITS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: rd_value[IRQ_BITS-1:0] = irq_enable_q;
      REG_ACTIVE_LIMIT: rd_value[ACTIVE_LIMIT_W-1:0] = active_limit_q;
      REG_CONFIG: rd_value[0] = rfc_bypass_q;
      REG_K_PC, REG_K_ARG, REG_K_GRID_X, REG_K_GRID_Y, REG_K_GRID_Z, REG_K_CTA_X, REG_K_CTA_Y,
      REG_K_CTA_Z, REG_K_REGS, REG_K_SMEM, REG_K_GLOB_BASE, REG_K_GLOB_LIMIT: begin
        rd_value = stage_rd_data;
      end
      REG_K_LAUNCH: rd_value = '0;
      REG_K_LAUNCH_STATUS: begin
        rd_value[3:0] = launch_result_q;
        rd_value[7:4] = launch_id_q;
      end
      REG_K_DONE: begin
        rd_value[15:0] = done_count_q;
        rd_value[16] = done_faulted_q;
        rd_value[23:20] = done_id_q;
      end
      REG_FAULT_CAUSE: rd_value[3:0] = fault_cause_q;
      REG_FAULT_PC: rd_value = fault_pc_q;
      REG_FAULT_WHERE: begin
        rd_value[4:0] = fault_lane_q;
        rd_value[8+:WARP_W] = fault_warp_q;
        rd_value[16+:CTA_W] = fault_cta_q;
        rd_value[27:24] = fault_kernel_q;
        rd_value[31] = fault_warp_valid_q;
      end
      REG_FAULT_COUNT: rd_value = fault_count_q;
      REG_DBG_SEL: begin
        rd_value[WARP_W-1:0] = dbg_warp_q;
        rd_value[8+:REG_W] = dbg_reg_q;
        rd_value[20:16] = dbg_lane_q;
      end
      REG_DBG_DATA: begin
        rd_error = !dbg.halted;
        rd_debug = dbg.halted;
      end
      REG_DBG_PC: begin
        rd_error = !dbg.halted;
        rd_value = dbg.halted ? dbg.pc : '0;
      end
      REG_DBG_ACTIVE: begin
        rd_error = !dbg.halted;
        rd_value = dbg.halted ? dbg.active : '0;
      end
      REG_DBG_LIVE: begin
        rd_error = !dbg.halted;
        rd_value = dbg.halted ? dbg.live : '0;
      end
      default: begin
        if (is_counter_rd) begin
          rd_value = counter_data;
        end else begin
          rd_error = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
      rdata_q <= '0;
      rresp_q <= RESP_OKAY;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_accept) begin
            rd_state_q <= RD_DECODE;
          end
        end
        RD_DECODE: begin
          rdata_q <= rd_value;
          rresp_q <= rd_error ? RESP_SLVERR : RESP_OKAY;
          rd_state_q <= rd_debug ? RD_DEBUG : RD_RESP;
        end
        RD_DEBUG: begin
          if (dbg.rd_valid) begin
            rdata_q <= dbg.rd_data;
            rd_state_q <= RD_RESP;
          end
        end
        RD_RESP: begin
          if (s_axil_rready) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // Debug access
  logic dbg_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_req_q <= 1'b0;
    end else begin
      dbg_req_q <= rd_decode && rd_debug;
    end
  end

  assign dbg.sel_warp = dbg_warp_q;
  assign dbg.sel_reg = dbg_reg_q;
  assign dbg.sel_lane = dbg_lane_q;
  assign dbg.rd_req = dbg_req_q;

endmodule
