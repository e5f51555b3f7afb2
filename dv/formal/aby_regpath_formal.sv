// Register coherence of aby_rfc, aby_mrf and its write queue at their ports.
// We follow one thread of one warp register, both chosen by the solver, keep
// a shadow of its latest write from the write-back and load ports and check
// every dispatched operand that reads it. The scheduler, the units and the
// load-store unit are free inputs held to the interface rules.
module aby_regpath_formal
  import aby_pkg::*;
#(
    parameter int unsigned VALUE_W = 1,
    parameter int unsigned REG_SEL_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Choices fixed for a run
    input warp_t                    track_warp,
    input logic  [REG_SEL_W-1:0]    track_reg,
    input logic  [$clog2(THREADS)-1:0] track_thread,
    input logic                     bypass,

    // Scheduler side
    input logic        issue_valid,
    input warp_t       issue_warp,
    input mask_t       issue_mask,
    input unit_e       issue_unit,
    input logic  [2:0] issue_src_en,
    input logic  [2:0][REG_SEL_W-1:0] issue_src,
    input logic        issue_rd_en,
    input logic  [REG_SEL_W-1:0] issue_rd,
    input logic        issue_fma_acc,
    input logic        issue_dead,
    input logic        issue_global,
    input logic        assign_req,
    input warp_t       assign_warp,
    input rfc_slot_t   assign_slot,
    input logic        flush_req,
    input warp_t       flush_warp,

    // Units
    input logic       [3:0]                          exec_ready,
    input logic       [3:0]                          wb_valid,
    input warp_t      [3:0]                          wb_warp,
    input logic       [3:0][REG_SEL_W-1:0]           wb_rd,
    input logic       [3:0]                          wb_rd_en,
    input logic       [3:0]                          wb_wr_en,
    input logic       [3:0]                          wb_fma_acc,
    input logic                                      wb_lsu_global,
    input beat_t      [3:0]                          wb_beat,
    input logic       [3:0]                          wb_last,
    input mask_t      [3:0]                          wb_mask,
    input logic       [3:0][LANES-1:0][VALUE_W-1:0] wb_value,
    input logic                                      load_valid,
    input warp_t                                     load_warp,
    input logic       [REG_SEL_W-1:0]                load_reg,
    input beat_t                                     load_beat,
    input lane_mask_t                                load_mask,
    input logic       [LANES-1:0][VALUE_W-1:0]       load_value
);

  localparam int unsigned UNITS = 4;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned REGS_USED = 1 << REG_SEL_W;
  localparam int unsigned ROWS_PER_WARP = REGS_USED / MRF_BANKS * BEATS;
  localparam int unsigned NB_W = $clog2(MRF_BANKS);
  localparam int unsigned THREAD_W = $clog2(THREADS);
  localparam int unsigned LANE_W = $clog2(LANES);

  typedef logic [MRF_ROW_W-1:0] row_t;
  typedef logic [NB_W-1:0] bank_t;

  // Reset once, in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (first_cycle != rst_n);
  end

  // Tracked warp, register and thread and the bypass bit are free inputs held
  // for the run, because read_slang ignores the anyconst attribute
  warp_t track_warp_q;
  logic [REG_SEL_W-1:0] track_reg_q;
  logic [THREAD_W-1:0] track_thread_q;
  logic bypass_q;

  always_ff @(posedge clk) begin
    track_warp_q <= track_warp;
    track_reg_q <= track_reg;
    track_thread_q <= track_thread;
    bypass_q <= bypass;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (track_warp == track_warp_q && track_reg == track_reg_q
              && track_thread == track_thread_q && bypass == bypass_q);
    end
  end

  beat_t track_beat;
  logic [LANE_W-1:0] track_lane;
  bank_t track_bank;
  row_t track_row;

  assign track_beat = beat_t'(track_thread >> LANE_W);
  assign track_lane = track_thread[LANE_W-1:0];
  assign track_bank = bank_t'(track_warp) + bank_t'(track_reg);
  assign track_row = row_t'(32'(track_warp) * ROWS_PER_WARP + (32'(track_reg) / MRF_BANKS) * BEATS)
                   | row_t'(track_beat);

  // Design under proof
  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_issue_if issue ();
  aby_operand_if operand ();
  aby_slot_if slot ();
  aby_exec_if exec_alu ();
  aby_exec_if exec_fpu ();
  aby_exec_if exec_div ();
  aby_exec_if exec_lsu ();
  aby_wb_if wb_alu ();
  aby_wb_if wb_fpu ();
  aby_wb_if wb_div ();
  aby_wb_if wb_lsu ();
  aby_done_if done ();
  aby_mrfwr_if mrfwr_rfc0 ();
  aby_mrfwr_if mrfwr_rfc1 ();
  aby_mrfwr_if mrfwr_lsu ();
  aby_mrfwr_if mrfwr_ctrl ();
  aby_wq_if wq ();
  aby_count_if count ();
  aby_debug_if dbg ();

  aby_rfc u_rfc (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctx    (ctx.unit),
      .issue  (issue.dst),
      .operand(operand.src),
      .slot   (slot.rfc),
      .wb_alu (wb_alu.wb),
      .wb_fpu (wb_fpu.wb),
      .wb_div (wb_div.wb),
      .wb_lsu (wb_lsu.wb),
      .done   (done.wb),
      .mrfwr0 (mrfwr_rfc0.src),
      .mrfwr1 (mrfwr_rfc1.src),
      .count  (count.rfc)
  );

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
      .wr_rfc0 (mrfwr_rfc0.dst),
      .wr_rfc1 (mrfwr_rfc1.dst),
      .wr_lsu  (mrfwr_lsu.dst),
      .wr_ctrl (mrfwr_ctrl.dst),
      .wq      (wq.mrf),
      .count   (count.mrf),
      .dbg     (dbg.mrf)
  );

  // Kernel context: no launch, kill, halt or debug read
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
  assign ctx.rfc_bypass = bypass;
  assign ctx.active_limit = ACTIVE_LIMIT_W'(WARPS);
  assign ctx.halt_req = 1'b0;
  assign launch.valid = 1'b0;
  assign launch.warp = '0;
  assign launch.cta = '0;
  assign launch.pc = '0;
  assign launch.mask = '0;
  assign mrfwr_ctrl.valid = 1'b0;
  assign mrfwr_ctrl.warp = '0;
  assign mrfwr_ctrl.rd = '0;
  assign mrfwr_ctrl.beat = '0;
  assign mrfwr_ctrl.mask = '0;
  assign mrfwr_ctrl.data = '0;
  assign mrfwr_ctrl.seq = '0;
  assign dbg.sel_warp = '0;
  assign dbg.sel_reg = '0;
  assign dbg.sel_lane = '0;
  assign dbg.rd_req = 1'b0;

  // Unit ports
  lane_data_t [UNITS-1:0] wb_data;
  lane_data_t load_data;

  // Only the tracked thread's writes carry a free value, and every other
  // write carries zero. The register path never branches on data, so a read
  // that returns a wrong value in some trace returns a zero in place of a one
  // in the same trace with every other write set to zero.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < UNITS; p++) begin
        wb_data[p][l] = '0;
        if (wb_warp[p] == track_warp && wb_rd[p] == track_reg && wb_beat[p] == track_beat
            && l == int'(track_lane)) begin
          wb_data[p][l] = 32'(wb_value[p][l]);
        end
      end
      load_data[l] = '0;
      if (load_warp == track_warp && load_reg == track_reg && load_beat == track_beat
          && l == int'(track_lane)) begin
        load_data[l] = 32'(load_value[l]);
      end
    end
  end

  assign exec_alu.ready = exec_ready[0];
  assign exec_fpu.ready = exec_ready[1];
  assign exec_div.ready = exec_ready[2];
  assign exec_lsu.ready = exec_ready[3];

  always_comb begin
    {wb_lsu.valid, wb_div.valid, wb_fpu.valid, wb_alu.valid} = wb_valid;
    {wb_lsu.warp, wb_div.warp, wb_fpu.warp, wb_alu.warp} = wb_warp;
    {wb_lsu.rd, wb_div.rd, wb_fpu.rd, wb_alu.rd} = {
      reg_t'(wb_rd[3]), reg_t'(wb_rd[2]), reg_t'(wb_rd[1]), reg_t'(wb_rd[0])
    };
    {wb_lsu.rd_en, wb_div.rd_en, wb_fpu.rd_en, wb_alu.rd_en} = wb_rd_en;
    {wb_lsu.wr_en, wb_div.wr_en, wb_fpu.wr_en, wb_alu.wr_en} = wb_wr_en;
    {wb_lsu.fma_acc, wb_div.fma_acc, wb_fpu.fma_acc, wb_alu.fma_acc} = wb_fma_acc;
    {wb_lsu.beat, wb_div.beat, wb_fpu.beat, wb_alu.beat} = wb_beat;
    {wb_lsu.last, wb_div.last, wb_fpu.last, wb_alu.last} = wb_last;
    {wb_lsu.mask, wb_div.mask, wb_fpu.mask, wb_alu.mask} = wb_mask;
    {wb_lsu.data, wb_div.data, wb_fpu.data, wb_alu.data} = wb_data;
    {wb_lsu.seq, wb_div.seq, wb_fpu.seq, wb_alu.seq} = '0;
    {wb_lsu.pc, wb_div.pc, wb_fpu.pc, wb_alu.pc} = '0;
    {wb_lsu.rd_fp, wb_div.rd_fp, wb_fpu.rd_fp, wb_alu.rd_fp} = '0;
    {wb_div.global_load, wb_fpu.global_load, wb_alu.global_load} = '0;
    wb_lsu.global_load = wb_lsu_global;
    mrfwr_lsu.valid = load_valid;
    mrfwr_lsu.warp = load_warp;
    mrfwr_lsu.rd = load_reg;
    mrfwr_lsu.beat = load_beat;
    mrfwr_lsu.mask = load_mask;
    mrfwr_lsu.data = load_data;
    mrfwr_lsu.seq = '0;
  end

  logic [UNITS-1:0] wb_fire;
  logic [UNITS-1:0] exec_valid;
  logic [UNITS-1:0] exec_fire;
  issue_t [UNITS-1:0] exec_inst;
  beat_t [UNITS-1:0] exec_beat;
  lane_data_t [UNITS-1:0][SOURCES-1:0] exec_operand;
  logic load_fire;
  logic operand_fire;

  always_comb begin
    wb_fire = wb_valid & {wb_lsu.ready, wb_div.ready, wb_fpu.ready, wb_alu.ready};
    exec_valid = {exec_lsu.valid, exec_div.valid, exec_fpu.valid, exec_alu.valid};
    exec_fire = exec_valid & exec_ready;
    exec_inst = {exec_lsu.inst, exec_div.inst, exec_fpu.inst, exec_alu.inst};
    exec_beat = {exec_lsu.beat, exec_div.beat, exec_fpu.beat, exec_alu.beat};
    exec_operand[0] = {exec_alu.c, exec_alu.b, exec_alu.a};
    exec_operand[1] = {exec_fpu.c, exec_fpu.b, exec_fpu.a};
    exec_operand[2] = {exec_div.c, exec_div.b, exec_div.a};
    exec_operand[3] = {exec_lsu.c, exec_lsu.b, exec_lsu.a};
    load_fire = rst_n && load_valid && mrfwr_lsu.ready;
    operand_fire = operand.valid[0] && operand.ready[0];
  end

  // Scheduler model: slot owners, one flush at a time
  logic [RFC_SLOTS-1:0] held;
  warp_t [RFC_SLOTS-1:0] holder_warp;
  logic [WARPS-1:0] has_slot;
  rfc_slot_t [WARPS-1:0] slot_of;
  logic flushing;
  warp_t flushing_warp;
  logic assign_fire;
  logic flush_fire;

  always_comb begin
    has_slot = '0;
    slot_of = '0;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      if (held[s]) begin
        has_slot[holder_warp[s]] = 1'b1;
        slot_of[holder_warp[s]] = rfc_slot_t'(s);
      end
    end
    assign_fire = rst_n && assign_req;
    flush_fire = rst_n && flush_req;
    slot.assign_valid = assign_fire;
    slot.assign_slot = assign_slot;
    slot.assign_warp = assign_warp;
    slot.flush_valid = flush_fire;
    slot.flush_slot = slot_of[flush_warp];
    slot.flush_drop = 1'b0;
    slot.discard = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      flushing <= 1'b0;
    end else begin
      if (assign_fire) begin
        held[assign_slot] <= 1'b1;
        holder_warp[assign_slot] <= assign_warp;
      end
      if (flush_fire) begin
        flushing <= 1'b1;
        flushing_warp <= flush_warp;
      end
      if (slot.flush_done) begin
        flushing <= 1'b0;
        held[slot.flush_done_slot] <= 1'b0;
      end
    end
  end

  // Issued instruction. The register path never looks at the PC, so its low
  // bit carries the tracked thread's liveness at issue to the unit port.
  issue_t issue_inst;
  logic shadow_live;

  always_comb begin
    issue_inst = '0;
    issue_inst.warp = issue_warp;
    issue_inst.mask = issue_mask;
    issue_inst.uop.unit = issue_unit;
    issue_inst.uop.rs1 = issue_src[0];
    issue_inst.uop.rs2 = issue_src[1];
    issue_inst.uop.rs3 = issue_src[2];
    issue_inst.uop.rd = issue_rd;
    issue_inst.uop.rd_en = issue_rd_en;
    issue_inst.uop.fma_acc = issue_fma_acc;
    issue_inst.uop.is_mem = issue_unit == UNIT_LSU;
    issue_inst.uop.is_global_wr = issue_unit == UNIT_LSU && issue_rd_en && issue_global;
    issue_inst.uop.pc[0] = shadow_live;
    if (issue_dead) begin
      issue_inst.uop.dead = 1'b1;
      issue_inst.uop.dead_en = issue_src_en;
    end else begin
      {issue_inst.uop.rs3_en, issue_inst.uop.rs2_en, issue_inst.uop.rs1_en} = issue_src_en;
    end
    issue_inst.has_slot = has_slot[issue_warp];
    issue_inst.slot = slot_of[issue_warp];
  end

  assign issue.valid = issue_valid;
  assign issue.inst = issue_inst;

  wire issue_fire = rst_n && issue_valid && issue.ready[0];

  // Register uses of an instruction
  function automatic logic reads_reg(issue_t inst, reg_t register);
    return (inst.uop.rs1_en && inst.uop.rs1 == register)
        || (inst.uop.rs2_en && inst.uop.rs2 == register)
        || (inst.uop.rs3_en && inst.uop.rs3 == register);
  endfunction

  function automatic logic kills_reg(issue_t inst, reg_t register);
    return inst.uop.dead && ((inst.uop.dead_en[0] && inst.uop.rs1 == register)
                             || (inst.uop.dead_en[1] && inst.uop.rs2 == register)
                             || (inst.uop.dead_en[2] && inst.uop.rs3 == register));
  endfunction

  function automatic logic writes_reg(issue_t inst, reg_t register);
    return inst.uop.rd_en && inst.uop.rd == register;
  endfunction

  function automatic logic shape_ok(issue_t inst);
    return inst.mask != '0 && inst.uop.unit inside {UNIT_ALU, UNIT_FPU, UNIT_DIV, UNIT_LSU}
        && (!inst.uop.fma_acc || (inst.uop.unit == UNIT_FPU && inst.uop.rs3_en
                                  && inst.uop.rs3 == inst.uop.rd && inst.uop.rd_en))
        && (!inst.uop.dead || (inst.uop.unit == UNIT_ALU && !inst.uop.rd_en));
  endfunction

  // Tracked writer: the one instruction in flight that writes the tracked
  // register. Its results come beat by beat on its own port after the beat
  // was dispatched. A global load either does the same on the load-store port
  // or sends its data to the write queue and then completes without a write.
  logic writer_busy;
  unit_e writer_unit;
  mask_t writer_mask;
  logic writer_fma;
  logic writer_global;
  logic [1:0] writer_sent;
  logic [1:0] writer_written;
  logic writer_by_load;

  wire issue_track = issue_inst.warp == track_warp;
  wire issue_writer = issue_track && writes_reg(issue_inst, track_reg);

  logic [UNITS-1:0] exec_writer;
  logic [UNITS-1:0] wb_writer;
  logic load_writer;
  logic writer_done;

  always_comb begin
    writer_done = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      exec_writer[u] = exec_fire[u] && exec_inst[u].warp == track_warp
                     && writes_reg(exec_inst[u], track_reg);
      wb_writer[u] = wb_valid[u] && wb_warp[u] == track_warp && wb_rd[u] == track_reg
                   && (wb_wr_en[u] || wb_rd_en[u]);
      if (wb_writer[u] && wb_fire[u] && wb_last[u]) begin
        writer_done = 1'b1;
      end
    end
    load_writer = load_valid && load_warp == track_warp && load_reg == track_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_busy <= 1'b0;
      writer_sent <= '0;
      writer_written <= '0;
      writer_by_load <= 1'b0;
    end else begin
      if (issue_fire && issue_writer) begin
        writer_busy <= 1'b1;
        writer_unit <= issue_inst.uop.unit;
        writer_mask <= issue_inst.mask;
        writer_fma <= issue_inst.uop.fma_acc;
        writer_global <= issue_inst.uop.is_global_wr;
        writer_sent <= '0;
        writer_written <= '0;
        writer_by_load <= 1'b0;
      end else begin
        if (|exec_writer) begin
          writer_sent <= writer_sent + 1'b1;
        end
        if ((|(wb_writer & wb_fire & wb_wr_en)) || (load_fire && load_writer)) begin
          writer_written <= writer_written + 1'b1;
        end
        if (load_fire && load_writer) begin
          writer_by_load <= 1'b1;
        end
        if (writer_done) begin
          writer_busy <= 1'b0;
        end
      end
    end
  end

  // Shadow of the tracked thread's latest write. A DEAD hint that covers the
  // thread leaves it undefined from the hint's issue to the next write, which
  // matches the RFC's R-stage order because R is in issue order.
  logic [VALUE_W-1:0] shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      shadow_live <= 1'b1;
    end else begin
      if (issue_fire && issue_track && kills_reg(issue_inst, track_reg)
          && issue_inst.mask[track_thread]) begin
        shadow_live <= 1'b0;
      end
      for (int p = 0; p < UNITS; p++) begin
        if (wb_writer[p] && wb_fire[p] && wb_wr_en[p] && wb_beat[p] == track_beat
            && wb_mask[p][track_thread]) begin
          shadow <= wb_value[p][track_lane];
          shadow_live <= 1'b1;
        end
      end
      if (load_fire && load_writer && load_beat == track_beat && load_mask[track_lane]) begin
        shadow <= load_value[track_lane];
        shadow_live <= 1'b1;
      end
    end
  end

  // Scheduler and unit rules
  issue_t issue_inst_q;
  logic issue_held_q;
  logic [THREAD_W:0] writer_beat_threads;

  always_ff @(posedge clk) begin
    issue_inst_q <= issue_inst;
    issue_held_q <= rst_n && issue_valid && !issue.ready[0];
  end

  always_comb begin
    if (rst_n) begin
      // Issue holds its instruction until taken, and the scoreboard keeps
      // every use of the tracked register behind its writer
      assume (!issue_held_q || (issue_valid && issue_inst == issue_inst_q));
      if (issue_valid) begin
        assume (shape_ok(issue_inst));
        assume (!(flushing && issue_warp == flushing_warp));
        assume (!(issue_track && writer_busy && (reads_reg(issue_inst, track_reg)
                                                 || kills_reg(issue_inst, track_reg)
                                                 || writes_reg(issue_inst, track_reg))));
      end

      // A slot goes to a warp without one, and a warp is flushed or given a
      // slot only with its short-latency writer finished
      if (assign_req) begin
        assume (!bypass && !held[assign_slot] && !has_slot[assign_warp] && !flush_req);
        assume (!(flushing && flushing_warp == assign_warp));
        assume (!(assign_warp == track_warp && writer_busy && !writer_global));
        assume (!(issue_valid && issue_warp == assign_warp));
      end
      if (flush_req) begin
        assume (!flushing && has_slot[flush_warp]);
        assume (!(flush_warp == track_warp && writer_busy && !writer_global));
        assume (!(issue_valid && issue_warp == flush_warp));
      end

      // Every register lies in the warp's allocation, and the scoreboard
      // allows one writer of a register in flight
      for (int p = 0; p < UNITS; p++) begin
        for (int q = 0; q < p; q++) begin
          assume (!(wb_valid[p] && wb_valid[q] && wb_warp[p] == wb_warp[q] && wb_rd[p] == wb_rd[q]));
        end
      end

      // Global-load data on the load-store port is marked as such, and the
      // tracked register's writer marks it exactly when it is a held load
      assume (!wb_lsu_global || (wb_valid[3] && wb_wr_en[3]));
      if (wb_writer[3]) begin
        assume (wb_lsu_global == (writer_global && wb_wr_en[3]));
      end

      // Only the writer writes the tracked register, beat by beat after the
      // beat was dispatched, with its own mask
      for (int p = 0; p < UNITS; p++) begin
        if (wb_writer[p]) begin
          assume (writer_busy && int'(writer_unit) == p && wb_beat[p] == beat_t'(writer_written));
          assume (wb_fma_acc[p] == writer_fma && wb_mask[p] == writer_mask);
          if (writer_by_load) begin
            assume (!wb_wr_en[p] && wb_last[p] && 32'(writer_written) == BEATS);
          end else begin
            assume (wb_wr_en[p] && 32'(writer_sent) > 32'(writer_written));
            assume (wb_last[p] == (32'(writer_written) == BEATS - 1));
          end
        end
        for (int q = 0; q < p; q++) begin
          assume (!(wb_writer[p] && wb_writer[q]));
        end
        assume (!(wb_writer[p] && load_writer));
      end
      if (load_writer) begin
        assume (writer_busy && writer_global && load_beat == beat_t'(writer_written));
        assume (writer_written == '0 || writer_by_load);
        assume (32'(writer_sent) > 32'(writer_written));
        assume (load_mask == beat_mask_slice(writer_mask, load_beat));
      end
    end
  end

  // Every dispatched read of the tracked thread returns the shadow
  logic [UNITS-1:0][SOURCES-1:0] read_track;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int j = 0; j < SOURCES; j++) begin
        read_track[u][j] = exec_fire[u] && exec_inst[u].warp == track_warp
                         && exec_inst[u].uop.pc[0] && exec_beat[u] == track_beat
                         && exec_inst[u].mask[track_thread];
      end
      read_track[u][0] &= exec_inst[u].uop.rs1_en && exec_inst[u].uop.rs1 == track_reg;
      read_track[u][1] &= exec_inst[u].uop.rs2_en && exec_inst[u].uop.rs2 == track_reg;
      read_track[u][2] &= exec_inst[u].uop.rs3_en && exec_inst[u].uop.rs3 == track_reg;
    end
  end

`ifndef REACH
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      always_comb begin
        if (rst_n) begin
          read_returns_latest: assert (!read_track[u][j]
                                       || exec_operand[u][j][track_lane][VALUE_W-1:0] == shadow);
        end
      end
    end
  end
`endif

  // Reachability of the cases the proof is for, run in the reach tasks. The
  // deepest write-queue state is a full queue, one whose held entries and
  // credits leave no place to offer (no credit on RFC port 0 and the
  // load-store port refused). The deepest flush is a walk that writes back
  // every entry of the slot and meets a full queue on the way. Its last
  // pushes leave the RFC's registers after the walk ends.
  localparam int unsigned WALK_PUSHES = RFC_ENTRIES * BEATS;
  localparam int unsigned FLUSH_COUNT_W = $clog2(WALK_PUSHES + 1);

  logic queue_full;
  logic [1:0] settle;
  logic walk_ended;
  logic walk_deep;
  logic [1:0] flush_pushes;
  logic [FLUSH_COUNT_W-1:0] walk_writes;
  logic walk_met_full;
  logic wrote_partial;
  logic wrote_load;
  logic flushed;
  logic flushed_deep;
  logic queued_at_full;
  logic killed;

  always_comb begin
    queue_full = settle == 2'd2 && !mrfwr_rfc0.ready && !mrfwr_lsu.ready;
    flush_pushes[0] = mrfwr_rfc0.valid && mrfwr_rfc0.cause == MRFWR_FLUSH && mrfwr_rfc0.warp == track_warp;
    flush_pushes[1] = mrfwr_rfc1.valid && mrfwr_rfc1.cause == MRFWR_FLUSH && mrfwr_rfc1.warp == track_warp;
    walk_deep = walk_ended && 32'(walk_writes) == WALK_PUSHES && walk_met_full;
  end

  // The first credits are given a cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (settle != 2'd2) begin
      settle <= settle + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_writes <= '0;
      walk_met_full <= 1'b0;
      walk_ended <= 1'b0;
      wrote_partial <= 1'b0;
      wrote_load <= 1'b0;
      flushed <= 1'b0;
      flushed_deep <= 1'b0;
      queued_at_full <= 1'b0;
      killed <= 1'b0;
    end else begin
      // One walk of the tracked warp
      if (flush_fire) begin
        walk_writes <= '0;
        walk_met_full <= 1'b0;
        walk_ended <= 1'b0;
      end else begin
        if (32'(walk_writes) < WALK_PUSHES) begin
          walk_writes <= walk_writes + FLUSH_COUNT_W'(flush_pushes[0]) + FLUSH_COUNT_W'(flush_pushes[1]);
        end
        if (flushing && flushing_warp == track_warp) begin
          walk_met_full <= walk_met_full || queue_full;
        end
        if (slot.flush_done && flushing_warp == track_warp) begin
          walk_ended <= 1'b1;
        end
      end

      // Since the latest write
      if (slot.flush_done && flushing_warp == track_warp) begin
        flushed <= 1'b1;
      end
      if (walk_deep) begin
        flushed_deep <= 1'b1;
      end
      if (queue_full && wq.busy[track_warp]) begin
        queued_at_full <= 1'b1;
      end
      if (issue_fire && issue_track && kills_reg(issue_inst, track_reg)) begin
        killed <= 1'b1;
      end
      for (int p = 0; p < UNITS; p++) begin
        if (wb_writer[p] && wb_fire[p] && wb_wr_en[p]) begin
          wrote_partial <= !(&writer_mask);
          wrote_load <= 1'b0;
          flushed <= 1'b0;
          flushed_deep <= 1'b0;
          queued_at_full <= 1'b0;
        end
      end
      if (load_fire && load_writer) begin
        wrote_partial <= !(&writer_mask);
        wrote_load <= 1'b1;
        flushed <= 1'b0;
        flushed_deep <= 1'b0;
        queued_at_full <= 1'b0;
      end
    end
  end

  // Reach points, in the order of the reach tasks
  localparam int unsigned REACH_POINTS = 10;

  logic any_read;
  logic [REACH_POINTS-1:0] reach;

  always_comb begin
    any_read = |read_track;
    reach[0] = queue_full;
    reach[1] = walk_deep;
    reach[2] = any_read && shadow != '0 && !wrote_load;
    reach[3] = any_read && shadow != '0 && wrote_partial;
    reach[4] = any_read && shadow != '0 && flushed;
    reach[5] = any_read && shadow != '0 && flushed_deep;
    reach[6] = any_read && shadow != '0 && queued_at_full;
    reach[7] = any_read && shadow != '0 && wrote_load;
    reach[8] = any_read && shadow != '0 && killed;
    reach[9] = any_read && shadow != '0 && bypass;
  end

`ifdef GUIDE
  // A narrower environment for the guided tasks. Every trace under these
  // extra assumptions is also a trace of the full environment, so a guided
  // failure or reach point is real, while a guided pass covers less.
  always_comb begin
    if (rst_n) begin
      assume (track_warp == '0 && track_reg == REG_SEL_W'(1) && track_thread == '0 && !bypass);
      assume (!issue_dead && !issue_fma_acc && exec_ready == '1);
    end
  end
`endif

`ifdef REACH
  // A reach task asserts that its point is never met, so a bounded run that
  // fails gives the shortest trace to it. The smtbmc cover mode took minutes
  // a step from step 9 on.
  always_comb begin
    if (rst_n) begin
      unreached: assert (!reach[`REACH]);
    end
  end
`endif

endmodule
