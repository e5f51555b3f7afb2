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

  // The RFC ports push on a credit given the cycle before, so their valid is
  // the push, and the load-store port pushes on its handshake
  logic [RFC_PORTS-1:0] credit_q;

  always_ff @(posedge clk) begin
    credit_q <= rst_n ? push_ready[RFC_PORTS-1:0] : '0;
  end

  always_comb begin
    for (int k = 0; k < RFC_PORTS; k++) begin
      assume (!push_valid[k] || credit_q[k]);
    end
  end

  assign push_fire = rst_n ? push_valid & {push_ready[2], {RFC_PORTS{1'b1}}} : '0;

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

  // Latest queued value of the tracked thread, in push order. A write with
  // the lane enabled sets it, and the first write of the row zeroes a disabled
  // lane, as the queue does. An RFC port's value is chosen at the push.
  logic row_written;
  logic shadow;
  logic shadow_next;

  always_comb begin
    logic earlier;
    earlier = row_written;
    shadow_next = shadow;
    for (int k = 0; k < PORTS; k++) begin
      if (push_fire[k] && push_track[k]) begin
        if (push_mask[k][track_lane]) begin
          shadow_next = push_value[k];
        end else if (!earlier) begin
          shadow_next = 1'b0;
        end
        earlier = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written <= 1'b0;
      shadow <= 1'b0;
    end else begin
      row_written <= row_written || (|(push_fire & push_track));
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

  // R2 holds a refused offer unchanged while it stays valid
  logic offer_held;
  issue_t offer_inst_q;
  logic [2:0] offer_hit_q;

  always_ff @(posedge clk) begin
    offer_held <= rst_n && offer_valid && !operand.ready[0];
    offer_inst_q <= offer_inst;
    offer_hit_q <= offer_hit;
  end

  always_comb begin
    if (rst_n && !first_cycle && offer_held && offer_valid) begin
      assume (offer_inst == offer_inst_q && offer_hit == offer_hit_q);
    end
  end

  // No register that a held offer missed is pushed while it waits, because
  // the scoreboard keeps its writers behind the read and the RFC has no copy
  // of it to write back. A push in the offer's first cycle is allowed.
  always_comb begin
    if (rst_n && !first_cycle && offer_held && offer_valid) begin
      for (int k = 0; k < PORTS; k++) begin
        for (int j = 0; j < SOURCES; j++) begin
          assume (!(push_valid[k] && push_warp[k] == offer_warp && offer_src_en[j]
                    && !offer_hit[j] && push_reg[k] == offer_src[j]));
        end
      end
    end
  end

  // Unit side
  assign exec_alu.ready = exec_ready[0];
  assign exec_fpu.ready = exec_ready[1];
  assign exec_div.ready = exec_ready[2];
  assign exec_lsu.ready = exec_ready[3];

  logic [UNITS-1:0] exec_valid;
  logic [UNITS-1:0] exec_fire;
  issue_t [UNITS-1:0] exec_inst;
  beat_t [UNITS-1:0] exec_beat;
  lane_data_t [UNITS-1:0][SOURCES-1:0] exec_operand;

  always_comb begin
    exec_valid = {exec_lsu.valid, exec_div.valid, exec_fpu.valid, exec_alu.valid};
    exec_fire = exec_valid & exec_ready;
    exec_inst = {exec_lsu.inst, exec_div.inst, exec_fpu.inst, exec_alu.inst};
    exec_beat = {exec_lsu.beat, exec_div.beat, exec_fpu.beat, exec_alu.beat};
    exec_operand[0] = {exec_alu.c, exec_alu.b, exec_alu.a};
    exec_operand[1] = {exec_fpu.c, exec_fpu.b, exec_fpu.a};
    exec_operand[2] = {exec_div.c, exec_div.b, exec_div.a};
    exec_operand[3] = {exec_lsu.c, exec_lsu.b, exec_lsu.a};
  end

  // Tracked reads that missed, from acceptance to the tracked beat's dispatch
  logic [UNITS-1:0] miss_done;
  logic [3:0] misses;
  logic [3:0] misses_next;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      miss_done[u] = exec_fire[u] && exec_inst[u].uop.pc[1] && exec_beat[u] == track_beat;
    end
  end

  assign misses_next = misses + 4'(accept && offer_inst.uop.pc[1]) - 4'($countones(miss_done));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misses <= '0;
    end else begin
      misses <= misses_next;
    end
  end

  // RFC rules: sources naming one register hit or miss together, and no
  // queued write changes the tracked value from the cycle after the
  // acceptance of a read that missed until the cycle its tracked beat is
  // dispatched, because the register's next writer dispatches after that
  // read. An RFC push in the acceptance cycle is searched as part of the
  // queue, and the load-store port never writes the row in that cycle.
  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < SOURCES; j++) begin
        for (int i = 0; i < j; i++) begin
          assume (!(offer_valid && offer_src_en[i] && offer_src_en[j]
                    && offer_src[i] == offer_src[j] && offer_hit[i] != offer_hit[j]));
        end
      end
      assume (misses == '0 || shadow_next == shadow);
      assume (!(accept && offer_inst.uop.pc[1] && push_valid[2] && push_track[2]));
    end
  end

  // Every dispatched read of the tracked thread returns the queued value
  // after a miss and the RFC's value after a hit
  logic [UNITS-1:0][SOURCES-1:0] offer_track;
  logic [UNITS-1:0][SOURCES-1:0] read_track;
  logic [UNITS-1:0][SOURCES-1:0] read_wrong;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int j = 0; j < SOURCES; j++) begin
        offer_track[u][j] = exec_valid[u] && exec_inst[u].warp == track_warp
                         && exec_beat[u] == track_beat && exec_inst[u].mask[track_thread];
        read_wrong[u][j] = exec_operand[u][j][track_lane][0]
                         != (exec_inst[u].uop.pc[1] ? shadow : exec_inst[u].uop.pc[2]);
      end
      offer_track[u][0] &= exec_inst[u].uop.rs1_en && exec_inst[u].uop.rs1 == reg_t'(track_reg);
      offer_track[u][1] &= exec_inst[u].uop.rs2_en && exec_inst[u].uop.rs2 == reg_t'(track_reg);
      offer_track[u][2] &= exec_inst[u].uop.rs3_en && exec_inst[u].uop.rs3 == reg_t'(track_reg);
      read_track[u] = offer_track[u] & {SOURCES{exec_fire[u]}};
    end
  end

  always_comb begin
    if (rst_n) begin
`ifndef ABY_FORMAL_MRF_FACTS
      mrf_read_latest: assert (!(|(read_track & read_wrong)));
`endif
    end
  end

// The control facts are proved on their own by the facts task and taken as
// assumptions by the other tasks. The prove task adds the data invariants,
// and the bounded task checks the coherence property alone.
`ifdef ABY_FORMAL_MRF_FACTS
`define ABY_MRF_FACT assert
`else
`define ABY_MRF_FACT assume
`ifndef ABY_FORMAL_MRF_BOUNDED
`define ABY_MRF_DATA_INVARIANTS
`endif
`endif

  // Invariants for the induction. The structural ones are asserted in
  // aby_mrf_wq_checker and aby_mrf_checker too, and those that name the
  // tracked thread or the harness's register numbers stay here.
  localparam int unsigned WQ_DEPTH = MRF_WQ_DEPTH;
  localparam int unsigned HOLDERS = aby_mrf_pkg::MRF_HOLDERS;
  localparam int unsigned NB_W = $clog2(MRF_BANKS);
  localparam int unsigned PHYS_PER_BANK = MRF_PHYS_BANKS / MRF_BANKS;

  typedef logic [MRF_ROW_W-1:0] row_t;
  typedef logic [NB_W-1:0] bank_t;

  row_t track_row;
  bank_t track_bank;
  reg_t track_rd;

  assign track_rd = reg_t'(track_reg);
  assign track_row = row_t'(track_warp) * row_t'(ROWS_PER_WARP)
                   + row_t'(track_reg >> NB_W) * row_t'(BEATS) + row_t'(track_beat);
  assign track_bank = bank_t'(track_warp) + bank_t'(track_reg);

  // Tracked cell of the banks
  logic [MRF_PHYS_BANKS-1:0][MRF_BANK_LANES-1:0] bank_cell;
  logic bank_value;

  for (genvar p = 0; p < MRF_PHYS_BANKS; p++) begin : g_cell_bank
    for (genvar l = 0; l < MRF_BANK_LANES; l++) begin : g_cell_lane
      assign bank_cell[p][l] = u_mrf.g_phys[p].u_bank.g_lane[l].u_sram.g_flops.mem[track_row][0];
    end
  end

  always_comb begin
    bank_value = 1'b0;
    for (int p = 0; p < MRF_PHYS_BANKS; p++) begin
      for (int l = 0; l < MRF_BANK_LANES; l++) begin
        if (p == int'(track_bank) * PHYS_PER_BANK + int'(track_lane) / MRF_BANK_LANES
            && l == int'(track_lane) % MRF_BANK_LANES) begin
          bank_value = bank_cell[p][l];
        end
      end
    end
  end

  // Write-queue view of the tracked thread
  logic [WQ_DEPTH-1:0] wq_valid;
  logic [WQ_DEPTH-1:0] wq_late;
  logic [WQ_DEPTH-1:0][WQ_DEPTH-1:0] wq_older;
  logic [RFC_PORTS-1:0] late_due;
  logic [RFC_PORTS-1:0][$clog2(WQ_DEPTH)-1:0] late_slot;
  logic [WQ_DEPTH-1:0] entry_track;
  logic [WQ_DEPTH-1:0] entry_lane;
  logic [WQ_DEPTH-1:0] entry_youngest;
  logic [WQ_DEPTH-1:0] entry_value;
  logic [WQ_DEPTH-1:0] entry_late_match;

  assign wq_valid = u_mrf.u_wq.entry_valid_q;
  assign wq_late = u_mrf.u_wq.entry_late_q;
  assign wq_older = u_mrf.u_wq.older_q;
  assign late_due = u_mrf.u_wq.late_due;
  assign late_slot = u_mrf.u_wq.late_slot;

  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      entry_track[e] = wq_valid[e] && u_mrf.u_wq.entry_warp_q[e] == track_warp
                     && u_mrf.u_wq.entry_rd_q[e] == track_rd
                     && u_mrf.u_wq.entry_beat_q[e] == track_beat;
      entry_lane[e] = entry_track[e] && u_mrf.u_wq.entry_enable_q[e][track_lane];
      entry_value[e] = u_mrf.u_wq.entry_data_q[e][track_lane][0];
      entry_late_match[e] = 1'b0;
      for (int k = 0; k < RFC_PORTS; k++) begin
        if (late_due[k] && int'(late_slot[k]) == e) begin
          entry_late_match[e] = 1'b1;
          entry_value[e] = late_value[k] && u_mrf.u_wq.late_mask[k][track_lane];
        end
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      entry_youngest[e] = entry_lane[e];
      for (int i = 0; i < WQ_DEPTH; i++) begin
        if (i != e && entry_lane[i] && !wq_older[i][e]) begin
          entry_youngest[e] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      wq_count_matches: `ABY_MRF_FACT (u_mrf.u_wq.count_q == ($clog2(WQ_DEPTH) + 1)'($countones(wq_valid)));
      wq_late_apart: `ABY_MRF_FACT (!(&late_due) || late_slot[0] != late_slot[1]);
      track_written_bit: `ABY_MRF_FACT (u_mrf.u_wq.written_q[track_warp][track_rd][track_beat]
                                 == row_written);
`ifdef ABY_MRF_DATA_INVARIANTS
      unwritten_is_zero: assert (row_written || !shadow);
`endif
`ifdef ABY_MRF_DATA_INVARIANTS
      bank_holds_shadow: assert (!row_written || (|entry_lane) || bank_value == shadow);
`endif
    end
  end

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_entry
    for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_other
      if (i != e) begin : g_pair
        always_comb begin
          if (rst_n) begin
            wq_age_total: `ABY_MRF_FACT (!(wq_valid[e] && wq_valid[i]) || wq_older[e][i] != wq_older[i][e]);
          end
        end
      end
      for (genvar c = 0; c < WQ_DEPTH; c++) begin : g_third
        if (i != e && c != e && c != i) begin : g_triple
          always_comb begin
            if (rst_n) begin
              wq_age_transitive: `ABY_MRF_FACT (!(wq_valid[e] && wq_valid[i] && wq_valid[c]
                                           && wq_older[e][i] && wq_older[i][c])
                                         || wq_older[e][c]);
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        wq_late_is_last_push: `ABY_MRF_FACT (wq_late[e] == entry_late_match[e]);
        wq_entry_bank: `ABY_MRF_FACT (!wq_valid[e] || u_mrf.u_wq.entry_bank_q[e]
                               == bank_t'(u_mrf.u_wq.entry_warp_q[e]) + bank_t'(u_mrf.u_wq.entry_rd_q[e]));
        entry_named: `ABY_MRF_FACT (!wq_valid[e] || u_mrf.u_wq.entry_rd_q[e] < reg_t'(REGS_USED));
        entry_written: `ABY_MRF_FACT (!entry_track[e] || row_written);
`ifdef ABY_MRF_DATA_INVARIANTS
        youngest_holds_shadow: assert (!entry_youngest[e] || entry_value[e] == shadow);
`endif
      end
    end
  end

  for (genvar k = 0; k < RFC_PORTS; k++) begin : g_late
    always_comb begin
      if (rst_n) begin
        wq_late_held: `ABY_MRF_FACT (!late_due[k] || wq_valid[late_slot[k]]);
        late_track_matches: `ABY_MRF_FACT (late_track[k] == (late_due[k] && entry_track[late_slot[k]]));
      end
    end
  end

  // Holder view of the tracked thread
  logic [HOLDERS-1:0] hold_valid;
  logic [HOLDERS-1:0] hold_miss;
  logic [HOLDERS-1:0] hold_before;
  logic [HOLDERS-1:0][SOURCES-1:0] hold_track;
  logic [HOLDERS-1:0][SOURCES-1:0] ret_track;
  logic [HOLDERS-1:0][SOURCES-1:0] ret_value;
  logic [HOLDERS-1:0][SOURCES-1:0] hold_value;
  logic [HOLDERS-1:0][SOURCES-1:0] hold_pend_track;
  logic [3:0] miss_count;

  assign hold_valid = u_mrf.hold_valid;

  always_comb begin
    miss_count = '0;
    for (int h = 0; h < HOLDERS; h++) begin
      hold_miss[h] = u_mrf.hold_inst[h].uop.pc[1];
      hold_before[h] = hold_valid[h] && u_mrf.hold_beat[h] <= track_beat;
      if (hold_before[h] && hold_miss[h]) begin
        miss_count = miss_count + 1'b1;
      end
      for (int j = 0; j < SOURCES; j++) begin
        hold_track[h][j] = hold_before[h] && u_mrf.hold_inst[h].warp == track_warp
                         && u_mrf.hold_inst[h].mask[track_thread]
                         && u_mrf.hold_src[h][j] == track_rd;
        hold_value[h][j] = u_mrf.hold_data[h][j][track_thread][0];
        hold_pend_track[h][j] = u_mrf.hold_pend[h][j][track_beat];
        ret_track[h][j] = 1'b0;
        ret_value[h][j] = 1'b0;
        for (int b = 0; b < MRF_BANKS; b++) begin
          if (u_mrf.ret_valid[b] && int'(u_mrf.ret_holder[b]) == h
              && int'(u_mrf.ret_source[b]) == j && u_mrf.ret_beat[b] == track_beat) begin
            ret_track[h][j] = 1'b1;
            ret_value[h][j] = u_mrf.bank_rdata[b][track_lane][0];
          end
        end
      end
      hold_track[h][0] &= u_mrf.hold_inst[h].uop.rs1_en;
      hold_track[h][1] &= u_mrf.hold_inst[h].uop.rs2_en;
      hold_track[h][2] &= u_mrf.hold_inst[h].uop.rs3_en;
    end

    // A beat in a unit's dispatch flops has left its holder
    for (int u = 0; u < UNITS; u++) begin
      if (exec_valid[u] && exec_inst[u].uop.pc[1] && exec_beat[u] == track_beat) begin
        miss_count = miss_count + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      misses_counted: `ABY_MRF_FACT (misses == miss_count);
    end
  end

  for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
    for (genvar k = 0; k < HOLDERS; k++) begin : g_other
      if (k != h) begin : g_pair
        always_comb begin
          if (rst_n) begin
            holder_age_total: `ABY_MRF_FACT (!(hold_valid[h] && hold_valid[k])
                                      || u_mrf.older[h][k] != u_mrf.older[k][h]);
          end
        end
      end
    end

    if (h >= COLLECTORS) begin : g_direct
      always_comb begin
        if (rst_n) begin
          direct_reads_nothing: `ABY_MRF_FACT (u_mrf.hold_pend[h] == '0);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        reads_before_dispatch: `ABY_MRF_FACT (u_mrf.hold_pend[h] == '0
                                       || (hold_valid[h] && u_mrf.hold_beat[h] == '0));
      end
    end

    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      always_comb begin
        if (rst_n) begin
          holder_row: `ABY_MRF_FACT (!hold_valid[h]
                              || (u_mrf.hold_row[h][j] == row_t'(u_mrf.hold_inst[h].warp) * row_t'(ROWS_PER_WARP)
                                                          + row_t'(u_mrf.hold_src[h][j] >> NB_W) * row_t'(BEATS)
                                  && u_mrf.hold_bank[h][j] == bank_t'(u_mrf.hold_inst[h].warp)
                                                             + bank_t'(u_mrf.hold_src[h][j])));
`ifdef ABY_MRF_DATA_INVARIANTS
          hit_holds_value: assert (!(hold_track[h][j] && !hold_miss[h])
                                   || (u_mrf.hold_pend[h][j] == '0 && !ret_track[h][j]
                                       && hold_value[h][j] == u_mrf.hold_inst[h].uop.pc[2]));
`endif
          miss_pending_written: `ABY_MRF_FACT (!(hold_track[h][j] && hold_miss[h] && hold_pend_track[h][j])
                                        || row_written);
`ifdef ABY_MRF_DATA_INVARIANTS
          miss_return_value: assert (!(hold_track[h][j] && hold_miss[h] && ret_track[h][j])
                                     || ret_value[h][j] == shadow);
`endif
`ifdef ABY_MRF_DATA_INVARIANTS
          miss_holds_value: assert (!(hold_track[h][j] && hold_miss[h] && !hold_pend_track[h][j]
                                      && !ret_track[h][j])
                                    || hold_value[h][j] == shadow);
`endif
        end
      end
    end
  end

  // The registered need of a waiting offer covers its need now, and a
  // dispatch register never holds a memory instruction
  always_comb begin
    if (rst_n) begin
      need_registered: `ABY_MRF_FACT (!(u_mrf.u_collect.known_q[0] && offer_valid
                                       && !u_mrf.u_collect.need_q[0]) || !u_mrf.u_collect.need[0]);
      offer_known: `ABY_MRF_FACT (u_mrf.u_collect.known_q[0] == offer_held);
      credit_model: `ABY_MRF_FACT (credit_q == u_mrf.u_wq.credit_used);
      credit_room_kept: `ABY_MRF_FACT (8'(u_mrf.u_wq.count_q) + 8'(u_mrf.u_wq.credit_used[0])
                                       + 8'(u_mrf.u_wq.credit_used[1]) + 8'(u_mrf.u_wq.credit[0])
                                       + 8'(u_mrf.u_wq.credit[1]) <= 8'(WQ_DEPTH));
      credit_in_order: `ABY_MRF_FACT ((!u_mrf.u_wq.credit[1] || u_mrf.u_wq.credit[0])
                                      && (!u_mrf.u_wq.credit_used[1] || u_mrf.u_wq.credit_used[0]));
    end
  end

  for (genvar h = COLLECTORS; h < HOLDERS; h++) begin : g_direct_unit
    always_comb begin
      if (rst_n) begin
        direct_no_memory: `ABY_MRF_FACT (!hold_valid[h] || u_mrf.hold_inst[h].uop.unit != UNIT_LSU);
      end
    end
  end

  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_return
    always_comb begin
      if (rst_n) begin
        return_to_holder: `ABY_MRF_FACT (!u_mrf.ret_valid[b]
                                  || (int'(u_mrf.ret_holder[b]) < COLLECTORS
                                      && hold_valid[u_mrf.ret_holder[b]]
                                      && int'(u_mrf.ret_source[b]) < SOURCES
                                      && u_mrf.hold_bank[u_mrf.ret_holder[b]][u_mrf.ret_source[b]]
                                         == bank_t'(b)
                                      && u_mrf.hold_beat[u_mrf.ret_holder[b]] == '0
                                      && !u_mrf.hold_pend[u_mrf.ret_holder[b]][u_mrf.ret_source[b]][u_mrf.ret_beat[b]]));
      end
    end
  end

`ifdef ABY_MRF_DATA_INVARIANTS
  // Operands waiting in the dispatch flops
  always_comb begin
    if (rst_n) begin
      exec_holds_value: assert (!(|(offer_track & read_wrong)));
    end
  end
`endif

`ifdef ABY_FORMAL_MRF_COVER
  // Deep states the environment reaches
  logic track_miss_read;
  logic blocked_seen;

  always_comb begin
    track_miss_read = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      if ((|read_track[u]) && exec_inst[u].uop.pc[1] && shadow) begin
        track_miss_read = 1'b1;
      end
    end
  end

  // A tracked read that waited for a queued write of its row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_seen <= 1'b0;
    end else if ((|(hold_track & hold_pend_track)) && (|entry_track)) begin
      blocked_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_one_free: cover (u_mrf.u_wq.count == ($clog2(WQ_DEPTH) + 1)'(WQ_DEPTH - 1));
      one_free_while_reading: cover (u_mrf.u_wq.count == ($clog2(WQ_DEPTH) + 1)'(WQ_DEPTH - 1)
                                     && misses != '0);
      read_of_written_value: cover (track_miss_read);
      read_after_blocked: cover (track_miss_read && blocked_seen);
    end
  end
`endif

endmodule
