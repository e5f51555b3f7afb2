// Register coherence of aby_rfc, aby_mrf and its write queue. We follow one
// symbolic thread of one symbolic warp register, keep a shadow of its latest
// write and check every dispatched operand that reads it. The scheduler,
// units and load-store unit are free inputs held to their interface rules.
module aby_regpath_formal
  import aby_pkg::*;
#(
    parameter int unsigned VALUE_W = 2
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

  // Values are carried, never computed on, so two free bits per lane show any
  // stale or misplaced read. The other instruction fields do not reach the
  // register path's decisions and are held at zero.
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
      assume (!load_valid || load_warp == track_warp || load_warp == (track_warp ^ warp_t'(1)));
      assume (!assign_req || assign_warp == track_warp || assign_warp == (track_warp ^ warp_t'(1)));
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!issue_held_q || (issue_valid && issue_inst == issue_inst_q));
      if (issue_valid) begin
        assume (issue_inst.mask != '0);
        assume (issue_unit inside {UNIT_ALU, UNIT_FPU, UNIT_LSU});
        assume (32'(issue_inst.uop.rs1) < REGS_USED && 32'(issue_inst.uop.rs2) < REGS_USED
                && 32'(issue_inst.uop.rs3) < REGS_USED && 32'(issue_inst.uop.rd) < REGS_USED);
        assume (!uses_track || !writer_busy);
        assume (!(flushing && issue_inst.warp == flushing_warp));
        assume (!issue_inst.uop.fma_acc || (issue_inst.uop.unit == UNIT_FPU
                && issue_inst.uop.rs3_en && issue_inst.uop.rs3 == issue_inst.uop.rd));
        assume (!issue_inst.uop.dead || (issue_inst.uop.unit == UNIT_ALU
                && !issue_inst.uop.rd_en && !issue_inst.uop.rs1_en && !issue_inst.uop.rs2_en
                && !issue_inst.uop.rs3_en));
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
      assume (count_t'(short_done) <= short_count);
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
  // thread leaves its value undefined until the next write.
  logic [31:0] shadow;
  logic shadow_live;
  logic dead_dispatch;

  always_comb begin
    dead_dispatch = 1'b0;
    for (int u = 0; u < 4; u++) begin
      if (exec_fire[u] && exec_inst[u].warp == track_warp && exec_inst[u].uop.dead
          && exec_inst[u].mask[track_thread] && int'(exec_beat[u]) == BEATS - 1
          && ((exec_inst[u].uop.dead_en[0] && exec_inst[u].uop.rs1 == track_reg)
              || (exec_inst[u].uop.dead_en[1] && exec_inst[u].uop.rs2 == track_reg)
              || (exec_inst[u].uop.dead_en[2] && exec_inst[u].uop.rs3 == track_reg))) begin
        dead_dispatch = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      shadow_live <= 1'b1;
    end else begin
      if (dead_dispatch) begin
        shadow_live <= 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if (wb_fire[p] && wb_track[p] && wb_beat[p] == track_beat && wb_mask[p][track_thread]) begin
          shadow <= wb_data[p][track_lane];
          shadow_live <= 1'b1;
        end
      end
      if (load_fire && load_track && load_beat == track_beat && load_mask[track_lane]) begin
        shadow <= load_data[track_lane];
        shadow_live <= 1'b1;
      end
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
                         && shadow_live;
      end
    end
  end

  for (genvar u = 0; u < 4; u++) begin : g_unit
    for (genvar j = 0; j < 3; j++) begin : g_source
      read_returns_latest: assert property (@(posedge clk) disable iff (!rst_n)
        !read_track[u][j] || exec_operand[u][j][track_lane] == shadow);
    end
  end

  // Reachability of the cases the proof is for, run in the cover task
  logic flushed_since_write;
  logic load_wrote;
  logic any_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_since_write <= 1'b0;
      load_wrote <= 1'b0;
    end else begin
      if (slot.flush_done && flushing_warp == track_warp) begin
        flushed_since_write <= 1'b1;
      end
      for (int p = 0; p < 4; p++) begin
        if (wb_fire[p] && wb_track[p]) begin
          flushed_since_write <= 1'b0;
          load_wrote <= 1'b0;
        end
      end
      if (load_fire && load_track) begin
        flushed_since_write <= 1'b0;
        load_wrote <= 1'b1;
      end
    end
  end

  assign any_read = |read_track;

  read_after_write: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && !load_wrote);
  read_after_flush: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && flushed_since_write);
  read_after_load: cover property (@(posedge clk) disable iff (!rst_n)
    any_read && shadow != '0 && load_wrote);

endmodule
