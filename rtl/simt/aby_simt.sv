// SIMT control keeps each warp's active and live masks and its reconvergence
// stack, and resolves one control outcome a cycle. Gathered outcomes wait in a
// queue with room for every warp, because a pop that finds an empty entry pops
// again in the next cycle and holds the queue. An outcome that finds the queue
// empty and the engine free skips it. The stack top of every warp is in flops
// and the entries below it are in a RAM, refilled one cycle after a pop.
module aby_simt
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.unit ctx,
    aby_launch_if.sink launch,
    aby_branch_if.simt branch,
    aby_simt_if.simt sched,
    aby_redirect_if.simt redirect,
    aby_fault_if.src fault,
    aby_debug_if.simt dbg
);

  localparam int unsigned STACK_DEPTH = 16;
  localparam int unsigned STACK_W = $clog2(STACK_DEPTH);
  localparam int unsigned DEPTH_W = STACK_W + 1;
  localparam int unsigned QUEUE_DEPTH = WARPS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RAM_DEPTH = WARPS * STACK_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam logic [31:0] INST_BYTES = 32'd4;

  typedef logic [DEPTH_W-1:0] depth_t;

  typedef struct packed {
    logic        divergent;
    logic [31:0] pc;
    mask_t       mask;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef struct packed {
    warp_t       warp;
    logic        epoch;
    alu_op_e     op;
    logic [31:0] pc;
    logic [31:0] target;
    mask_t       taken;
  } outcome_t;

  function automatic logic [4:0] lowest_lane(mask_t mask);
    logic [4:0] lane;
    lane = '0;
    for (int i = THREADS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        lane = 5'(i);
      end
    end
    return lane;
  endfunction

  // Per-warp state
  mask_t   [WARPS-1:0] active;
  mask_t   [WARPS-1:0] live;
  depth_t  [WARPS-1:0] depth;
  entry_t  [WARPS-1:0] top;
  logic    [WARPS-1:0] alive;
  logic    [WARPS-1:0] epoch;
  logic    [WARPS-1:0] bar_wait;
  logic    [WARPS-1:0] release_pending;

  // Beat gathering
  logic                gather_valid;
  warp_t               gather_warp;
  alu_op_e             gather_op;
  logic    [     31:0] gather_pc;
  logic    [     31:0] gather_target;
  mask_t               gather_taken;

  aby_simt_gather u_gather (
      .clk       (clk),
      .rst_n     (rst_n),
      .branch    (branch),
      .out_valid (gather_valid),
      .out_warp  (gather_warp),
      .out_op    (gather_op),
      .out_pc    (gather_pc),
      .out_target(gather_target),
      .out_taken (gather_taken)
  );

  // Outcome queue
  outcome_t [QUEUE_DEPTH-1:0] queue;
  logic     [    QUEUE_W-1:0] queue_head;
  logic     [    QUEUE_W-1:0] queue_tail;
  logic     [      QUEUE_W:0] queue_count;
  logic                       queue_pop;
  logic                       queue_push;
  logic                       bypass;
  outcome_t                   arriving;
  outcome_t                   head;

  assign arriving = '{
          warp: gather_warp,
          epoch: epoch[gather_warp],
          op: gather_op,
          pc: gather_pc,
          target: gather_target,
          taken: gather_taken
      };
  assign queue_push = gather_valid && !bypass;
  assign head = bypass ? arriving : queue[queue_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue_tail <= (32'(queue_tail) == QUEUE_DEPTH - 1) ? '0 : queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= (32'(queue_head) == QUEUE_DEPTH - 1) ? '0 : queue_head + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= arriving;
    end
  end

  // Stack body RAM
  logic                    ram_en;
  logic                    ram_we;
  logic   [RAM_ADDR_W-1:0] ram_addr;
  entry_t                  ram_wdata;
  entry_t                  ram_rdata;
  logic                    refill_valid;
  warp_t                   refill_warp;

  aby_sram_1p #(
      .WIDTH(ENTRY_W),
      .DEPTH(RAM_DEPTH)
  ) u_stack_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Engine input
  logic           cascade_valid;
  warp_t          cascade_warp;
  logic    [31:0] cascade_pc;
  logic           release_go;
  logic           engine_go;
  logic           engine_take;
  warp_t          warp;
  alu_op_e        op;
  logic    [31:0] op_pc;
  logic    [31:0] fall_pc;
  mask_t          cur_active;
  mask_t          cur_live;
  depth_t         cur_depth;
  entry_t         cur_top;
  cta_t           cur_cta;

  assign release_go = |release_pending;
  assign bypass = gather_valid && (queue_count == '0) && !release_go && !cascade_valid;
  assign engine_go = !release_go && (cascade_valid || queue_count != '0 || gather_valid);
  assign queue_pop = engine_go && !cascade_valid && !bypass;
  assign warp = cascade_valid ? cascade_warp : head.warp;
  assign op = cascade_valid ? ALU_SYNC : head.op;
  assign op_pc = cascade_valid ? cascade_pc : head.pc;
  assign fall_pc = op_pc + INST_BYTES;
  assign cur_active = active[warp];
  assign cur_live = live[warp];
  assign cur_depth = depth[warp];
  assign cur_top = (refill_valid && refill_warp == warp) ? ram_rdata : top[warp];
  assign cur_cta = ctx.warp_cta[warp];

  // Outcomes of a killed warp, or of a warp slot launched again since, are dropped
  assign engine_take = engine_go && alive[warp] && !ctx.warp_killed[warp]
                     && (cascade_valid || head.epoch == epoch[warp]);

  // Resolution
  logic          do_redirect;
  logic          do_resolve;
  logic   [31:0] next_pc;
  logic          set_active;
  mask_t         next_active;
  logic          set_live;
  mask_t         next_live;
  logic          do_push;
  entry_t        push_entry;
  logic          do_pop;
  logic          do_cascade;
  logic          do_end;
  logic          do_arrive;
  logic          do_fault;
  logic          do_misaligned;
  mask_t         fault_lanes;
  mask_t         pop_live;
  mask_t         taken;
  mask_t         popped;
  logic          want_pop;
  logic          target_misaligned;

  assign taken = head.taken & cur_active;
  assign popped = cur_top.mask & pop_live;
  assign target_misaligned = head.target[1:0] != '0;

  always_comb begin
    do_redirect = 1'b0;
    do_resolve = 1'b0;
    next_pc = fall_pc;
    set_active = 1'b0;
    next_active = cur_active;
    set_live = 1'b0;
    next_live = cur_live;
    do_push = 1'b0;
    push_entry = '{divergent: 1'b1, pc: fall_pc, mask: '0};
    want_pop = 1'b0;
    pop_live = cur_live;
    do_end = 1'b0;
    do_arrive = 1'b0;
    do_misaligned = 1'b0;
    fault_lanes = cur_active;

    unique case (op)
      ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU: begin
        do_redirect = 1'b1;
        do_resolve  = 1'b1;
        if (target_misaligned && taken != '0) begin
          do_misaligned = 1'b1;
          fault_lanes   = taken;
        end
        if (taken == cur_active) begin
          next_pc = head.target;
        end else if (taken != '0) begin
          do_push = 1'b1;
          set_active = 1'b1;
          if (head.target > op_pc) begin
            push_entry = '{divergent: 1'b1, pc: fall_pc, mask: cur_active & ~taken};
            next_active = taken;
            next_pc = head.target;
          end else begin
            push_entry  = '{divergent: 1'b1, pc: head.target, mask: taken};
            next_active = cur_active & ~taken;
          end
        end
      end

      ALU_JAL: begin
        do_redirect = 1'b1;
        do_resolve = 1'b1;
        do_misaligned = target_misaligned;
        next_pc = head.target;
      end

      // Only the group of the lowest active lane takes a JALR, and its lanes
      // share the target. The pushed lanes are checked when they run it again.
      ALU_JALR: begin
        do_redirect = 1'b1;
        do_resolve  = 1'b1;
        if (target_misaligned && taken != '0) begin
          do_misaligned = 1'b1;
          fault_lanes   = taken;
        end
        next_pc = head.target;
        if (taken != cur_active) begin
          do_push = 1'b1;
          set_active = 1'b1;
          push_entry = '{divergent: 1'b1, pc: op_pc, mask: cur_active & ~taken};
          next_active = taken;
        end
      end

      ALU_SSY: begin
        do_redirect = 1'b1;
        do_resolve = 1'b1;
        do_push = 1'b1;
        push_entry = '{divergent: 1'b0, pc: head.target, mask: cur_active};
      end

      ALU_PRED: begin
        if (taken != '0) begin
          do_redirect = 1'b1;
          do_resolve  = 1'b1;
          set_active  = 1'b1;
          next_active = taken;
        end else begin
          want_pop = 1'b1;
        end
      end

      ALU_EXIT: begin
        set_live  = 1'b1;
        next_live = cur_live & ~cur_active;
        pop_live  = next_live;
        if (next_live == '0) begin
          do_end = 1'b1;
        end else begin
          want_pop = 1'b1;
        end
      end

      ALU_BAR: begin
        do_redirect = 1'b1;
        do_arrive   = 1'b1;
      end

      ALU_SYNC: begin
        want_pop = 1'b1;
      end

      default: begin
        do_redirect = 1'b1;
        do_resolve  = 1'b1;
      end
    endcase

    // Pop, or continue at the SYNC when the stack is empty
    do_pop = 1'b0;
    do_cascade = 1'b0;
    if (want_pop) begin
      if (cur_depth == '0) begin
        do_redirect = 1'b1;
        do_resolve  = 1'b1;
        set_active  = 1'b1;
        next_active = pop_live;
      end else begin
        do_pop = 1'b1;
        if (popped == '0) begin
          do_cascade = 1'b1;
        end else begin
          do_redirect = 1'b1;
          do_resolve = 1'b1;
          set_active = 1'b1;
          next_active = popped;
          next_pc = cur_top.divergent ? cur_top.pc : cur_top.pc + INST_BYTES;
        end
      end
    end

    // A fault stops the warp with its masks and stack as they were
    do_fault = do_misaligned || (do_push && (cur_depth == depth_t'(STACK_DEPTH)));
    if (do_fault) begin
      do_push = 1'b0;
      do_redirect = 1'b0;
      do_resolve = 1'b0;
      set_active = 1'b0;
    end
  end

  // RAM access: a push saves the old top, a pop reads the next one
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {warp, STACK_W'(cur_depth - 1'b1)};
    ram_wdata = cur_top;
    if (engine_take && do_push && cur_depth != '0) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
    if (engine_take && do_pop && cur_depth > depth_t'(1)) begin
      ram_en   = 1'b1;
      ram_addr = {warp, STACK_W'(cur_depth - depth_t'(2))};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid <= 1'b0;
    end else begin
      refill_valid <= ram_en && !ram_we;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      refill_warp <= warp;
    end
  end

  // Cascade of empty entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cascade_valid <= 1'b0;
    end else if (engine_go) begin
      cascade_valid <= engine_take && do_cascade;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_go && do_cascade) begin
      cascade_warp <= warp;
      cascade_pc   <= op_pc;
    end
  end

  // Barriers
  logic             release_valid;
  cta_t             release_cta;
  logic [WARPS-1:0] release_match;
  logic [WARPS-1:0] kill_match;

  aby_simt_barrier u_barrier (
      .clk          (clk),
      .rst_n        (rst_n),
      .warps_per_cta(ctx.kparam.warps_per_cta),
      .launch_valid (launch.valid),
      .launch_cta   (launch.cta),
      .arrive_valid (engine_take && do_arrive),
      .arrive_cta   (cur_cta),
      .end_valid    (engine_take && do_end),
      .end_cta      (cur_cta),
      .kill_valid   (ctx.kill_valid),
      .kill_cta     (ctx.kill_cta),
      .release_valid(release_valid),
      .release_cta  (release_cta)
  );

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      release_match[w] = alive[w] && (ctx.warp_cta[w] == release_cta);
      kill_match[w] = ctx.warp_cta[w] == ctx.kill_cta;
    end
  end

  // Released warps resolve one a cycle, lowest first
  warp_t release_warp;

  always_comb begin
    release_warp = '0;
    for (int w = WARPS - 1; w >= 0; w--) begin
      if (release_pending[w]) begin
        release_warp = warp_t'(w);
      end
    end
  end

  // Warp state update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive <= '0;
      epoch <= '0;
      bar_wait <= '0;
      release_pending <= '0;
      depth <= '0;
    end else begin
      if (release_go) begin
        release_pending[release_warp] <= 1'b0;
      end

      if (engine_take) begin
        if (do_push) begin
          depth[warp] <= cur_depth + 1'b1;
        end
        if (do_pop) begin
          depth[warp] <= cur_depth - 1'b1;
        end
        if (do_end || do_fault) begin
          alive[warp] <= 1'b0;
        end
      end

      // The arriving warp waits even when it is the one that releases
      if (release_valid) begin
        for (int w = 0; w < WARPS; w++) begin
          if (release_match[w] && (bar_wait[w] || (do_arrive && warp_t'(w) == warp))) begin
            release_pending[w] <= 1'b1;
            bar_wait[w] <= 1'b0;
          end
        end
      end else if (engine_take && do_arrive) begin
        bar_wait[warp] <= 1'b1;
      end

      if (ctx.kill_valid) begin
        for (int w = 0; w < WARPS; w++) begin
          if (kill_match[w]) begin
            alive[w] <= 1'b0;
            bar_wait[w] <= 1'b0;
            release_pending[w] <= 1'b0;
          end
        end
      end

      if (launch.valid) begin
        alive[launch.warp] <= 1'b1;
        epoch[launch.warp] <= !epoch[launch.warp];
        bar_wait[launch.warp] <= 1'b0;
        release_pending[launch.warp] <= 1'b0;
        depth[launch.warp] <= '0;
      end
    end
  end

  // Masks and stack top
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      live   <= '0;
    end else begin
      if (engine_take && set_active) begin
        active[warp] <= next_active;
      end
      if (engine_take && set_live) begin
        live[warp] <= next_live;
      end
      if (launch.valid) begin
        active[launch.warp] <= launch.mask;
        live[launch.warp]   <= launch.mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refill_valid) begin
      top[refill_warp] <= ram_rdata;
    end
    if (engine_take && do_push) begin
      top[warp] <= push_entry;
    end
  end

  // Outputs to fetch and the scheduler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect.valid <= 1'b0;
      sched.resolve_valid <= 1'b0;
      sched.exit_valid <= 1'b0;
      fault.valid <= 1'b0;
    end else begin
      redirect.valid <= engine_take && do_redirect;
      sched.resolve_valid <= release_go || (engine_take && do_resolve);
      sched.exit_valid <= engine_take && do_end;
      fault.valid <= engine_take && do_fault;
    end
  end

  always_ff @(posedge clk) begin
    redirect.warp <= warp;
    redirect.pc <= next_pc;
    sched.resolve_warp <= release_go ? release_warp : warp;
    sched.exit_warp <= warp;
    fault.cause <= do_misaligned ? FAULT_MISALIGNED : FAULT_STACK;
    fault.pc <= op_pc;
    fault.lane <= lowest_lane(fault_lanes);
    fault.warp <= warp;
  end

  assign fault.warp_valid = 1'b1;
  assign sched.active_mask = active;
  assign sched.bar_wait = bar_wait;

  // Debug view of the selected warp, a cycle after the selection
  always_ff @(posedge clk) begin
    dbg.active <= '0;
    dbg.live   <= '0;
    if (32'(dbg.sel_warp) < WARPS) begin
      dbg.active <= active[dbg.sel_warp];
      dbg.live   <= live[dbg.sel_warp];
    end
  end

endmodule
