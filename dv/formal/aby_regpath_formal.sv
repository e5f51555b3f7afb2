// Register coherence of aby_rfc, aby_mrf and its write queue. We follow one
// symbolic thread of one symbolic warp register, keep a shadow of its latest
// write and check every dispatched operand that reads it. The scheduler,
// units and load-store unit are free inputs held to their interface rules.
module aby_regpath_formal
  import aby_pkg::*;
#(
    parameter int unsigned VALUE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Tracked warp, register and thread, fixed for a run
    input warp_t            track_warp,
    input reg_t             track_reg,
    input logic      [ 1:0] track_thread,
    input logic             bypass,

    // Scheduler side
    input logic             issue_valid,
    input warp_t            issue_warp,
    input mask_t            issue_mask,
    input unit_e            issue_unit,
    input logic       [2:0] issue_src_en,
    input reg_t       [2:0] issue_src,
    input logic             issue_rd_en,
    input reg_t             issue_rd,
    input logic             issue_fma_acc,
    input logic             issue_dead,
    input logic             issue_global,
    input logic             assign_req,
    input warp_t            assign_warp,
    input rfc_slot_t        assign_slot,
    input logic             flush_req,
    input warp_t            flush_warp,

    // Units
    input logic       [3:0] exec_ready,
    input logic       [3:0] wb_valid,
    input warp_t      [3:0] wb_warp,
    input reg_t       [3:0] wb_rd,
    input logic       [3:0] wb_rd_en,
    input logic       [3:0] wb_wr_en,
    input logic       [3:0] wb_fma_acc,
    input beat_t      [3:0] wb_beat,
    input logic       [3:0] wb_last,
    input mask_t      [3:0] wb_mask,
    input logic       [3:0][LANES-1:0][VALUE_W-1:0] wb_value,
    input logic             load_valid,
    input warp_t            load_warp,
    input reg_t             load_reg,
    input beat_t            load_beat,
    input lane_mask_t       load_mask,
    input logic       [LANES-1:0][VALUE_W-1:0] load_value
);

  localparam int unsigned REGS_USED = 8;
  localparam int unsigned ROWS_PER_WARP = REGS_USED / MRF_BANKS * BEATS;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PORT_LSU = 3;

  typedef logic [COUNT_W-1:0] count_t;

  issue_t issue_inst;
  lane_data_t [3:0] wb_data;
  lane_data_t load_data;
  logic [WARPS-1:0] has_slot;
  rfc_slot_t [WARPS-1:0] slot_of;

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

  // Kernel context: no launch, kill or debug read in this proof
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
  assign issue.valid = issue_valid;
  assign issue.inst = issue_inst;
  assign exec_alu.ready = exec_ready[0];
  assign exec_fpu.ready = exec_ready[1];
  assign exec_div.ready = exec_ready[2];
  assign exec_lsu.ready = exec_ready[3];

  always_comb begin
    wb_alu.valid = wb_valid[0];
    wb_alu.warp = wb_warp[0];
    wb_alu.rd = wb_rd[0];
    wb_alu.rd_en = wb_rd_en[0];
    wb_alu.wr_en = wb_wr_en[0];
    wb_alu.fma_acc = wb_fma_acc[0];
    wb_alu.beat = wb_beat[0];
    wb_alu.last = wb_last[0];
    wb_alu.mask = wb_mask[0];
    wb_alu.data = wb_data[0];
    wb_alu.seq = '0;
    wb_alu.pc = '0;
    wb_alu.rd_fp = 1'b0;
    wb_fpu.valid = wb_valid[1];
    wb_fpu.warp = wb_warp[1];
    wb_fpu.rd = wb_rd[1];
    wb_fpu.rd_en = wb_rd_en[1];
    wb_fpu.wr_en = wb_wr_en[1];
    wb_fpu.fma_acc = wb_fma_acc[1];
    wb_fpu.beat = wb_beat[1];
    wb_fpu.last = wb_last[1];
    wb_fpu.mask = wb_mask[1];
    wb_fpu.data = wb_data[1];
    wb_fpu.seq = '0;
    wb_fpu.pc = '0;
    wb_fpu.rd_fp = 1'b0;
    wb_div.valid = wb_valid[2];
    wb_div.warp = wb_warp[2];
    wb_div.rd = wb_rd[2];
    wb_div.rd_en = wb_rd_en[2];
    wb_div.wr_en = wb_wr_en[2];
    wb_div.fma_acc = wb_fma_acc[2];
    wb_div.beat = wb_beat[2];
    wb_div.last = wb_last[2];
    wb_div.mask = wb_mask[2];
    wb_div.data = wb_data[2];
    wb_div.seq = '0;
    wb_div.pc = '0;
    wb_div.rd_fp = 1'b0;
    wb_lsu.valid = wb_valid[3];
    wb_lsu.warp = wb_warp[3];
    wb_lsu.rd = wb_rd[3];
    wb_lsu.rd_en = wb_rd_en[3];
    wb_lsu.wr_en = wb_wr_en[3];
    wb_lsu.fma_acc = wb_fma_acc[3];
    wb_lsu.beat = wb_beat[3];
    wb_lsu.last = wb_last[3];
    wb_lsu.mask = wb_mask[3];
    wb_lsu.data = wb_data[3];
    wb_lsu.seq = '0;
    wb_lsu.pc = '0;
    wb_lsu.rd_fp = 1'b0;
    mrfwr_lsu.valid = load_valid;
    mrfwr_lsu.warp = load_warp;
    mrfwr_lsu.rd = load_reg;
    mrfwr_lsu.beat = load_beat;
    mrfwr_lsu.mask = load_mask;
    mrfwr_lsu.data = load_data;
    mrfwr_lsu.seq = '0;
  end

  logic [3:0] wb_ready;
  logic [3:0] wb_fire;
  logic [3:0] done_valid;
  warp_t [3:0] done_warp;
  reg_t [3:0] done_rd;
  logic [3:0] done_rd_en;

  assign wb_ready = {wb_lsu.ready, wb_div.ready, wb_fpu.ready, wb_alu.ready};
  assign wb_fire = wb_valid & wb_ready;
  assign done_valid = done.valid;
  assign done_warp = done.warp;
  assign done_rd = done.rd;
  assign done_rd_en = done.rd_en;

  // Reset once, at the start, and fixed choices
  logic first_cycle = 1'b1;
  warp_t track_warp_q;
  reg_t track_reg_q;
  logic [1:0] track_thread_q;
  logic bypass_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    track_warp_q <= track_warp;
    track_reg_q <= track_reg;
    track_thread_q <= track_thread;
    bypass_q <= bypass;
  end

  always_comb begin
    assume (first_cycle != rst_n);
    if (!first_cycle) begin
      assume (track_warp == track_warp_q);
      assume (track_reg == track_reg_q);
      assume (track_thread == track_thread_q);
      assume (bypass == bypass_q);
    end
    assume (32'(track_reg) < REGS_USED);
  end

  // Tracked thread position
  beat_t track_beat;
  logic [$clog2(LANES)-1:0] track_lane;

  assign track_beat = beat_t'(32'(track_thread) / LANES);
  assign track_lane = track_thread[$clog2(LANES)-1:0];

  // Scheduler model: slot ownership, one flush at a time
  logic [RFC_SLOTS-1:0] slot_taken;
  logic flushing;
  warp_t flushing_warp;
  logic flush_sent;
  logic assign_fire;
  logic flush_fire;

  assign assign_fire = rst_n && assign_req;
  assign flush_fire = rst_n && flush_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_slot <= '0;
      slot_taken <= '0;
      flushing <= 1'b0;
      flush_sent <= 1'b0;
      slot.assign_valid <= 1'b0;
      slot.flush_valid <= 1'b0;
    end else begin
      slot.assign_valid <= assign_fire;
      if (assign_fire) begin
        has_slot[assign_warp] <= 1'b1;
        slot_of[assign_warp] <= assign_slot;
        slot_taken[assign_slot] <= 1'b1;
        slot.assign_slot <= assign_slot;
        slot.assign_warp <= assign_warp;
      end
      if (flush_fire) begin
        flushing <= 1'b1;
        flushing_warp <= flush_warp;
        slot.flush_valid <= 1'b1;
        slot.flush_slot <= slot_of[flush_warp];
        slot.flush_drop <= 1'b0;
      end else if (slot.flush_valid && slot.flush_ready) begin
        slot.flush_valid <= 1'b0;
      end
      if (slot.flush_done) begin
        flushing <= 1'b0;
        has_slot[flushing_warp] <= 1'b0;
        slot_taken[slot.flush_done_slot] <= 1'b0;
      end
    end
  end

  // Values are carried and masked per lane, never computed on, and every bit
  // of a word is treated alike. The checks compare the low VALUE_W bits only,
  // which show any stale or misplaced read, and the rest drop out of the
  // model. The other instruction fields do not reach the register path's
  // decisions and are held at zero.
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
    // The register path ignores this bit, so it carries the global flag to R
    // and the holders for the harness
    issue_inst.uop.is_global_wr = issue_unit == UNIT_LSU && issue_rd_en && issue_global;
    if (issue_dead) begin
      issue_inst.uop.dead = 1'b1;
      issue_inst.uop.dead_en = issue_src_en;
    end else begin
      {issue_inst.uop.rs3_en, issue_inst.uop.rs2_en, issue_inst.uop.rs1_en} = issue_src_en;
    end
    issue_inst.has_slot = has_slot[issue_warp];
    issue_inst.slot = slot_of[issue_warp];
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < 4; p++) begin
        wb_data[p][l] = 32'(wb_value[p][l]);
      end
      load_data[l] = 32'(load_value[l]);
    end
  end

  // Tracked warp: short-latency work in flight and the writer of the tracked
  // register. A global load counts only as the tracked writer, because the
  // scheduler demotes a warp with global loads in flight.
  count_t short_count;
  count_t global_count;
  logic writer_busy;
  logic writer_dispatched;
  logic writer_global;
  logic writer_fma;
  unit_e writer_unit;
  mask_t writer_mask;
  beat_t writer_beat;
  logic writer_data_done;

  wire issue_fire = rst_n && issue_valid && issue.ready[0];
  wire issue_track = issue_inst.warp == track_warp;
  wire issue_load = issue_inst.uop.unit == UNIT_LSU && issue_inst.uop.rd_en;
  wire issue_is_global = issue_load && issue_global;
  wire issue_writes_track = issue_track && issue_inst.uop.rd_en && issue_inst.uop.rd == track_reg;

  logic [3:0] done_track;
  logic [3:0] done_global;
  logic [3:0] wb_track;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      done_track[p] = rst_n && done_valid[p] && done_warp[p] == track_warp;
      done_global[p] = p == PORT_LSU && wb_rd_en[p] && !wb_wr_en[p];
      wb_track[p] = wb_valid[p] && wb_wr_en[p] && wb_warp[p] == track_warp && wb_rd[p] == track_reg;
    end
  end

  logic [2:0] short_done;
  logic [2:0] global_done;

  always_comb begin
    short_done = '0;
    global_done = '0;
    for (int p = 0; p < 4; p++) begin
      if (done_track[p] && !done_global[p]) begin
        short_done = short_done + 1'b1;
      end
      if (done_track[p] && done_global[p]) begin
        global_done = global_done + 1'b1;
      end
    end
  end

  wire load_track = load_valid && load_warp == track_warp && load_reg == track_reg;
  wire load_fire = rst_n && load_valid && mrfwr_lsu.ready;

  // Dispatch of the tracked writer's last beat
  logic [3:0] exec_valid;
  logic [3:0] exec_fire;
  issue_t [3:0] exec_inst;
  beat_t [3:0] exec_beat;
  lane_data_t [3:0][2:0] exec_operand;

  always_comb begin
    exec_valid = {exec_lsu.valid, exec_div.valid, exec_fpu.valid, exec_alu.valid};
    exec_inst = {exec_lsu.inst, exec_div.inst, exec_fpu.inst, exec_alu.inst};
    exec_beat = {exec_lsu.beat, exec_div.beat, exec_fpu.beat, exec_alu.beat};
    exec_operand[0] = {exec_alu.c, exec_alu.b, exec_alu.a};
    exec_operand[1] = {exec_fpu.c, exec_fpu.b, exec_fpu.a};
    exec_operand[2] = {exec_div.c, exec_div.b, exec_div.a};
    exec_operand[3] = {exec_lsu.c, exec_lsu.b, exec_lsu.a};
    exec_fire = exec_valid & exec_ready;
  end

  logic writer_last_dispatch;

  always_comb begin
    writer_last_dispatch = 1'b0;
    for (int u = 0; u < 4; u++) begin
      if (exec_fire[u] && exec_inst[u].warp == track_warp && exec_inst[u].uop.rd_en
          && exec_inst[u].uop.rd == track_reg && int'(exec_beat[u]) == BEATS - 1) begin
        writer_last_dispatch = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_count <= '0;
      global_count <= '0;
      writer_busy <= 1'b0;
      writer_dispatched <= 1'b0;
      writer_data_done <= 1'b0;
      writer_beat <= '0;
      writer_global <= 1'b0;
      writer_fma <= 1'b0;
      writer_unit <= UNIT_ALU;
      writer_mask <= '0;
    end else begin
      short_count <= short_count + count_t'(issue_fire && issue_track && !issue_is_global)
                   - count_t'(short_done);
      global_count <= global_count + count_t'(issue_fire && issue_track && issue_is_global)
                    - count_t'(global_done);
      if (issue_fire && issue_writes_track) begin
        writer_busy <= 1'b1;
        writer_dispatched <= 1'b0;
        writer_global <= issue_is_global;
        writer_fma <= issue_inst.uop.fma_acc;
        writer_unit <= issue_inst.uop.unit;
        writer_mask <= issue_inst.mask;
        writer_beat <= '0;
        writer_data_done <= 1'b0;
      end else begin
        if (writer_last_dispatch) begin
          writer_dispatched <= 1'b1;
        end
        for (int p = 0; p < 4; p++) begin
          if (wb_fire[p] && wb_track[p]) begin
            writer_beat <= writer_beat + 1'b1;
          end
          if (done_track[p] && done_rd_en[p] && done_rd[p] == track_reg) begin
            writer_busy <= 1'b0;
          end
        end
        if (load_fire && load_track) begin
          writer_beat <= writer_beat + 1'b1;
          if (int'(load_beat) == BEATS - 1) begin
            writer_data_done <= 1'b1;
          end
        end
      end
    end
  end

  // Short work of the tracked warp not yet dispatched, which cannot complete
  count_t short_waiting;

  always_comb begin
    short_waiting = count_t'(u_rfc.r_valid[0] && u_rfc.r_inst[0].warp == track_warp
                             && !u_rfc.r_inst[0].uop.is_global_wr);
    for (int h = 0; h < COLLECTORS + ISSUE_W; h++) begin
      short_waiting = short_waiting + count_t'(u_mrf.hold_valid[h]
                                               && u_mrf.hold_inst[h].warp == track_warp
                                               && !u_mrf.hold_inst[h].uop.is_global_wr);
    end
  end

  // Shape of every instruction the scheduler may send
  function automatic logic shape_ok(issue_t inst);
    return inst.mask != '0 && inst.uop.unit inside {UNIT_ALU, UNIT_FPU, UNIT_LSU}
        && 32'(inst.uop.rs1) < REGS_USED && 32'(inst.uop.rs2) < REGS_USED
        && 32'(inst.uop.rs3) < REGS_USED && 32'(inst.uop.rd) < REGS_USED
        && (!inst.uop.fma_acc || (inst.uop.unit == UNIT_FPU && inst.uop.rs3_en
                                  && inst.uop.rs3 == inst.uop.rd))
        && (!inst.uop.is_global_wr || (inst.uop.unit == UNIT_LSU && inst.uop.rd_en))
        && (!inst.uop.dead || (inst.uop.unit == UNIT_ALU && !inst.uop.rd_en && !inst.uop.rs1_en
                               && !inst.uop.rs2_en && !inst.uop.rs3_en));
  endfunction

  // Scheduler rules: handshake, slot fields, scoreboard on the tracked
  // register, registers within the warp's allocation, nothing issued for a
  // warp under flush, flush and promotion only with no short work in flight
  issue_t issue_inst_q;
  logic issue_held_q;

  always_ff @(posedge clk) begin
    issue_inst_q <= issue_inst;
    issue_held_q <= rst_n && issue_valid && !issue.ready[0];
  end

  wire uses_track = issue_track && (
      (issue_inst.uop.rs1_en && issue_inst.uop.rs1 == track_reg)
      || (issue_inst.uop.rs2_en && issue_inst.uop.rs2 == track_reg)
      || (issue_inst.uop.rs3_en && issue_inst.uop.rs3 == track_reg)
      || (issue_inst.uop.dead && (
          (issue_inst.uop.dead_en[0] && issue_inst.uop.rs1 == track_reg)
          || (issue_inst.uop.dead_en[1] && issue_inst.uop.rs2 == track_reg)
          || (issue_inst.uop.dead_en[2] && issue_inst.uop.rs3 == track_reg)))
      || (issue_inst.uop.rd_en && issue_inst.uop.rd == track_reg));

  // Two warps with different bank offsets share the path, the tracked one and
  // its neighbour, and the divider port stays idle. This keeps the search
  // within reach while every structure is still shared by two warps.
  always_comb begin
    if (rst_n) begin
      assume (!issue_valid || issue_warp == track_warp || issue_warp == (track_warp ^ warp_t'(1)));
      assume (!wb_valid[2]);
      for (int p = 0; p < 4; p++) begin
        assume (!wb_valid[p] || 32'(wb_rd[p]) < REGS_USED);
      end
      assume (!load_valid || 32'(load_reg) < REGS_USED);
      assume (!load_valid || load_warp == track_warp || load_warp == (track_warp ^ warp_t'(1)));
      assume (!assign_req || assign_warp == track_warp || assign_warp == (track_warp ^ warp_t'(1)));
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!issue_held_q || (issue_valid && issue_inst == issue_inst_q));
      if (issue_valid) begin
        assume (shape_ok(issue_inst));
        assume (!uses_track || !writer_busy);
        assume (!(flushing && issue_inst.warp == flushing_warp));
      end
      if (assign_req) begin
        assume (!bypass && !slot_taken[assign_slot] && !has_slot[assign_warp]);
        assume (!slot.assign_valid && !(flushing && flushing_warp == assign_warp));
        assume (assign_warp != track_warp || (short_count == '0 && !issue_valid));
      end
      if (flush_req) begin
        assume (!flushing && has_slot[flush_warp] && !slot.assign_valid);
        assume (flush_warp != track_warp || (short_count == '0 && !issue_valid));
      end
    end
  end

  // Unit rules for the tracked warp: completions belong to issued work, and
  // the tracked register is written only by its writer, beat by beat, after
  // that writer was dispatched
  always_comb begin
    if (rst_n) begin
      assume (count_t'(short_done) + short_waiting <= short_count);
      assume (count_t'(global_done) <= global_count);
      for (int p = 0; p < 4; p++) begin
        if (wb_valid[p]) begin
          assume (!wb_wr_en[p] || wb_beat[p] != '0 || wb_last[p] == (BEATS == 1));
        end
        if (wb_valid[p] && wb_warp[p] == track_warp) begin
          assume (!(flushing && flushing_warp == track_warp && wb_wr_en[p]));
        end
        if (wb_track[p]) begin
          assume (writer_busy && writer_dispatched && !writer_global);
          assume (int'(writer_unit) == p);
          assume (wb_fma_acc[p] == writer_fma && wb_mask[p] == writer_mask);
          assume (wb_beat[p] == writer_beat && wb_last[p] == (int'(wb_beat[p]) == BEATS - 1));
          assume (wb_rd_en[p]);
        end
        if (done_track[p] && done_rd_en[p] && done_rd[p] == track_reg) begin
          assume (writer_busy && writer_dispatched);
          assume (writer_global == done_global[p]);
          assume (int'(writer_unit) == p && (writer_global || wb_track[p]));
          assume (!writer_global || writer_data_done);
        end
      end
      if (load_track) begin
        assume (writer_busy && writer_dispatched && writer_global && !writer_data_done);
        assume (load_beat == writer_beat);
        assume (load_mask == writer_mask[int'(load_beat)*LANES+:LANES]);
      end
      for (int p = 0; p < 4; p++) begin
        for (int q = 0; q < 4; q++) begin
          if (p != q) begin
            assume (!(wb_track[p] && wb_track[q]));
          end
        end
        assume (!(wb_track[p] && load_track));
      end
    end
  end

  // Shadow of the tracked thread's latest write. A DEAD hint that covers the
  // thread leaves its value undefined for every instruction that passes the R
  // stage after it, until the next write. The R stage is in issue order, so
  // this is the same as program order within the warp.
  logic [VALUE_W-1:0] shadow;
  logic shadow_live;
  logic dead_at_r;

  wire r_track = u_rfc.r_fire[0] && u_rfc.r_inst[0].warp == track_warp;

  always_comb begin
    dead_at_r = r_track && u_rfc.r_inst[0].uop.dead && u_rfc.r_inst[0].mask[track_thread]
              && ((u_rfc.r_inst[0].uop.dead_en[0] && u_rfc.r_inst[0].uop.rs1 == track_reg)
                  || (u_rfc.r_inst[0].uop.dead_en[1] && u_rfc.r_inst[0].uop.rs2 == track_reg)
                  || (u_rfc.r_inst[0].uop.dead_en[2] && u_rfc.r_inst[0].uop.rs3 == track_reg));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      shadow_live <= 1'b1;
    end else begin
      if (dead_at_r) begin
        shadow_live <= 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if (wb_fire[p] && wb_track[p] && wb_beat[p] == track_beat && wb_mask[p][track_thread]) begin
          shadow <= wb_value[p][track_lane];
          shadow_live <= 1'b1;
        end
      end
      if (load_fire && load_track && load_beat == track_beat && load_mask[track_lane]) begin
        shadow <= load_value[track_lane];
        shadow_live <= 1'b1;
      end
    end
  end

  // Liveness of the tracked thread as each holder's instruction passed R
  localparam int unsigned HOLDERS = COLLECTORS + ISSUE_W;

  logic [HOLDERS-1:0] checked;

  always_ff @(posedge clk) begin
    if (u_mrf.accept[0]) begin
      checked[u_mrf.accept_holder[0]] <= shadow_live;
    end
  end

  // Every dispatched read of the tracked thread returns the shadow
  logic [3:0][2:0] read_track;

  always_comb begin
    for (int u = 0; u < 4; u++) begin
      read_track[u][0] = exec_inst[u].uop.rs1_en && exec_inst[u].uop.rs1 == track_reg;
      read_track[u][1] = exec_inst[u].uop.rs2_en && exec_inst[u].uop.rs2 == track_reg;
      read_track[u][2] = exec_inst[u].uop.rs3_en && exec_inst[u].uop.rs3 == track_reg;
      for (int j = 0; j < 3; j++) begin
        read_track[u][j] = read_track[u][j] && exec_fire[u] && exec_inst[u].warp == track_warp
                         && exec_beat[u] == track_beat && exec_inst[u].mask[track_thread]
                         && checked[u_mrf.unit_holder[u]];
      end
    end
  end

  for (genvar u = 0; u < 4; u++) begin : g_unit
    for (genvar j = 0; j < 3; j++) begin : g_source
      always_comb begin
        if (rst_n) begin
          read_returns_latest: assert (!read_track[u][j] || exec_operand[u][j][track_lane][VALUE_W-1:0] == shadow);
        end
      end
    end
  end

  // The tracked writer's path: its R stage, whether it dropped a full RFC
  // entry there, and whether its first beat went into the RFC
  logic writer_r_done;
  logic writer_dropped;
  logic writer_in_rfc;
  logic writer_alloc;

  wire r_writer = r_track && u_rfc.r_inst[0].uop.rd_en && u_rfc.r_inst[0].uop.rd == track_reg;

  logic [3:0] wb_first_track;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      wb_first_track[p] = wb_fire[p] && wb_track[p] && wb_beat[p] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_r_done <= 1'b0;
      writer_dropped <= 1'b0;
      writer_in_rfc <= 1'b0;
      writer_alloc <= 1'b0;
    end else begin
      if (issue_fire && issue_writes_track) begin
        writer_r_done <= 1'b0;
        writer_dropped <= 1'b0;
        writer_in_rfc <= 1'b0;
        writer_alloc <= 1'b0;
      end else begin
        if (r_writer) begin
          writer_r_done <= 1'b1;
          writer_dropped <= (|u_rfc.r_load_entry[0]) && u_rfc.r_load_full[0];
        end
        for (int p = 0; p < 4; p++) begin
          if (wb_first_track[p]) begin
            writer_in_rfc <= u_rfc.w_kind[p] == 2'd1 || u_rfc.w_kind[p] == 2'd2;
            writer_alloc <= u_rfc.w_kind[p] == 2'd2;
          end
        end
      end
    end
  end

  // Completions of other instructions of the tracked warp never use up the
  // writer's own count
  logic writer_completes;

  always_comb begin
    writer_completes = 1'b0;
    for (int p = 0; p < 4; p++) begin
      if (done_track[p] && done_rd_en[p] && done_rd[p] == track_reg) begin
        writer_completes = 1'b1;
      end
    end
    if (rst_n && writer_busy && !writer_global && !writer_completes && writer_dispatched) begin
      assume (count_t'(short_done) + short_waiting < short_count);
    end
    if (rst_n && writer_busy && writer_global && !writer_completes) begin
      assume (count_t'(global_done) < global_count);
    end
  end

  // Where the tracked thread's value sits: an RFC entry of the warp's slot,
  // the youngest write-queue entry that enables its lane, or its bank row
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned NB_W = $clog2(MRF_BANKS);

  typedef logic [MRF_ROW_W-1:0] row_t;

  logic [RFC_SLOTS-1:0] mine;
  logic [RFC_SLOTS-1:0][RFC_ENTRIES-1:0] rfc_match;
  logic [RFC_SLOTS*RFC_ENTRIES-1:0] rfc_match_flat;
  logic rfc_has;
  logic rfc_pending;
  logic [VALUE_W-1:0] rfc_value;

  always_comb begin
    rfc_has = 1'b0;
    rfc_pending = 1'b0;
    rfc_value = '0;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      mine[s] = u_rfc.owner_valid[s] && u_rfc.owner[s] == track_warp;
      for (int k = 0; k < RFC_ENTRIES; k++) begin
        rfc_match[s][k] = mine[s] && u_rfc.valid[s][k] && u_rfc.tag[s][k] == track_reg;
        if (rfc_match[s][k]) begin
          rfc_has = 1'b1;
          rfc_pending = u_rfc.pending[s][k];
          rfc_value = u_rfc.data[s][k][track_thread][VALUE_W-1:0];
        end
      end
    end
  end

  assign rfc_match_flat = rfc_match;

  logic [MRF_BANKS-1:0] track_bank;
  row_t track_row_base;
  row_t track_row;
  logic [WQ_DEPTH-1:0] queue_match;
  logic [WQ_DEPTH-1:0] queue_youngest;
  logic [WQ_DEPTH-1:0] queue_any;
  logic queue_has;
  logic [VALUE_W-1:0] queue_value;
  logic track_written;
  logic [MRF_BANKS-1:0][LANES-1:0][VALUE_W-1:0] bank_cell;
  logic [MRF_BANKS-1:0][LANES-1:0][VALUE_W-1:0] bank_out;
  logic [VALUE_W-1:0] bank_value;
  logic [VALUE_W-1:0] mrf_value;

  // The formal configuration has one physical bank of LANES lanes per
  // logical bank
  for (genvar bank = 0; bank < MRF_BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign bank_cell[bank][lane] =
        u_mrf.g_phys[bank].u_bank.g_lane[lane].u_sram.g_flops.mem[track_row][VALUE_W-1:0];
      assign bank_out[bank][lane] =
        u_mrf.g_phys[bank].u_bank.g_lane[lane].u_sram.rdata[VALUE_W-1:0];
    end
  end

  always_comb begin
    track_bank = '0;
    track_bank[NB_W'(track_warp) + NB_W'(track_reg)] = 1'b1;
    track_row_base = row_t'(32'(track_warp) * ROWS_PER_WARP + (32'(track_reg) / MRF_BANKS) * BEATS);
    track_row = track_row_base | row_t'(track_beat);
    bank_value = bank_cell[NB_W'(track_warp) + NB_W'(track_reg)][track_lane];
    track_written = u_mrf.u_wq.written[track_warp][track_reg][track_beat];
    for (int e = 0; e < WQ_DEPTH; e++) begin
      queue_any[e] = u_mrf.u_wq.entry_valid_q[e] && u_mrf.u_wq.entry_warp_q[e] == track_warp
                   && u_mrf.u_wq.entry_rd_q[e] == track_reg;
      queue_match[e] = queue_any[e] && u_mrf.u_wq.entry_beat_q[e] == track_beat
                     && u_mrf.u_wq.entry_enable_q[e][track_lane];
    end
    queue_has = |queue_match;
    queue_value = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      queue_youngest[e] = queue_match[e] && !(|(queue_match & u_mrf.u_wq.older_q[e]));
      if (queue_youngest[e]) begin
        queue_value = queue_value | u_mrf.u_wq.entry_data_q[e][track_lane][VALUE_W-1:0];
      end
    end
    mrf_value = queue_has ? queue_value : (track_written ? bank_value : '0);
  end

  // Gaps in which the shadow runs ahead of the register path: between the
  // beats of a writer that allocated an entry, and between the R stage of a
  // full-mask global load that dropped the entry and the arrival of its data
  wire alloc_gap = writer_busy && writer_alloc && writer_beat <= track_beat;
  wire load_gap = writer_busy && writer_dropped && !writer_data_done && writer_beat <= track_beat;

  // Holders that read the tracked register
  logic [HOLDERS-1:0][2:0] hold_reads;
  logic [HOLDERS-1:0][2:0] hold_return;
  logic [HOLDERS-1:0] hold_reader;
  logic [HOLDERS-1:0] hold_writer;
  logic r_reader;

  always_comb begin
    for (int h = 0; h < HOLDERS; h++) begin
      hold_reader[h] = 1'b0;
      hold_writer[h] = u_mrf.hold_valid[h] && u_mrf.hold_inst[h].warp == track_warp
                     && u_mrf.hold_inst[h].uop.rd_en && u_mrf.hold_inst[h].uop.rd == track_reg;
      for (int j = 0; j < 3; j++) begin
        hold_reads[h][j] = u_mrf.hold_valid[h] && u_mrf.hold_inst[h].warp == track_warp
                         && u_mrf.hold_src[h][j] == track_reg
                         && (j == 0 ? u_mrf.hold_inst[h].uop.rs1_en
                             : j == 1 ? u_mrf.hold_inst[h].uop.rs2_en
                             : u_mrf.hold_inst[h].uop.rs3_en);
        hold_reader[h] = hold_reader[h] || hold_reads[h][j];
        hold_reads[h][j] = hold_reads[h][j] && u_mrf.hold_inst[h].mask[track_thread] && checked[h];
        hold_return[h][j] = 1'b0;
        for (int bank = 0; bank < MRF_BANKS; bank++) begin
          if (u_mrf.ret_valid[bank] && u_mrf.ret_holder[bank] == 3'(h)
              && u_mrf.ret_source[bank] == 2'(j) && u_mrf.ret_beat[bank] == track_beat) begin
            hold_return[h][j] = 1'b1;
          end
        end
      end
    end
    r_reader = u_rfc.r_valid[0] && u_rfc.r_inst[0].warp == track_warp
             && ((u_rfc.r_inst[0].uop.rs1_en && u_rfc.r_inst[0].uop.rs1 == track_reg)
                 || (u_rfc.r_inst[0].uop.rs2_en && u_rfc.r_inst[0].uop.rs2 == track_reg)
                 || (u_rfc.r_inst[0].uop.rs3_en && u_rfc.r_inst[0].uop.rs3 == track_reg)
                 || (u_rfc.r_inst[0].uop.dead && (
                     (u_rfc.r_inst[0].uop.dead_en[0] && u_rfc.r_inst[0].uop.rs1 == track_reg)
                     || (u_rfc.r_inst[0].uop.dead_en[1] && u_rfc.r_inst[0].uop.rs2 == track_reg)
                     || (u_rfc.r_inst[0].uop.dead_en[2] && u_rfc.r_inst[0].uop.rs3 == track_reg))));
  end

  logic [RFC_SLOTS-1:0][RFC_ENTRIES-1:0] dead_thread;
  logic r_writer_held;
  logic readers_older;

  always_comb begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < RFC_ENTRIES; k++) begin
        dead_thread[s][k] = u_rfc.dead[s][k][track_thread];
      end
    end
    r_writer_held = u_rfc.r_valid[0] && u_rfc.r_inst[0].warp == track_warp
                  && u_rfc.r_inst[0].uop.rd_en && u_rfc.r_inst[0].uop.rd == track_reg;
    readers_older = 1'b1;
    for (int h = 0; h < HOLDERS; h++) begin
      for (int k = 0; k < HOLDERS; k++) begin
        if (h != k && hold_reader[h] && hold_writer[k]) begin
          readers_older &= u_mrf.older[h][k];
        end
      end
    end
  end

`ifdef ABY_REGPATH_INVARIANTS
  // Invariants that make the coherence property inductive
  logic [RFC_SLOTS-1:0] slot_mapped;
  logic slots_agree;

  always_comb begin
    slots_agree = 1'b1;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      slot_mapped[s] = (u_rfc.owner_valid[s] && has_slot[u_rfc.owner[s]]
                        && slot_of[u_rfc.owner[s]] == rfc_slot_t'(s))
                     || (slot.assign_valid && slot.assign_slot == rfc_slot_t'(s))
                     || (slot.flush_done && slot.flush_done_slot == rfc_slot_t'(s));
      slots_agree &= slot_taken[s] == slot_mapped[s];
      slots_agree &= !u_rfc.owner_valid[s] || (has_slot[u_rfc.owner[s]]
                                               && slot_of[u_rfc.owner[s]] == rfc_slot_t'(s));
      slots_agree &= !(u_rfc.owner_valid[s] && slot.assign_valid && slot.assign_slot == rfc_slot_t'(s));
      slots_agree &= !(u_rfc.owner_valid[s] && slot.flush_done && slot.flush_done_slot == rfc_slot_t'(s));
    end
    for (int w = 0; w < WARPS; w++) begin
      if (has_slot[w]) begin
        slots_agree &= slot_taken[slot_of[w]];
        slots_agree &= (u_rfc.owner_valid[slot_of[w]] && u_rfc.owner[slot_of[w]] == warp_t'(w))
                     || (slot.assign_valid && slot.assign_slot == slot_of[w]
                         && slot.assign_warp == warp_t'(w))
                     || (slot.flush_done && slot.flush_done_slot == slot_of[w]
                         && flushing_warp == warp_t'(w));
      end
    end
    slots_agree &= !(bypass && (slot_taken != '0 || u_rfc.owner_valid != '0));
    if (slot.assign_valid) begin
      slots_agree &= has_slot[slot.assign_warp] && slot_of[slot.assign_warp] == slot.assign_slot;
    end
  end

  always_comb begin

    if (rst_n) begin

      slots_match_owners: assert (slots_agree);

    end

  end

  always_comb begin

    if (rst_n) begin

      flush_phase_one: assert (32'(slot.flush_valid) + 32'(u_rfc.flush_busy) + 32'(slot.flush_done) == 32'(flushing));

    end

  end

  always_comb begin

    if (rst_n) begin

      flush_names_slot: assert (!flushing || (has_slot[flushing_warp]
                      && (!slot.flush_valid || (slot.flush_slot == slot_of[flushing_warp]
                                                && !slot.flush_drop))
                      && (!u_rfc.flush_busy || (u_rfc.flush_slot == slot_of[flushing_warp]
                                                && !u_rfc.flush_drop))
                      && (!slot.flush_done || slot.flush_done_slot == slot_of[flushing_warp])));

    end

  end

  always_comb begin

    if (rst_n) begin

      flush_without_short_writer: assert (!(flushing && flushing_warp == track_warp) || !(writer_busy && !writer_global));

    end

  end

  always_comb begin

    if (rst_n) begin

      short_counts_waiting: assert (short_waiting <= short_count);

    end

  end

  always_comb begin

    if (rst_n) begin

      r_stage_single: assert (!u_rfc.r_behind[0]);

    end

  end

  always_comb begin

    if (rst_n) begin

      r_stage_shape: assert (!u_rfc.r_valid[0] || shape_ok(u_rfc.r_inst[0]));

    end

  end

  always_comb begin

    if (rst_n) begin

      r_reader_slot: assert (!(u_rfc.r_valid[0] && u_rfc.r_inst[0].warp == track_warp && mine != '0
          && !(u_rfc.r_inst[0].has_slot && mine[u_rfc.r_inst[0].slot]))
        || (u_rfc.r_inst[0].uop.is_global_wr && !rfc_has && !(writer_busy && !writer_global)));

    end

  end

  logic holders_shaped;

  always_comb begin
    holders_shaped = 1'b1;
    for (int h = 0; h < HOLDERS; h++) begin
      holders_shaped &= !u_mrf.hold_valid[h] || shape_ok(u_mrf.hold_inst[h]);
    end
  end

  always_comb begin

    if (rst_n) begin

      holder_shape: assert (holders_shaped);

    end

  end

  always_comb begin

    if (rst_n) begin

      entry_once: assert ((rfc_match_flat & (rfc_match_flat - 1'b1)) == '0);

    end

  end

  always_comb begin

    if (rst_n) begin

      entry_dirty: assert (!rfc_has || |(rfc_match & u_rfc.dirty));

    end

  end

  always_comb begin

    if (rst_n) begin

      entry_live: assert (!(rfc_has && shadow_live) || !(|(rfc_match & dead_thread)));

    end

  end

  always_comb begin

    if (rst_n) begin

      entry_pending: assert (!rfc_has || rfc_pending == (writer_busy && writer_in_rfc && writer_beat != '0));

    end

  end

  always_comb begin

    if (rst_n) begin

      entry_holds_shadow: assert (!(rfc_has && shadow_live && !alloc_gap) || rfc_value == shadow);

    end

  end

  always_comb begin

    if (rst_n) begin

      mrf_holds_shadow: assert (!(!rfc_has && shadow_live && !load_gap) || mrf_value == shadow);

    end

  end

  always_comb begin

    if (rst_n) begin

      writer_in_rfc_has_entry: assert (!(writer_busy && writer_in_rfc && writer_beat != '0) || rfc_has);

    end

  end

  always_comb begin

    if (rst_n) begin

      load_writer_no_entry: assert (!(writer_busy && writer_r_done && writer_unit == UNIT_LSU
          && (writer_global || (!writer_in_rfc && writer_beat == '0))) || !rfc_has);

    end

  end

  always_comb begin

    if (rst_n) begin

      short_writer_counted: assert (!(writer_busy && !writer_global && writer_dispatched) || short_waiting < short_count);

    end

  end

  always_comb begin

    if (rst_n) begin

      global_writer_counted: assert (!(writer_busy && writer_global) || global_count != '0);

    end

  end

  // The tracked writer sits at R, then in exactly one holder, then in its unit
  wire writer_one_holder = hold_writer != '0 && (hold_writer & (hold_writer - 1'b1)) == '0;

  always_comb begin

    if (rst_n) begin

      writer_place: assert ((!(writer_busy && !writer_r_done) || (r_writer_held && hold_writer == '0))
        && (!(writer_busy && writer_r_done && !writer_dispatched)
            || (!r_writer_held && writer_one_holder))
        && (!(!writer_busy || writer_dispatched) || (!r_writer_held && hold_writer == '0)));

    end

  end

  function automatic logic writer_same(issue_t inst);
    return inst.uop.unit == writer_unit && inst.mask == writer_mask
        && inst.uop.fma_acc == writer_fma && inst.uop.is_global_wr == writer_global;
  endfunction

  logic writer_copies;

  always_comb begin
    writer_copies = !r_writer_held || writer_same(u_rfc.r_inst[0]);
    for (int h = 0; h < HOLDERS; h++) begin
      writer_copies &= !hold_writer[h] || writer_same(u_mrf.hold_inst[h]);
    end
  end

  always_comb begin

    if (rst_n) begin

      writer_fields: assert (writer_copies);

    end

  end

  always_comb begin

    if (rst_n) begin

      writer_steps: assert ((!writer_alloc || (writer_in_rfc && (&writer_mask) && !writer_fma))
        && (!(writer_busy && writer_beat == '0 && !writer_global) || !writer_in_rfc)
        && (!(writer_busy && writer_global) || !writer_in_rfc)
        && (!(writer_busy && writer_beat != '0) || writer_dispatched)
        && (!writer_data_done || (writer_global && writer_dispatched))
        && (!writer_dispatched || writer_r_done)
        && (!writer_global || writer_unit == UNIT_LSU)
        && (!writer_dropped || ((&writer_mask) && writer_unit == UNIT_LSU && writer_r_done)));

    end

  end

  always_comb begin

    if (rst_n) begin

      r_reader_alone: assert (!r_reader || !writer_busy || r_writer_held);

    end

  end

  always_comb begin

    if (rst_n) begin

      readers_before_write: assert (hold_reader == '0 || !(writer_busy && writer_dispatched));

    end

  end

  always_comb begin

    if (rst_n) begin

      readers_before_writer: assert (readers_older);

    end

  end

  always_comb begin

    if (rst_n) begin

      load_data_after_drop: assert (!(writer_busy && writer_global && writer_data_done) || writer_r_done);

    end

  end

  // Holders keep the shadow from their R stage to dispatch
  for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
    for (genvar j = 0; j < 3; j++) begin : g_source
      always_comb begin
        if (rst_n) begin
          holder_place: assert (!hold_reads[h][j] || (u_mrf.hold_bank[h][j] == NB_W'(track_warp) + NB_W'(track_reg)
                                  && u_mrf.hold_row[h][j] == track_row_base));
        end
      end

      always_comb begin

        if (rst_n) begin

          holder_value: assert (!(hold_reads[h][j] && !u_mrf.hold_pend[h][j][track_beat] && !hold_return[h][j])
            || u_mrf.hold_data[h][j][track_thread][VALUE_W-1:0] == shadow);

        end

      end

      always_comb begin

        if (rst_n) begin

          holder_return: assert (!(hold_reads[h][j] && hold_return[h][j])
            || bank_out[NB_W'(track_warp) + NB_W'(track_reg)][track_lane] == shadow);

        end

      end

      always_comb begin

        if (rst_n) begin

          holder_pending: assert (!(hold_reads[h][j] && u_mrf.hold_pend[h][j][track_beat])
            || (!rfc_has && track_written && mrf_value == shadow));

        end

      end
    end
  end

  // Write queue: count, bank, written bits and a strict total age order
  logic queue_sane;

  always_comb begin
    logic [$clog2(WQ_DEPTH):0] held;
    held = '0;
    queue_sane = 1'b1;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      held = held + u_mrf.u_wq.entry_valid_q[e];
      if (u_mrf.u_wq.entry_valid_q[e]) begin
        queue_sane &= u_mrf.u_wq.entry_bank_q[e]
                    == NB_W'(u_mrf.u_wq.entry_warp_q[e]) + NB_W'(u_mrf.u_wq.entry_rd_q[e]);
        queue_sane &= u_mrf.u_wq.written[u_mrf.u_wq.entry_warp_q[e]][u_mrf.u_wq.entry_rd_q[e]]
                                         [u_mrf.u_wq.entry_beat_q[e]];
        queue_sane &= !u_mrf.u_wq.older_q[e][e];
        for (int i = 0; i < WQ_DEPTH; i++) begin
          if (i != e && u_mrf.u_wq.entry_valid_q[i]) begin
            queue_sane &= u_mrf.u_wq.older_q[e][i] != u_mrf.u_wq.older_q[i][e];
            for (int k = 0; k < WQ_DEPTH; k++) begin
              if (u_mrf.u_wq.entry_valid_q[k]) begin
                queue_sane &= !(u_mrf.u_wq.older_q[e][i] && u_mrf.u_wq.older_q[i][k])
                            || u_mrf.u_wq.older_q[e][k];
              end
            end
          end
        end
      end
    end
    queue_sane &= held == u_mrf.u_wq.count;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      queue_sane &= !u_mrf.u_wq.entry_valid_q[e] || 32'(u_mrf.u_wq.entry_rd_q[e]) < REGS_USED;
    end
  end

  // Registers stay within the warp's allocation, so rows never alias
  logic tags_allocated;

  always_comb begin
    tags_allocated = 1'b1;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < RFC_ENTRIES; k++) begin
        tags_allocated &= !u_rfc.valid[s][k] || 32'(u_rfc.tag[s][k]) < REGS_USED;
      end
    end
  end

  always_comb begin

    if (rst_n) begin

      tags_in_allocation: assert (tags_allocated);

    end

  end

  logic walked_clear;

  always_comb begin
    walked_clear = 1'b1;
    for (int k = 0; k < RFC_ENTRIES; k++) begin
      if (u_rfc.flush_busy && k < 32'(u_rfc.flush_index)) begin
        walked_clear &= !u_rfc.valid[u_rfc.flush_slot][k];
      end
    end
  end

  always_comb begin

    if (rst_n) begin

      flush_walk_behind: assert (walked_clear);

    end

  end

  always_comb begin

    if (rst_n) begin

      rfc_pointers: assert (32'(u_rfc.flush_index) < RFC_ENTRIES && 32'(u_rfc.fifo[0]) < RFC_ENTRIES
        && 32'(u_rfc.fifo[RFC_SLOTS-1]) < RFC_ENTRIES);

    end

  end

  always_comb begin

    if (rst_n) begin

      write_queue_sane: assert (queue_sane);

    end

  end

  // Holders: a strict total age order
  logic holders_ordered;

  always_comb begin
    holders_ordered = 1'b1;
    for (int h = 0; h < HOLDERS; h++) begin
      if (u_mrf.hold_valid[h]) begin
        for (int i = 0; i < HOLDERS; i++) begin
          if (i != h && u_mrf.hold_valid[i]) begin
            holders_ordered &= u_mrf.older[h][i] != u_mrf.older[i][h];
            for (int k = 0; k < HOLDERS; k++) begin
              if (k != i && k != h && u_mrf.hold_valid[k]) begin
                holders_ordered &= !(u_mrf.older[h][i] && u_mrf.older[i][k]) || u_mrf.older[h][k];
              end
            end
          end
        end
      end
    end
  end

  always_comb begin

    if (rst_n) begin

      holder_age_order: assert (holders_ordered);

    end

  end
`endif

  // Reachability of the cases the proof is for, run in the cover task
  logic flushed_since_write;
  logic load_wrote;
  logic partial_wrote;
  logic dead_seen;
  logic any_read;
  logic read_queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_since_write <= 1'b0;
      load_wrote <= 1'b0;
      partial_wrote <= 1'b0;
      dead_seen <= 1'b0;
    end else begin
      if (slot.flush_done && flushing_warp == track_warp) begin
        flushed_since_write <= 1'b1;
      end
      if (dead_at_r) begin
        dead_seen <= 1'b1;
      end
      for (int p = 0; p < 4; p++) begin
        if (wb_fire[p] && wb_track[p]) begin
          flushed_since_write <= 1'b0;
          load_wrote <= 1'b0;
          partial_wrote <= !(&wb_mask[p]);
        end
      end
      if (load_fire && load_track) begin
        flushed_since_write <= 1'b0;
        load_wrote <= 1'b1;
        partial_wrote <= !(&writer_mask);
      end
    end
  end

  always_comb begin
    any_read = |read_track;
    read_queued = 1'b0;
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < 3; j++) begin
        if (hold_reads[h][j] && u_mrf.hold_pend[h][j][track_beat] && u_mrf.req_blocked[h][j]) begin
          read_queued = 1'b1;
        end
      end
    end
  end

  wire dead_dropped = u_rfc.flush_step && u_rfc.flush_elide
                      && u_rfc.owner[u_rfc.flush_slot] == track_warp
                      && u_rfc.tag[u_rfc.flush_slot][u_rfc.flush_entry] == track_reg;

  read_after_write: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && !load_wrote);
  read_after_partial_write: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && partial_wrote);
  read_after_flush: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && flushed_since_write);
  read_after_load: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && load_wrote);
  read_held_by_queue: cover property (@(posedge clk) disable iff (!rst_n) read_queued);
  dead_entry_dropped: cover property (@(posedge clk) disable iff (!rst_n) dead_dropped);
  read_after_dead: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && dead_seen);
  read_bypassed: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && bypass);

endmodule
