// MRF half of register coherence: aby_mrf and its write queue on their own
module aby_mrfpath_formal
  import aby_pkg::*;
#(
    parameter int unsigned REG_SEL_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Choices fixed for a run
    input warp_t                       track_warp,
    input logic  [REG_SEL_W-1:0]       track_reg,
    input logic  [$clog2(THREADS)-1:0] track_thread,

    // R2 side
    input logic                        offer_valid,
    input warp_t                       offer_warp,
    input mask_t                       offer_mask,
    input unit_e                       offer_unit,
    input logic  [2:0]                 offer_src_en,
    input logic  [2:0][REG_SEL_W-1:0]  offer_src,
    input logic  [2:0]                 offer_hit,
    input logic                        offer_value,

    // Write-queue ports: both RFC ports and the load-store port
    input logic  [2:0]                 push_valid,
    input warp_t [2:0]                 push_warp,
    input logic  [2:0][REG_SEL_W-1:0]  push_reg,
    input beat_t [2:0]                 push_beat,
    input lane_mask_t [2:0]            push_mask,
    input logic  [2:0]                 push_value,

    input logic  [3:0]                 exec_ready
);

  localparam int unsigned UNITS = 4;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned PORTS = 3;
  localparam int unsigned RFC_PORTS = 2;
  localparam int unsigned REGS_USED = 1 << REG_SEL_W;
  localparam int unsigned ROWS_PER_WARP = REGS_USED / MRF_BANKS * BEATS;
  localparam int unsigned THREAD_W = $clog2(THREADS);
  localparam int unsigned LANE_W = $clog2(LANES);

  // Reset once, in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (first_cycle != rst_n);
  end

  // Tracked warp, register and thread
  warp_t track_warp_q;
  logic [REG_SEL_W-1:0] track_reg_q;
  logic [THREAD_W-1:0] track_thread_q;

  always_ff @(posedge clk) begin
    track_warp_q <= track_warp;
    track_reg_q <= track_reg;
    track_thread_q <= track_thread;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (track_warp == track_warp_q && track_reg == track_reg_q
              && track_thread == track_thread_q);
    end
  end

  beat_t track_beat;
  logic [LANE_W-1:0] track_lane;

  assign track_beat = beat_t'(track_thread >> LANE_W);
  assign track_lane = track_thread[LANE_W-1:0];

  // Design under proof
  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_operand_if operand ();
  aby_exec_if exec_alu ();
  aby_exec_if exec_fpu ();
  aby_exec_if exec_div ();
  aby_exec_if exec_lsu ();
  aby_mrfwr_if wr_rfc0 ();
  aby_mrfwr_if wr_rfc1 ();
  aby_mrfwr_if wr_lsu ();
  aby_mrfwr_if wr_ctrl ();
  aby_wq_if wq ();
  aby_count_if count ();
  aby_debug_if dbg ();

  aby_mrf u_mrf (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.unit),
      .launch  (launch.sink),
      .operand (operand.dst),
      .exec_alu(exec_alu.src),
      .exec_fpu(exec_fpu.src),
      .exec_div(exec_div.src),
      .exec_lsu(exec_lsu.src),
      .wr_rfc0 (wr_rfc0.dst),
      .wr_rfc1 (wr_rfc1.dst),
      .wr_lsu  (wr_lsu.dst),
      .wr_ctrl (wr_ctrl.dst),
      .wq      (wq.mrf),
      .count   (count.mrf),
      .dbg     (dbg.mrf)
  );

  // Kernel context: no launch, control write or debug read
  always_comb begin
    ctx.kparam = '0;
    ctx.kparam.rows_per_warp = 7'(ROWS_PER_WARP);
  end

  assign ctx.kernel_start = 1'b0;
  assign ctx.kernel_active = 1'b1;
  assign ctx.warp_valid = '1;
  assign ctx.warp_cta = '0;
  assign ctx.warp_index = '0;
  assign ctx.cta_id = '0;
  assign ctx.cta_smem_base = '0;
  assign ctx.kill_valid = 1'b0;
  assign ctx.kill_cta = '0;
  assign ctx.warp_killed = '0;
  assign ctx.rfc_bypass = 1'b0;
  assign ctx.active_limit = ACTIVE_LIMIT_W'(WARPS);
  assign ctx.halt_req = 1'b0;
  assign launch.valid = 1'b0;
  assign launch.warp = '0;
  assign launch.cta = '0;
  assign launch.pc = '0;
  assign launch.mask = '0;
  assign wr_ctrl.valid = 1'b0;
  assign wr_ctrl.warp = '0;
  assign wr_ctrl.rd = '0;
  assign wr_ctrl.beat = '0;
  assign wr_ctrl.mask = '0;
  assign wr_ctrl.data = '0;
  assign wr_ctrl.seq = '0;
  assign dbg.sel_warp = '0;
  assign dbg.sel_reg = '0;
  assign dbg.sel_lane = '0;
  assign dbg.rd_req = 1'b0;

  // Pushes. Only a push of the tracked row carries a value, in the tracked
  // lane, and an RFC port's data follows its push by a cycle.
  logic [PORTS-1:0] push_ready;
  logic [PORTS-1:0] push_fire;
  logic [PORTS-1:0] push_track;
  logic [RFC_PORTS-1:0] late_track;
  logic [RFC_PORTS-1:0] late_value;
  lane_data_t [PORTS-1:0] push_data;

  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      push_track[k] = push_warp[k] == track_warp && push_reg[k] == track_reg
                    && push_beat[k] == track_beat;
      push_data[k] = '0;
    end
    for (int k = 0; k < RFC_PORTS; k++) begin
      push_data[k][track_lane] = 32'(late_track[k] && late_value[k]);
    end
    push_data[2][track_lane] = 32'(push_track[2] && push_value[2]);
  end

  assign push_ready = {wr_lsu.ready, wr_rfc1.ready, wr_rfc0.ready};
  assign push_fire = rst_n ? push_valid & push_ready : '0;

  always_ff @(posedge clk) begin
    for (int k = 0; k < RFC_PORTS; k++) begin
      late_track[k] <= push_fire[k] && push_track[k];
      late_value[k] <= push_value[k];
    end
  end

  always_comb begin
    {wr_lsu.valid, wr_rfc1.valid, wr_rfc0.valid} = push_valid;
    wr_rfc0.warp = push_warp[0];
    wr_rfc1.warp = push_warp[1];
    wr_lsu.warp = push_warp[2];
    wr_rfc0.rd = reg_t'(push_reg[0]);
    wr_rfc1.rd = reg_t'(push_reg[1]);
    wr_lsu.rd = reg_t'(push_reg[2]);
    wr_rfc0.beat = push_beat[0];
    wr_rfc1.beat = push_beat[1];
    wr_lsu.beat = push_beat[2];
    wr_rfc0.mask = push_mask[0];
    wr_rfc1.mask = push_mask[1];
    wr_lsu.mask = push_mask[2];
    wr_rfc0.data = push_data[0];
    wr_rfc1.data = push_data[1];
    wr_lsu.data = push_data[2];
    {wr_lsu.seq, wr_rfc1.seq, wr_rfc0.seq} = '0;
    wr_rfc0.cause = MRFWR_EVICT;
    wr_rfc1.cause = MRFWR_EVICT;
    wr_lsu.cause = MRFWR_LOAD;
  end

  // Latest queued value of the tracked thread, one cycle behind the pushes so
  // that the RFC ports' data is known. In push order, a write with the lane
  // enabled sets it, and the first write of the row zeroes a disabled lane.
  logic [PORTS-1:0] pushed_track;
  logic [PORTS-1:0] pushed_on;
  logic [PORTS-1:0] pushed_first;
  logic lsu_value_q;
  logic row_written;
  logic shadow;
  logic shadow_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_track <= '0;
      row_written <= 1'b0;
    end else begin
      pushed_track <= push_fire & push_track;
      if (|(push_fire & push_track)) begin
        row_written <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic earlier;
    earlier = row_written;
    for (int k = 0; k < PORTS; k++) begin
      pushed_on[k] <= push_mask[k][track_lane];
      pushed_first[k] <= !earlier;
      if (push_fire[k] && push_track[k]) begin
        earlier = 1'b1;
      end
    end
    lsu_value_q <= push_value[2];
  end

  always_comb begin
    shadow_next = shadow;
    for (int k = 0; k < PORTS; k++) begin
      if (pushed_track[k]) begin
        if (pushed_on[k]) begin
          shadow_next = (k < RFC_PORTS) ? late_value[k] : lsu_value_q;
        end else if (pushed_first[k]) begin
          shadow_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= 1'b0;
    end else begin
      shadow <= shadow_next;
    end
  end

  // Offered instruction. Bit 1 of the PC marks a read of the tracked thread
  // that missed in the RFC, and bit 2 carries its hit value otherwise, since
  // the MRF never looks at the PC.
  issue_t offer_inst;
  logic offer_reads;
  logic track_hit;

  always_comb begin
    offer_reads = 1'b0;
    for (int j = 0; j < SOURCES; j++) begin
      if (offer_src_en[j] && offer_src[j] == track_reg) begin
        offer_reads = 1'b1;
      end
    end
    offer_reads = offer_reads && offer_warp == track_warp && offer_mask[track_thread];
    offer_inst = '0;
    offer_inst.warp = offer_warp;
    offer_inst.mask = offer_mask;
    offer_inst.uop.unit = offer_unit;
    offer_inst.uop.rs1 = reg_t'(offer_src[0]);
    offer_inst.uop.rs2 = reg_t'(offer_src[1]);
    offer_inst.uop.rs3 = reg_t'(offer_src[2]);
    {offer_inst.uop.rs3_en, offer_inst.uop.rs2_en, offer_inst.uop.rs1_en} = offer_src_en;
    offer_inst.uop.pc[1] = offer_reads && !track_hit;
    offer_inst.uop.pc[2] = offer_value;
  end

  always_comb begin
    track_hit = 1'b0;
    for (int j = 0; j < SOURCES; j++) begin
      if (offer_src_en[j] && offer_src[j] == track_reg && offer_hit[j]) begin
        track_hit = 1'b1;
      end
    end
  end

  always_comb begin
    operand.valid = offer_valid;
    operand.inst = offer_inst;
    operand.hit = offer_hit;
    operand.data = '0;
    for (int j = 0; j < SOURCES; j++) begin
      if (offer_src_en[j] && offer_src[j] == track_reg && offer_warp == track_warp) begin
        operand.data[0][j][track_thread] = 32'(offer_value);
      end
    end
  end

  wire accept = rst_n && offer_valid && operand.ready[0];

  // Unit side
  assign exec_alu.ready = exec_ready[0];
  assign exec_fpu.ready = exec_ready[1];
  assign exec_div.ready = exec_ready[2];
  assign exec_lsu.ready = exec_ready[3];

  logic [UNITS-1:0] exec_fire;
  issue_t [UNITS-1:0] exec_inst;
  beat_t [UNITS-1:0] exec_beat;
  lane_data_t [UNITS-1:0][SOURCES-1:0] exec_operand;

  always_comb begin
    exec_fire = {exec_lsu.valid, exec_div.valid, exec_fpu.valid, exec_alu.valid} & exec_ready;
    exec_inst = {exec_lsu.inst, exec_div.inst, exec_fpu.inst, exec_alu.inst};
    exec_beat = {exec_lsu.beat, exec_div.beat, exec_fpu.beat, exec_alu.beat};
    exec_operand[0] = {exec_alu.c, exec_alu.b, exec_alu.a};
    exec_operand[1] = {exec_fpu.c, exec_fpu.b, exec_fpu.a};
    exec_operand[2] = {exec_div.c, exec_div.b, exec_div.a};
    exec_operand[3] = {exec_lsu.c, exec_lsu.b, exec_lsu.a};
  end

  // Tracked reads that missed, from acceptance to the tracked beat's dispatch
  logic [UNITS-1:0] miss_done;
  logic [2:0] misses;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      miss_done[u] = exec_fire[u] && exec_inst[u].uop.pc[1] && exec_beat[u] == track_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misses <= '0;
    end else begin
      misses <= misses + 3'(accept && offer_inst.uop.pc[1]) - 3'($countones(miss_done));
    end
  end

  // RFC rules: sources naming one register hit or miss together, and no
  // queued write changes the tracked value while a read that missed is in a
  // collector, because the register's next writer dispatches after it. The
  // shadow is a cycle behind, so this also covers the cycle of the acceptance.
  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < SOURCES; j++) begin
        for (int i = 0; i < j; i++) begin
          assume (!(offer_valid && offer_src_en[i] && offer_src_en[j]
                    && offer_src[i] == offer_src[j] && offer_hit[i] != offer_hit[j]));
        end
      end
      assume (misses == '0 || shadow_next == shadow);
    end
  end

  // Every dispatched read of the tracked thread returns the queued value
  // after a miss and the RFC's value after a hit
  logic [UNITS-1:0][SOURCES-1:0] read_track;
  logic [UNITS-1:0][SOURCES-1:0] read_wrong;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int j = 0; j < SOURCES; j++) begin
        read_track[u][j] = exec_fire[u] && exec_inst[u].warp == track_warp
                         && exec_beat[u] == track_beat && exec_inst[u].mask[track_thread];
        read_wrong[u][j] = exec_operand[u][j][track_lane][0]
                         != (exec_inst[u].uop.pc[1] ? shadow : exec_inst[u].uop.pc[2]);
      end
      read_track[u][0] &= exec_inst[u].uop.rs1_en && exec_inst[u].uop.rs1 == reg_t'(track_reg);
      read_track[u][1] &= exec_inst[u].uop.rs2_en && exec_inst[u].uop.rs2 == reg_t'(track_reg);
      read_track[u][2] &= exec_inst[u].uop.rs3_en && exec_inst[u].uop.rs3 == reg_t'(track_reg);
    end
  end

  always_comb begin
    if (rst_n) begin
      mrf_read_latest: assert (!(|(read_track & read_wrong)));
    end
  end

endmodule
