// RFC part of register coherence: aby_rfc against the MRF part's guarantee
module aby_rfcpath_formal
  import aby_pkg::*;
  import aby_rfc_pkg::*;
#(
    parameter int unsigned REG_SEL_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Choices fixed for a run
    input warp_t                       track_warp,
    input logic  [REG_SEL_W-1:0]       track_reg,
    input logic  [$clog2(THREADS)-1:0] track_thread,
    input logic                        bypass,

    // Scheduler side
    input logic                        issue_valid,
    input warp_t                       issue_warp,
    input mask_t                       issue_mask,
    input unit_e                       issue_unit,
    input logic  [2:0]                 issue_src_en,
    input logic  [2:0][REG_SEL_W-1:0]  issue_src,
    input logic                        issue_rd_en,
    input logic  [REG_SEL_W-1:0]       issue_rd,
    input logic                        issue_fma_acc,
    input logic                        issue_dead,
    input logic                        issue_global,
    input logic                        assign_req,
    input warp_t                       assign_warp,
    input rfc_slot_t                   assign_slot,
    input logic                        flush_req,
    input warp_t                       flush_warp,

    // MRF side: collector and write-queue room, and the dispatch of a
    // tracked read that missed
    input logic                        operand_ready,
    input logic  [1:0]                 queue_ready,
    input logic                        load_ready,
    input logic                        miss_dispatch,

    // Units
    input logic       [3:0]                  wb_valid,
    input warp_t      [3:0]                  wb_warp,
    input logic       [3:0][REG_SEL_W-1:0]   wb_rd,
    input logic       [3:0]                  wb_rd_en,
    input logic       [3:0]                  wb_wr_en,
    input logic       [3:0]                  wb_fma_acc,
    input logic                              wb_lsu_global,
    input beat_t      [3:0]                  wb_beat,
    input logic       [3:0]                  wb_last,
    input mask_t      [3:0]                  wb_mask,
    input logic       [3:0]                  wb_value,
    input logic                              load_valid,
    input warp_t                             load_warp,
    input logic       [REG_SEL_W-1:0]        load_reg,
    input beat_t                             load_beat,
    input lane_mask_t                        load_mask,
    input logic                              load_value
);

  localparam int unsigned UNITS = 4;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned THREAD_W = $clog2(THREADS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned QUEUE_PORTS = 2;
  localparam int unsigned MISS_W = 3;

  // Reset once, in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (first_cycle != rst_n);
  end

  // Tracked warp, register and thread and the bypass bit, held for the run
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
  reg_t track_rd;

  assign track_beat = beat_t'(track_thread >> LANE_W);
  assign track_lane = track_thread[LANE_W-1:0];
  assign track_rd = reg_t'(track_reg);

  // Design under proof
  aby_ctx_if ctx ();
  aby_issue_if issue ();
  aby_operand_if operand ();
  aby_slot_if slot ();
  aby_wb_if wb_alu ();
  aby_wb_if wb_fpu ();
  aby_wb_if wb_div ();
  aby_wb_if wb_lsu ();
  aby_done_if done ();
  aby_mrfwr_if mrfwr_rfc0 ();
  aby_mrfwr_if mrfwr_rfc1 ();
  aby_count_if count ();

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

  // Kernel context: no launch, kill or halt
  assign ctx.kparam = '0;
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

  // MRF side. The collectors and the write queue are free to refuse, and the
  // queue's port 1 is offered room only with port 0, as the queue does.
  assign operand.ready = {ISSUE_W{operand_ready}};
  assign mrfwr_rfc0.ready = queue_ready[0];
  assign mrfwr_rfc1.ready = queue_ready[1];

  always_comb begin
    assume (!queue_ready[1] || queue_ready[0]);
  end

  // Unit ports. Only the tracked thread's writes carry a value, one bit wide,
  // and every other write carries zero, because the RFC never branches on data.
  lane_data_t [UNITS-1:0] wb_data;

  always_comb begin
    for (int p = 0; p < UNITS; p++) begin
      wb_data[p] = '0;
      if (wb_warp[p] == track_warp && wb_rd[p] == track_reg && wb_beat[p] == track_beat) begin
        wb_data[p][track_lane] = 32'(wb_value[p]);
      end
    end
  end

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
  end

  logic [UNITS-1:0] wb_fire;
  logic load_fire;
  logic accept;

  // Results as the W stage takes them from the input buffers. A result is
  // written when W takes it, and the scheduler hears of it a cycle later.
  logic [UNITS-1:0] w_take;
  rfc_result_t [UNITS-1:0] w_result;
  logic [UNITS-1:0] w_writer;
  logic [UNITS-1:0] w_track_write;

  assign w_take = u_rfc.w_accept;
  assign w_result = u_rfc.in_result;

  localparam int unsigned PLACES = 3;

  logic [UNITS-1:0][PLACES-1:0] buffer_valid;
  rfc_result_t [UNITS-1:0][PLACES-1:0] buffer_result;
  logic [UNITS-1:0][1:0] buffer_read;
  logic [UNITS-1:0][1:0] buffer_write;

  assign buffer_valid = {u_rfc.u_buffer_lsu.held_valid, u_rfc.u_buffer_div.held_valid,
                         u_rfc.u_buffer_fpu.held_valid, u_rfc.u_buffer_alu.held_valid};
  assign buffer_result = {u_rfc.u_buffer_lsu.held, u_rfc.u_buffer_div.held,
                          u_rfc.u_buffer_fpu.held, u_rfc.u_buffer_alu.held};
  assign buffer_read = {u_rfc.u_buffer_lsu.read_place, u_rfc.u_buffer_div.read_place,
                        u_rfc.u_buffer_fpu.read_place, u_rfc.u_buffer_alu.read_place};
  assign buffer_write = {u_rfc.u_buffer_lsu.write_place, u_rfc.u_buffer_div.write_place,
                         u_rfc.u_buffer_fpu.write_place, u_rfc.u_buffer_alu.write_place};

  // Registers with a result held in each port's buffer
  logic [UNITS-1:0][WARPS-1:0][(1 << REG_SEL_W)-1:0] other_port_holds;

  always_comb begin
    other_port_holds = '0;
    for (int p = 0; p < UNITS; p++) begin
      for (int i = 0; i < PLACES; i++) begin
        if (buffer_valid[p][i] && 32'(buffer_result[p][i].rd) < (1 << REG_SEL_W)) begin
          other_port_holds[p][buffer_result[p][i].warp][REG_SEL_W'(buffer_result[p][i].rd)] = 1'b1;
        end
      end
    end
  end

  // Short-latency results of each warp that the scheduler still counts in
  // flight: held in a buffer or taken at W in the cycle before
  logic [WARPS-1:0] short_in_flight;
  logic [WARPS-1:0] short_held;

  always_comb begin
    short_in_flight = '0;
    short_held = '0;
    for (int p = 0; p < UNITS; p++) begin
      for (int i = 0; i < PLACES; i++) begin
        if (buffer_valid[p][i] && !(p == 3 && buffer_result[p][i].global_load)) begin
          short_in_flight[buffer_result[p][i].warp] = 1'b1;
          short_held[buffer_result[p][i].warp] = 1'b1;
        end
      end
      if (done.valid[p]) begin
        short_in_flight[done.warp[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < UNITS; p++) begin
      w_writer[p] = w_take[p] && w_result[p].warp == track_warp && w_result[p].rd == track_rd
                  && (w_result[p].wr_en || w_result[p].rd_en);
      w_track_write[p] = w_writer[p] && w_result[p].wr_en && w_result[p].beat == track_beat
                       && w_result[p].mask[track_thread];
    end
  end

  always_comb begin
    wb_fire = wb_valid & {wb_lsu.ready, wb_div.ready, wb_fpu.ready, wb_alu.ready};
    load_fire = rst_n && load_valid && load_ready;
    accept = rst_n && operand.valid[0] && operand.ready[0];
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
      holder_warp <= '0;
      flushing <= 1'b0;
      flushing_warp <= '0;
    end else begin
      if (assign_fire) begin
        held[assign_slot] <= 1'b1;
        holder_warp[assign_slot] <= assign_warp;
      end
      if (flush_fire && slot.flush_ready) begin
        flushing <= 1'b1;
        flushing_warp <= flush_warp;
      end
      if (slot.flush_done) begin
        flushing <= 1'b0;
        held[slot.flush_done_slot] <= 1'b0;
      end
    end
  end

  // Issued instruction. The RFC never looks at the PC, so its low bit carries
  // the tracked thread's liveness at issue to the operand port.
  issue_t issue_inst;
  logic shadow_live;

  always_comb begin
    issue_inst = '0;
    issue_inst.warp = issue_warp;
    issue_inst.mask = issue_mask;
    issue_inst.uop.unit = issue_unit;
    issue_inst.uop.rs1 = reg_t'(issue_src[0]);
    issue_inst.uop.rs2 = reg_t'(issue_src[1]);
    issue_inst.uop.rs3 = reg_t'(issue_src[2]);
    issue_inst.uop.rd = reg_t'(issue_rd);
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
  // register. Its results come beat by beat on its own port once it has left
  // R2, because a unit sees a beat only after its dispatch. A global load may
  // instead send its data to the write queue and complete without a write.
  logic writer_busy;
  logic writer_accepted;
  unit_e writer_unit;
  mask_t writer_mask;
  logic writer_fma;
  logic writer_global;
  logic [1:0] writer_written;
  logic [1:0] writer_taken;
  logic writer_by_load;
  logic writer_closed;

  wire issue_track = issue_inst.warp == track_warp;
  wire issue_writer = issue_track && writes_reg(issue_inst, track_rd);
  wire accept_writer = accept && operand.inst[0].warp == track_warp
                     && writes_reg(operand.inst[0], track_rd);

  logic [UNITS-1:0] wb_writer;
  logic load_writer;
  logic writer_done;

  always_comb begin
    writer_done = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      wb_writer[u] = wb_valid[u] && wb_warp[u] == track_warp && wb_rd[u] == track_reg
                   && (wb_wr_en[u] || wb_rd_en[u]);
      if (done.valid[u] && done.rd_en[u] && done.warp[u] == track_warp && done.rd[u] == track_rd) begin
        writer_done = 1'b1;
      end
    end
    load_writer = load_valid && load_warp == track_warp && load_reg == track_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_busy <= 1'b0;
      writer_accepted <= 1'b0;
      writer_unit <= UNIT_ALU;
      writer_mask <= '0;
      writer_fma <= 1'b0;
      writer_global <= 1'b0;
      writer_written <= '0;
      writer_taken <= '0;
      writer_by_load <= 1'b0;
      writer_closed <= 1'b0;
    end else begin
      if (issue_fire && issue_writer) begin
        writer_busy <= 1'b1;
        writer_accepted <= 1'b0;
        writer_unit <= issue_inst.uop.unit;
        writer_mask <= issue_inst.mask;
        writer_fma <= issue_inst.uop.fma_acc;
        writer_global <= issue_inst.uop.is_global_wr;
        writer_written <= '0;
        writer_taken <= '0;
        writer_by_load <= 1'b0;
        writer_closed <= 1'b0;
      end else begin
        if (|(wb_writer & wb_fire & wb_last)) begin
          writer_closed <= 1'b1;
        end
        if (accept_writer) begin
          writer_accepted <= 1'b1;
        end
        if ((|(wb_writer & wb_fire & wb_wr_en)) || (load_fire && load_writer)) begin
          writer_written <= writer_written + 1'b1;
        end
        if ((|(w_writer & {w_result[3].wr_en, w_result[2].wr_en, w_result[1].wr_en,
                           w_result[0].wr_en})) || (load_fire && load_writer)) begin
          writer_taken <= writer_taken + 1'b1;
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

  // Latest write of the tracked thread. A DEAD hint that covers the thread
  // leaves it undefined from the hint's issue to the next write.
  logic shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= 1'b0;
      shadow_live <= 1'b1;
    end else begin
      if (issue_fire && issue_track && kills_reg(issue_inst, track_rd)
          && issue_inst.mask[track_thread]) begin
        shadow_live <= 1'b0;
      end
      for (int p = 0; p < UNITS; p++) begin
        if (w_track_write[p]) begin
          shadow <= w_result[p].data[track_lane][0];
          shadow_live <= 1'b1;
        end
      end
      if (load_fire && load_writer && load_beat == track_beat && load_mask[track_lane]) begin
        shadow <= load_value;
        shadow_live <= 1'b1;
      end
    end
  end

  // Credits of the write queue, given a cycle ahead of the push they allow
  logic [QUEUE_PORTS-1:0] credit_q;

  always_ff @(posedge clk) begin
    credit_q <= rst_n ? queue_ready : '0;
  end

  // Queued value of the tracked thread, as the MRF half defines it: pushes in
  // the order of their cycles and, within a cycle, in port order (RFC port 0,
  // RFC port 1, load port). A push with the lane enabled sets it, and the
  // first push of the row with the lane disabled zeroes it. An RFC port's
  // data follows its push by a cycle, so a cycle's pushes are applied in the
  // next cycle, when every value is known.
  logic [QUEUE_PORTS-1:0] queue_fire;
  logic [QUEUE_PORTS-1:0] queue_track;
  logic load_track;
  logic row_written;
  logic [QUEUE_PORTS-1:0] late_set;
  logic [QUEUE_PORTS-1:0] late_zero;
  logic load_set_q;
  logic load_zero_q;
  logic load_value_q;
  logic queued_q;
  logic queued;

  always_comb begin
    queue_fire[0] = rst_n && mrfwr_rfc0.valid;
    queue_fire[1] = rst_n && mrfwr_rfc1.valid;
    queue_track[0] = mrfwr_rfc0.warp == track_warp && mrfwr_rfc0.rd == track_rd
                   && mrfwr_rfc0.beat == track_beat;
    queue_track[1] = mrfwr_rfc1.warp == track_warp && mrfwr_rfc1.rd == track_rd
                   && mrfwr_rfc1.beat == track_beat;
    load_track = load_warp == track_warp && load_reg == track_reg && load_beat == track_beat;
  end

  // Pushes of the tracked lane in this cycle and the data of last cycle's
  logic [QUEUE_PORTS-1:0] push_lane;
  logic [QUEUE_PORTS-1:0] sent_value;

  always_comb begin
    push_lane[0] = queue_fire[0] && queue_track[0] && mrfwr_rfc0.mask[track_lane];
    push_lane[1] = queue_fire[1] && queue_track[1] && mrfwr_rfc1.mask[track_lane];
    sent_value[0] = mrfwr_rfc0.data[track_lane][0];
    sent_value[1] = mrfwr_rfc1.data[track_lane][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written <= 1'b0;
      late_set <= '0;
      late_zero <= '0;
      load_set_q <= 1'b0;
      load_zero_q <= 1'b0;
      load_value_q <= 1'b0;
      queued_q <= 1'b0;
    end else begin
      late_set[0] <= queue_fire[0] && queue_track[0] && mrfwr_rfc0.mask[track_lane];
      late_zero[0] <= queue_fire[0] && queue_track[0] && !mrfwr_rfc0.mask[track_lane]
                    && !row_written;
      late_set[1] <= queue_fire[1] && queue_track[1] && mrfwr_rfc1.mask[track_lane];
      late_zero[1] <= queue_fire[1] && queue_track[1] && !mrfwr_rfc1.mask[track_lane]
                    && !row_written && !(queue_fire[0] && queue_track[0]);
      load_set_q <= load_fire && load_track && load_mask[track_lane];
      load_zero_q <= load_fire && load_track && !load_mask[track_lane] && !row_written
                   && !(|(queue_fire & queue_track));
      load_value_q <= load_value;
      row_written <= row_written || (|(queue_fire & queue_track)) || (load_fire && load_track);
      queued_q <= queued;
    end
  end

  always_comb begin
    queued = queued_q;
    if (late_set[0]) begin
      queued = mrfwr_rfc0.data[track_lane][0];
    end else if (late_zero[0]) begin
      queued = 1'b0;
    end
    if (late_set[1]) begin
      queued = mrfwr_rfc1.data[track_lane][0];
    end else if (late_zero[1]) begin
      queued = 1'b0;
    end
    if (load_set_q) begin
      queued = load_value_q;
    end else if (load_zero_q) begin
      queued = 1'b0;
    end
  end

  // Tracked reads that missed, from their acceptance until the MRF dispatches
  // their tracked beat. The MRF half holds at most five instructions.
  logic [SOURCES-1:0] accept_track;
  logic accept_miss;
  logic [MISS_W-1:0] misses;
  logic [MISS_W-1:0] misses_next;

  always_comb begin
    issue_t inst;
    inst = operand.inst[0];
    for (int j = 0; j < SOURCES; j++) begin
      accept_track[j] = accept && inst.warp == track_warp && inst.mask[track_thread];
    end
    accept_track[0] &= inst.uop.rs1_en && inst.uop.rs1 == track_rd;
    accept_track[1] &= inst.uop.rs2_en && inst.uop.rs2 == track_rd;
    accept_track[2] &= inst.uop.rs3_en && inst.uop.rs3 == track_rd;
    accept_miss = |(accept_track & ~operand.hit[0]);
    misses_next = misses + MISS_W'(accept_miss) - MISS_W'(miss_dispatch);
  end

  // A push in the cycle of a read's acceptance is part of the queue that the
  // read searches (its data follows a cycle later), so a miss is checked
  // against the queued value a cycle after its acceptance, and the queue must
  // stay steady for pushes from the cycle after on
  logic [MISS_W-1:0] misses_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misses <= '0;
      misses_q <= '0;
    end else begin
      misses <= misses_next;
      misses_q <= misses;
    end
  end

  // Instructions of each warp between issue and acceptance. The scheduler
  // counts them in flight and short, so it neither flushes their warp nor
  // gives it a slot.
  logic [WARPS-1:0][1:0] in_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_r <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        in_r[w] <= in_r[w] + 2'(issue_fire && issue_warp == warp_t'(w))
                 - 2'(accept && operand.inst[0].warp == warp_t'(w));
      end
    end
  end

  // Scheduler and unit rules
  issue_t issue_inst_q;
  logic issue_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_inst_q <= '0;
      issue_held_q <= 1'b0;
    end else begin
      issue_inst_q <= issue_inst;
      issue_held_q <= issue_valid && !issue.ready[0];
    end
  end

  always_comb begin
    if (rst_n) begin
      // Issue holds its instruction until taken, and the scoreboard keeps
      // every use of the tracked register behind its writer
      assume (!issue_held_q || (issue_valid && issue_inst == issue_inst_q));
      if (issue_valid) begin
        assume (shape_ok(issue_inst));
        assume (!(flushing && issue_warp == flushing_warp));
        assume (!(issue_track && writer_busy && (reads_reg(issue_inst, track_rd)
                                                 || kills_reg(issue_inst, track_rd)
                                                 || writes_reg(issue_inst, track_rd))));
      end

      // A slot goes to a warp without one, and a warp is flushed or given a
      // slot only with its short-latency writer finished
      if (assign_req) begin
        assume (!bypass && !held[assign_slot] && !has_slot[assign_warp] && !flush_req);
        assume (!(flushing && flushing_warp == assign_warp));
        assume (!(issue_valid && issue_warp == assign_warp));
      end
      if (flush_req) begin
        assume (!flushing && has_slot[flush_warp] && !short_in_flight[flush_warp]);
        assume (!(flush_warp == track_warp && writer_busy && !writer_global));
        assume (!(issue_valid && issue_warp == flush_warp) && in_r[flush_warp] == '0);
      end

      // A warp is flushed only with no short-latency result in flight, so
      // only global-load data of the warp may arrive during its flush
      for (int p = 0; p < UNITS; p++) begin
        if (wb_valid[p] && !(p == 3 && wb_lsu_global)) begin
          assume (!(flush_req && wb_warp[p] == flush_warp));
          assume (!(flushing && wb_warp[p] == flushing_warp));
        end
      end

      // The scoreboard allows one writer of a register in flight, up to its
      // completion, so no other port holds a result of the register
      for (int p = 0; p < UNITS; p++) begin
        for (int q = 0; q < UNITS; q++) begin
          if (q < p) begin
            assume (!(wb_valid[p] && wb_valid[q] && wb_warp[p] == wb_warp[q]
                      && wb_rd[p] == wb_rd[q]));
          end
          if (q != p) begin
            assume (!(wb_valid[p] && other_port_holds[q][wb_warp[p]][wb_rd[p]]));
          end
        end
      end

      // Global-load data on the load-store port is marked as such, and the
      // tracked register's writer marks it exactly when it is a held load
      assume (!wb_lsu_global || (wb_valid[3] && wb_wr_en[3]));
      if (wb_writer[3]) begin
        assume (wb_lsu_global == (writer_global && wb_wr_en[3]));
      end

      // Only the writer writes the tracked register, beat by beat after it
      // left R2 and after every older tracked read was dispatched, because
      // the MRF dispatches a warp's instructions in issue order
      for (int p = 0; p < UNITS; p++) begin
        if (wb_writer[p]) begin
          assume (writer_busy && writer_accepted && !writer_closed && misses == '0 && wb_rd_en[p]);
          assume (int'(writer_unit) == p && wb_beat[p] == beat_t'(writer_written));
          assume (wb_fma_acc[p] == writer_fma && wb_mask[p] == writer_mask);
          if (writer_by_load) begin
            assume (!wb_wr_en[p] && wb_last[p] && 32'(writer_written) == BEATS);
          end else begin
            assume (wb_wr_en[p] && 32'(writer_written) < BEATS);
            assume (wb_last[p] == (32'(writer_written) == BEATS - 1));
          end
        end
        for (int q = 0; q < p; q++) begin
          assume (!(wb_writer[p] && wb_writer[q]));
        end
        assume (!(wb_writer[p] && load_writer));
      end
      if (load_writer) begin
        assume (writer_busy && writer_accepted && !writer_closed && writer_global && misses == '0);
        assume (load_beat == beat_t'(writer_written) && 32'(writer_written) < BEATS);
        assume (writer_written == '0 || writer_by_load);
        assume (load_mask == beat_mask_slice(writer_mask, load_beat));
      end

      // A dispatch follows the acceptance of a tracked read that missed
      assume (!miss_dispatch || misses != '0);
      assume (misses != MISS_W'((1 << MISS_W) - 1));
    end
  end

  // The control facts are proved on their own by the facts task and taken as
  // assumptions by the prove task, which proves the value invariants and the
  // properties. The fault task asserts everything.
`ifdef ABY_RFC_FACTS
`define ABY_RFC_FACT assert
`define ABY_RFC_DATA_OFF 1'b1
`elsif ABY_RFC_ALL
`define ABY_RFC_FACT assert
`define ABY_RFC_DATA_OFF 1'b0
`else
`define ABY_RFC_FACT assume
`define ABY_RFC_DATA_OFF 1'b0
`endif

  // Guarantees to the MRF part and the reads' values
  logic [SOURCES-1:0] read_live;
  logic [SOURCES-1:0] offer_src_en;
  reg_t [SOURCES-1:0] offer_src;

  assign offer_src_en = {operand.inst[0].uop.rs3_en, operand.inst[0].uop.rs2_en,
                         operand.inst[0].uop.rs1_en};
  assign offer_src = {operand.inst[0].uop.rs3, operand.inst[0].uop.rs2, operand.inst[0].uop.rs1};

  always_comb begin
    for (int j = 0; j < SOURCES; j++) begin
      read_live[j] = accept_track[j] && operand.inst[0].uop.pc[0];
    end
  end

  // A register that a refused offer missed, named by a push while it waits
  logic offer_held;
  logic [QUEUE_PORTS:0] push_of_held_miss;

  always_ff @(posedge clk) begin
    offer_held <= rst_n && operand.valid[0] && !operand.ready[0];
  end

  always_comb begin
    push_of_held_miss = '0;
    for (int j = 0; j < SOURCES; j++) begin
      if (offer_held && operand.valid[0] && offer_src_en[j] && !operand.hit[0][j]) begin
        push_of_held_miss[0] |= mrfwr_rfc0.valid && mrfwr_rfc0.warp == operand.inst[0].warp
                              && mrfwr_rfc0.rd == offer_src[j];
        push_of_held_miss[1] |= mrfwr_rfc1.valid && mrfwr_rfc1.warp == operand.inst[0].warp
                              && mrfwr_rfc1.rd == offer_src[j];
        push_of_held_miss[2] |= load_valid && load_warp == operand.inst[0].warp
                              && reg_t'(load_reg) == offer_src[j];
      end
    end
  end

  // The scoreboard keeps a global load's data off a register that a waiting
  // read missed
  always_comb begin
    if (rst_n) begin
      assume (!push_of_held_miss[2]);
    end
  end

  logic [SOURCES-1:0] miss_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_live_q <= '0;
    end else begin
      miss_live_q <= read_live & ~operand.hit[0];
    end
  end

`ifndef REACH
  for (genvar j = 0; j < SOURCES; j++) begin : g_source
    always_comb begin
      if (rst_n) begin
        hit_returns_latest: assert (`ABY_RFC_DATA_OFF || (!(read_live[j] && operand.hit[0][j])
                                    || operand.data[0][j][track_thread][0] == shadow));
        miss_returns_latest: assert (`ABY_RFC_DATA_OFF || (!miss_live_q[j] || queued == shadow));
      end
    end
    for (genvar i = 0; i < j; i++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          same_register_same_hit: assert (`ABY_RFC_DATA_OFF || (!(operand.valid[0] && offer_src_en[i] && offer_src_en[j]
                                            && offer_src[i] == offer_src[j]
                                            && operand.hit[0][i] != operand.hit[0][j])));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      held_miss_not_pushed: assert (`ABY_RFC_DATA_OFF || push_of_held_miss[1:0] == '0);
      push_on_credit: assert (`ABY_RFC_DATA_OFF || ((!mrfwr_rfc0.valid || credit_q[0])
                                                   && (!mrfwr_rfc1.valid || credit_q[1])));
      queue_steady_for_miss: assert (`ABY_RFC_DATA_OFF || (misses_q == '0 || queued == queued_q));
    end
  end
`endif

  // Invariants for the induction. Those that do not name the tracked thread
  // are asserted in aby_rfc_checker, aby_rfc_rstage_checker and
  // aby_rfc_tags_checker too. The bounded and reach tasks leave them out.
`ifdef REACH
`define ABY_RFC_INVARIANTS_OFF
`endif
`ifdef ABY_RFC_BOUNDED
`define ABY_RFC_INVARIANTS_OFF
`endif
  localparam int unsigned ENTRIES = RFC_ENTRIES;

  logic [RFC_SLOTS-1:0] own_valid;
  warp_t [RFC_SLOTS-1:0] own_warp;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_valid;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_dirty;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_pending;
  reg_t [RFC_SLOTS-1:0][ENTRIES-1:0] entry_tag;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] entry_dead;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] entry_filled;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][UNITS-1:0] entry_late;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_data;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_value;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_track;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_copy;

  assign own_valid = u_rfc.owner_valid;
  assign own_warp = u_rfc.owner;
  assign entry_valid = u_rfc.valid;
  assign entry_dirty = u_rfc.dirty;
  assign entry_pending = u_rfc.pending;
  assign entry_tag = u_rfc.tag;
  assign entry_dead = u_rfc.dead;
  assign entry_filled = u_rfc.filled;
  assign entry_late = u_rfc.late_port;

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot_view
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry_view
      assign entry_data[s][k] = u_rfc.u_data.g_slot[s].u_data.data[k][track_thread][0];
    end
  end

  // A DEAD hint of the tracked thread that has reached its R2 action, until
  // the next write
  logic dead_applied;
  issue_t r1_inst;
  issue_t r2_inst;
  logic r1_valid;
  logic r2_valid;
  logic r2_acted;

  assign r1_inst = u_rfc.u_rstage.r1_inst[0];
  assign r2_inst = u_rfc.r2_inst[0];
  assign r1_valid = u_rfc.r1_valid[0];
  assign r2_valid = u_rfc.r2_valid[0];
  assign r2_acted = u_rfc.u_rstage.r2_acted[0];

  // R2 entries not yet acted on
  logic r2_waits;
  rfc_slot_t r2_slot;
  logic r2_owned;
  rfc_entry_mask_t r2_named;

  always_comb begin
    r2_waits = r2_valid && !r2_acted;
    r2_slot = r2_inst.slot;
    r2_owned = r2_inst.has_slot && own_valid[r2_slot] && own_warp[r2_slot] == r2_inst.warp
             && !(u_rfc.flush_busy && u_rfc.flush_slot == r2_slot);
    r2_named = u_rfc.r2_merge_entry[0] | u_rfc.r2_load_entry[0];
    for (int j = 0; j < SOURCES; j++) begin
      r2_named = r2_named | u_rfc.u_rstage.r2_hit_entry[0][j] | u_rfc.r2_dead_entry[0][j];
    end
  end

  // Value of an entry's tracked thread, with a late allocation write landing
  // now, and the entries that hold the tracked register of the tracked warp
  always_comb begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        entry_value[s][k] = entry_data[s][k];
        for (int p = 0; p < UNITS; p++) begin
          if (entry_late[s][k][p] && u_rfc.late_threads[p][track_thread]) begin
            entry_value[s][k] = u_rfc.late_data[p][track_lane][0];
          end
        end
        entry_track[s][k] = own_valid[s] && own_warp[s] == track_warp && entry_valid[s][k]
                          && entry_tag[s][k] == track_rd;
        entry_copy[s][k] = entry_filled[s][k][track_thread] && (entry_track[s][k] || (r2_waits
                           && r2_inst.warp == track_warp && r2_slot == rfc_slot_t'(s)
                           && u_rfc.r2_merge_entry[0][k] && entry_tag[s][k] == track_rd));
      end
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead_applied <= 1'b0;
    end else begin
      if (u_rfc.r2_act[0] && r2_inst.warp == track_warp && kills_reg(r2_inst, track_rd)
          && r2_inst.mask[track_thread]) begin
        dead_applied <= 1'b1;
      end
      if (|w_track_write) begin
        dead_applied <= 1'b0;
      end
      if (load_fire && load_writer && load_beat == track_beat && load_mask[track_lane]) begin
        dead_applied <= 1'b0;
      end
    end
  end

  // Instructions as the harness issues them
  function automatic logic well_formed(issue_t inst);
    return shape_ok(inst) && inst.uop.is_mem == (inst.uop.unit == UNIT_LSU)
        && (!inst.uop.is_global_wr || (inst.uop.unit == UNIT_LSU && inst.uop.rd_en))
        && (!inst.uop.dead || !(inst.uop.rs1_en || inst.uop.rs2_en || inst.uop.rs3_en))
        && (inst.uop.dead || inst.uop.dead_en == '0);
  endfunction

  // Tracked uses in the R stages
  function automatic logic uses_track(issue_t inst);
    return inst.warp == track_warp && (reads_reg(inst, track_rd) || kills_reg(inst, track_rd)
                                       || writes_reg(inst, track_rd));
  endfunction

  function automatic logic reads_track(issue_t inst, int j);
    logic [SOURCES-1:0] en;
    reg_t [SOURCES-1:0] src;
    en = {inst.uop.rs3_en, inst.uop.rs2_en, inst.uop.rs1_en};
    src = {inst.uop.rs3, inst.uop.rs2, inst.uop.rs1};
    return inst.warp == track_warp && inst.mask[track_thread] && en[j] && src[j] == track_rd;
  endfunction

  // Scoreboard for every register: a result arrives only for a register that
  // no instruction between issue and acceptance names, and an instruction
  // issues only with no result of its registers held in a buffer
  function automatic logic names_reg(issue_t inst, warp_t warp, reg_t register);
    return inst.warp == warp && (reads_reg(inst, register) || kills_reg(inst, register)
                                 || writes_reg(inst, register));
  endfunction

  logic [WARPS-1:0][(1 << REG_SEL_W)-1:0] held_any;
  logic issue_names_held;
  logic r1_names_held;
  logic r2_names_held;

  always_comb begin
    held_any = '0;
    for (int p = 0; p < UNITS; p++) begin
      held_any = held_any | other_port_holds[p];
    end
    issue_names_held = 1'b0;
    r1_names_held = 1'b0;
    r2_names_held = 1'b0;
    for (int r = 0; r < (1 << REG_SEL_W); r++) begin
      if (names_reg(issue_inst, issue_inst.warp, reg_t'(r)) && held_any[issue_inst.warp][r]) begin
        issue_names_held = 1'b1;
      end
      if (r1_valid && names_reg(r1_inst, r1_inst.warp, reg_t'(r)) && held_any[r1_inst.warp][r]) begin
        r1_names_held = 1'b1;
      end
      if (r2_valid && names_reg(r2_inst, r2_inst.warp, reg_t'(r)) && held_any[r2_inst.warp][r]) begin
        r2_names_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < UNITS; p++) begin
        if (wb_valid[p]) begin
          assume (!(r1_valid && names_reg(r1_inst, wb_warp[p], reg_t'(wb_rd[p])))
                  && !(r2_valid && names_reg(r2_inst, wb_warp[p], reg_t'(wb_rd[p])))
                  && !(issue_valid && names_reg(issue_inst, wb_warp[p], reg_t'(wb_rd[p]))));
        end
      end
      assume (!(issue_valid && issue_names_held));
    end
  end

  logic r1_dead_hint;
  logic r2_dead_hint;
  logic r1_use;
  logic r2_use;
  logic r1_writer;
  logic r2_writer;
  logic r2_flush_wait;
  logic any_copy;
  logic live_copy;

  always_comb begin
    r1_dead_hint = r1_valid && r1_inst.warp == track_warp && kills_reg(r1_inst, track_rd)
                 && r1_inst.mask[track_thread];
    r2_dead_hint = r2_valid && !r2_acted && r2_inst.warp == track_warp
                 && kills_reg(r2_inst, track_rd) && r2_inst.mask[track_thread];
    r1_use = r1_valid && uses_track(r1_inst);
    r2_use = r2_valid && uses_track(r2_inst);
    r1_writer = r1_valid && r1_inst.warp == track_warp && writes_reg(r1_inst, track_rd);
    r2_writer = r2_valid && r2_inst.warp == track_warp && writes_reg(r2_inst, track_rd);
    r2_flush_wait = r2_inst.has_slot && u_rfc.flush_busy && u_rfc.flush_slot == r2_inst.slot;
    any_copy = |entry_copy;
    live_copy = 1'b0;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (entry_copy[s][k] && !entry_dead[s][k][track_thread]) begin
          live_copy = 1'b1;
        end
      end
    end
  end

  // A load that dropped the tracked thread's copy at R2 owes its value
  logic writer_owes;
  logic drop_now;

  always_comb begin
    drop_now = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (u_rfc.r2_act[0] && r2_writer && u_rfc.r2_load_entry[0][k] && !u_rfc.r2_load_spill[0]
          && entry_copy[r2_slot][k] && r2_inst.mask[track_thread]) begin
        drop_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_owes <= 1'b0;
    end else begin
      if (drop_now) begin
        writer_owes <= 1'b1;
      end
      if (|w_track_write) begin
        writer_owes <= 1'b0;
      end
      if (load_fire && load_writer && load_beat == track_beat && load_mask[track_lane]) begin
        writer_owes <= 1'b0;
      end
    end
  end

`ifndef ABY_RFC_INVARIANTS_OFF
  always_comb begin
    if (rst_n) begin
      // Harness model against the RFC
      model_flush: `ABY_RFC_FACT (flushing == (u_rfc.flush_busy || slot.flush_done)
                           && !(u_rfc.flush_busy && slot.flush_done) && (!u_rfc.flush_busy
                           || (own_valid[u_rfc.flush_slot] && own_warp[u_rfc.flush_slot] == flushing_warp
                               && !u_rfc.flush_drop && u_rfc.flush_index < 2'(ENTRIES)))
                           && (!slot.flush_done || (held[slot.flush_done_slot] && !own_valid[slot.flush_done_slot]
                               && holder_warp[slot.flush_done_slot] == flushing_warp)));
      flush_no_r: `ABY_RFC_FACT (!flushing || in_r[flushing_warp] == '0);
      flush_no_short: `ABY_RFC_FACT (!flushing || (!short_held[flushing_warp]
                                     && !(flushing_warp == track_warp && writer_busy && !writer_global)));
      r_names_nothing_held: `ABY_RFC_FACT (!r1_names_held && !r2_names_held);
      writes_after_misses: `ABY_RFC_FACT ((!(writer_busy && writer_written != '0) || misses == '0)
                                          && (!(|w_track_write) || misses == '0)
                                          && (!(push_lane[0] && !u_rfc.push_from_entry[0]) || misses == '0)
                                          && (!(push_lane[1] && !u_rfc.push_from_entry[1]) || misses == '0));
      push_entry_named: `ABY_RFC_FACT ((!(u_rfc.push_valid[0] && u_rfc.push_from_entry[0])
                                        || 32'(u_rfc.push_entry[0]) < ENTRIES)
                                       && (!(u_rfc.push_valid[1] && u_rfc.push_from_entry[1])
                                           || 32'(u_rfc.push_entry[1]) < ENTRIES));
      pins_registered: `ABY_RFC_FACT ((u_rfc.r2_pin[0] & ~u_rfc.pinned[r2_inst.slot]) == '0);
      offer_registered: `ABY_RFC_FACT (operand.valid[0] == (r2_valid && !r2_flush_wait
                                                         && !u_rfc.r2_load_spill[0]
                                                         && u_rfc.r2_merge_entry[0] == '0));
      model_bypass: `ABY_RFC_FACT ((!bypass || own_valid == '0) && (!u_rfc.bypass || bypass));

      r1_slot_current: `ABY_RFC_FACT (!(r1_valid && r1_inst.has_slot) || (has_slot[r1_inst.warp]
                                                                  && r1_inst.slot == slot_of[r1_inst.warp]));
      r2_slot_current: `ABY_RFC_FACT (!(r2_valid && r2_inst.has_slot) || (has_slot[r2_inst.warp]
                                                                  && r2_inst.slot == slot_of[r2_inst.warp]));
      r1_well_formed: `ABY_RFC_FACT (!r1_valid || well_formed(r1_inst));
      r2_well_formed: `ABY_RFC_FACT (!r2_valid || well_formed(r2_inst));

      // Tracked writer
      writer_in_r: `ABY_RFC_FACT ((r1_writer || r2_writer) == (writer_busy && !writer_accepted));
      writer_unsent: `ABY_RFC_FACT (!(writer_busy && !writer_accepted)
                             || (writer_written == '0 && !writer_by_load));
      writer_behind_uses: `ABY_RFC_FACT (!(writer_busy && writer_accepted) || !(r1_use || r2_use));
      writer_owes_value: `ABY_RFC_FACT (!writer_owes || (writer_busy && writer_mask[track_thread]
                                 && (writer_accepted || (r2_writer && r2_acted))
                                 && 32'(writer_taken) <= 32'(track_beat)));
      writer_r1_fields: `ABY_RFC_FACT (!r1_writer || (writer_unit == r1_inst.uop.unit && writer_mask == r1_inst.mask
                                               && writer_fma == r1_inst.uop.fma_acc
                                               && writer_global == r1_inst.uop.is_global_wr));
      writer_r2_fields: `ABY_RFC_FACT (!r2_writer || (writer_unit == r2_inst.uop.unit && writer_mask == r2_inst.mask
                                               && writer_fma == r2_inst.uop.fma_acc
                                               && writer_global == r2_inst.uop.is_global_wr));
      writer_load_named: `ABY_RFC_FACT (!(r2_writer && !r2_acted && r2_inst.uop.unit == UNIT_LSU)
                                 || (entry_track[r2_slot] & ~u_rfc.r2_load_entry[0]) == '0);
      writer_held_between: `ABY_RFC_FACT (!(writer_busy && writer_accepted && writer_global && writer_taken == 2'd1
                                     && !writer_by_load) || (entry_track & ~entry_pending) == '0);
      writer_shape: `ABY_RFC_FACT (!writer_busy || ((!writer_global || writer_unit == UNIT_LSU)
                                              && (!writer_fma || writer_unit == UNIT_FPU)
                                              && writer_mask != '0));
      writer_youngest: `ABY_RFC_FACT (!(r2_writer && r1_use));
      slotless_use_no_copy: `ABY_RFC_FACT (!((r1_use && !r1_inst.has_slot) || (r2_use && !r2_inst.has_slot))
                                    || entry_track == '0);
      writer_load_removed: `ABY_RFC_FACT (!(writer_busy && (writer_accepted || (r2_writer && r2_acted))
                                     && writer_unit == UNIT_LSU
                                     && (writer_taken == '0 || writer_by_load)) || entry_track == '0);
      writer_beats: `ABY_RFC_FACT (32'(writer_written) <= BEATS && (!writer_by_load || writer_global)
                                   && writer_taken <= writer_written
                                   && (!writer_by_load || (writer_written != '0 && writer_taken == writer_written))
                                   && (!writer_closed || 32'(writer_written) == BEATS));

      // Queue view of the tracked thread
      unwritten_is_zero: assert (`ABY_RFC_DATA_OFF || (row_written || (!queued_q && late_set == '0 && late_zero == '0
                                                 && !load_set_q && !load_zero_q)));
      queue_or_cache: assert (`ABY_RFC_DATA_OFF || (queued == shadow || dead_applied || live_copy || writer_owes
                                                   || (|push_lane)));
      dead_not_live: `ABY_RFC_FACT (!dead_applied || (!shadow_live && !live_copy));
      misses_see_queue: assert (`ABY_RFC_DATA_OFF || (misses == '0 || queued == shadow || dead_applied));
      load_push_value: assert (`ABY_RFC_DATA_OFF || (`ABY_RFC_DATA_OFF || (!load_set_q || load_value_q == shadow)));

      // Tracked reads in the R stages
      r1_live_read: `ABY_RFC_FACT (!(r1_use && r1_inst.uop.pc[0]) || !dead_applied);
      r2_live_read: `ABY_RFC_FACT (!(r2_use && r2_inst.uop.pc[0] && !r2_inst.uop.dead) || !dead_applied);
      r1_live_after_dead: `ABY_RFC_FACT (!(r1_use && r1_inst.uop.pc[0]) || !r2_dead_hint);
      dead_hint_not_live: `ABY_RFC_FACT (!(r1_dead_hint || r2_dead_hint) || !shadow_live);
      not_live_by_hint: `ABY_RFC_FACT (shadow_live || dead_applied || (r1_dead_hint && r1_inst.uop.pc[0])
                                || (r2_dead_hint && r2_inst.uop.pc[0]));
      dead_read_not_live: `ABY_RFC_FACT (!((r1_use && !r1_inst.uop.pc[0]) || (r2_use && !r2_inst.uop.pc[0]))
                                  || !shadow_live);
      r2_dead_read: `ABY_RFC_FACT (!(r2_use && !r2_inst.uop.pc[0] && !writes_reg(r2_inst, track_rd))
                            || dead_applied);
    end
  end

  // Input buffers: a ring of held results from the read place on, and the
  // tracked writer's beats in order behind those W has taken
  for (genvar p = 0; p < UNITS; p++) begin : g_inv_buffer
    logic [1:0] held_count;
    logic [1:0] tracked_count;

    always_comb begin
      held_count = '0;
      tracked_count = '0;
      for (int i = 0; i < PLACES; i++) begin
        held_count = held_count + 2'(buffer_valid[p][i]);
        tracked_count = tracked_count + 2'(buffer_valid[p][i] && buffer_result[p][i].wr_en
                                           && buffer_result[p][i].warp == track_warp
                                           && buffer_result[p][i].rd == track_rd);
      end
    end

    always_comb begin
      if (rst_n) begin
        buffer_places: `ABY_RFC_FACT (buffer_read[p] < 2'(PLACES) && buffer_write[p] < 2'(PLACES)
                                      && 32'(buffer_write[p]) == (32'(buffer_read[p]) + 32'(held_count)) % PLACES);
        buffer_tracked_count: `ABY_RFC_FACT (32'(tracked_count) == ((writer_busy && int'(writer_unit) == p)
                                              ? 32'(writer_written) - 32'(writer_taken) : 0));
      end
    end

    for (genvar i = 0; i < PLACES; i++) begin : g_place
      logic [1:0] offset;
      logic [1:0] ahead;
      logic tracked;
      rfc_result_t held;

      assign offset = 2'((i + PLACES - int'(buffer_read[p])) % PLACES);
      assign held = buffer_result[p][i];
      assign tracked = buffer_valid[p][i] && held.warp == track_warp && held.rd == track_rd
                     && (held.wr_en || held.rd_en);

      // Tracked beats ahead of this place
      always_comb begin
        ahead = '0;
        for (int m = 0; m < PLACES; m++) begin
          if (32'((m + PLACES - int'(buffer_read[p])) % PLACES) < 32'(offset) && buffer_valid[p][m]
              && buffer_result[p][m].wr_en && buffer_result[p][m].warp == track_warp
              && buffer_result[p][m].rd == track_rd) begin
            ahead = ahead + 1'b1;
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          buffer_ring: `ABY_RFC_FACT (buffer_valid[p][i] == (32'(offset) < 32'(held_count)) || held_count == 2'(PLACES));
          buffer_writer: `ABY_RFC_FACT (!tracked || (writer_busy && writer_accepted && int'(writer_unit) == p
                                        && held.mask == writer_mask && held.fma_acc == writer_fma && held.rd_en
                                        && held.global_load == (p == 3 && writer_global && held.wr_en)
                                        && (writer_by_load ? (!held.wr_en && held.last)
                                            : (held.wr_en && 32'(held.beat) == 32'(writer_taken) + 32'(ahead)
                                               && held.last == (32'(held.beat) == BEATS - 1)))));
        end
      end
    end
  end

  for (genvar p = 0; p < UNITS; p++) begin : g_inv_port_pair
    for (genvar q = p + 1; q < UNITS; q++) begin : g_other
      always_comb begin
        if (rst_n) begin
          buffers_one_writer: `ABY_RFC_FACT ((other_port_holds[p] & other_port_holds[q]) == '0);
        end
      end
    end
  end

  // The writer's completion reaches the scheduler a cycle after W takes its
  // last beat
  logic writer_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_finished <= 1'b0;
    end else begin
      writer_finished <= |(w_writer & {w_result[3].last, w_result[2].last, w_result[1].last,
                                       w_result[0].last});
    end
  end

  // Results of the tracked register held in the buffers
  logic [3:0] tracked_held;
  logic tracked_last_held;

  always_comb begin
    tracked_held = '0;
    tracked_last_held = 1'b0;
    for (int p = 0; p < UNITS; p++) begin
      for (int i = 0; i < PLACES; i++) begin
        if (buffer_valid[p][i] && buffer_result[p][i].warp == track_warp
            && buffer_result[p][i].rd == track_rd
            && (buffer_result[p][i].wr_en || buffer_result[p][i].rd_en)) begin
          tracked_held = tracked_held + 1'b1;
          tracked_last_held = tracked_last_held || buffer_result[p][i].last;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      writer_closing: `ABY_RFC_FACT ((writer_closed || (!tracked_last_held && !writer_finished))
                                     && (!(writer_busy && writer_closed) || tracked_last_held || writer_finished)
                                     && (!writer_closed || writer_busy || !writer_finished));
      writer_held_beats: `ABY_RFC_FACT ((!writer_finished || tracked_held == '0)
                                        && (!writer_by_load || tracked_held <= 4'd1));
      writer_completion: `ABY_RFC_FACT (writer_finished == writer_done && (!writer_finished
                                        || (writer_busy && writer_accepted && writer_taken == writer_written
                                            && 32'(writer_written) == BEATS)));
    end
  end

  // Instructions in the R stages
  for (genvar w = 0; w < WARPS; w++) begin : g_inv_warp
    always_comb begin
      if (rst_n) begin
        in_r_count: `ABY_RFC_FACT (32'(in_r[w]) == 32'(r1_valid && r1_inst.warp == warp_t'(w))
                                             + 32'(r2_valid && r2_inst.warp == warp_t'(w)));
      end
    end
  end

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_inv_slot
    always_comb begin
      if (rst_n) begin
        model_held: `ABY_RFC_FACT (held[s] == (own_valid[s] || (slot.flush_done && slot.flush_done_slot == rfc_slot_t'(s)))
                            && (!own_valid[s] || holder_warp[s] == own_warp[s]));
        slot_empty: `ABY_RFC_FACT (own_valid[s] || (entry_valid[s] == '0 && entry_pending[s] == '0
                                             && entry_late[s] == '0));
        walked_entries: `ABY_RFC_FACT (!(u_rfc.flush_busy && u_rfc.flush_slot == rfc_slot_t'(s))
                                || entry_pending[s] == '0);
      end
    end
    for (genvar t = s + 1; t < RFC_SLOTS; t++) begin : g_other
      always_comb begin
        if (rst_n) begin
          owner_unique: `ABY_RFC_FACT (!(own_valid[s] && own_valid[t] && own_warp[s] == own_warp[t]));
        end
      end
    end
    for (genvar k = 0; k < ENTRIES; k++) begin : g_inv_entry
      always_comb begin
        if (rst_n) begin
          valid_dirty: `ABY_RFC_FACT (!entry_valid[s][k] || entry_dirty[s][k]);
          late_valid: `ABY_RFC_FACT (entry_late[s][k] == '0 || (entry_valid[s][k] && (entry_late[s][k] & (entry_late[s][k] - 1'b1)) == '0));
          walked_entry: `ABY_RFC_FACT (!(u_rfc.flush_busy && u_rfc.flush_slot == rfc_slot_t'(s)
                                  && rfc_entry_t'(k) < u_rfc.flush_index)
                                || (!entry_valid[s][k] && entry_late[s][k] == '0));
          copy_value: assert (`ABY_RFC_DATA_OFF || (!entry_copy[s][k] || entry_value[s][k] == shadow));
          dead_copy: `ABY_RFC_FACT (!(entry_copy[s][k] && entry_dead[s][k][track_thread]) || dead_applied);
          track_late: `ABY_RFC_FACT (!(entry_track[s][k] && entry_late[s][k] != '0)
                              || (writer_busy && writer_accepted && writer_taken != '0
                                  && !writer_by_load && (entry_pending[s][k] == (writer_taken == 2'd1))));
          track_pending: `ABY_RFC_FACT (!(entry_track[s][k] && entry_pending[s][k])
                                 || (writer_busy && writer_accepted && writer_taken == 2'd1));
        end
      end
      for (genvar m = k + 1; m < ENTRIES; m++) begin : g_other
        always_comb begin
          if (rst_n) begin
            tag_unique: `ABY_RFC_FACT (!(entry_valid[s][k] && entry_valid[s][m]
                                  && entry_tag[s][k] == entry_tag[s][m]));
          end
        end
      end
    end
  end

  for (genvar j = 0; j < SOURCES; j++) begin : g_inv_source
    always_comb begin
      if (rst_n) begin
        r2_held_value: assert (`ABY_RFC_DATA_OFF || (!(r2_valid && reads_track(r2_inst, j)
                                 && u_rfc.r2_hit[0][j])
                               || u_rfc.u_rstage.r2_data[0][j][track_thread][0] == shadow));
        r2_miss_owed: `ABY_RFC_FACT (!(r2_valid && reads_track(r2_inst, j) && u_rfc.u_rstage.r2_hit_entry[0][j] == '0)
                              || !writer_owes);
      end
    end
    for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_copy_slot
      for (genvar k = 0; k < ENTRIES; k++) begin : g_copy_entry
        always_comb begin
          if (rst_n) begin
            r2_miss_copy: `ABY_RFC_FACT (!(r2_valid && r2_inst.warp == track_warp && offer_src_en[j]
                                    && offer_src[j] == track_rd
                                    && u_rfc.u_rstage.r2_hit_entry[0][j] == '0 && entry_track[s][k])
                                  || (!r2_acted && rfc_slot_t'(s) == r2_slot
                                      && (u_rfc.r2_merge_entry[0][k]
                                          || (u_rfc.r2_load_spill[0] && u_rfc.r2_load_entry[0][k]))));
          end
        end
      end
    end
    always_comb begin
      if (rst_n) begin
        r2_dead_names_copy: `ABY_RFC_FACT (!(r2_waits && r2_inst.warp == track_warp && r2_inst.uop.dead
                                      && r2_inst.uop.dead_en[j] && offer_src[j] == track_rd)
                                    || (entry_track[r2_slot] & ~u_rfc.r2_dead_entry[0][j]) == '0);
      end
    end
    for (genvar i = 0; i < j; i++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          r2_same_register: `ABY_RFC_FACT (!(r2_valid && offer_src_en[i] && offer_src_en[j]
                                      && offer_src[i] == offer_src[j])
                                    || u_rfc.u_rstage.r2_hit_entry[0][i] == u_rfc.u_rstage.r2_hit_entry[0][j]);
        end
      end
    end
  end

  // Entries that R2 has still to act on belong to its warp's slot and hold
  // the registers the instruction names
  always_comb begin
    if (rst_n) begin
      r2_entries_owned: `ABY_RFC_FACT (!r2_waits || r2_named == '0 || r2_owned);
      r2_acted_pushed: `ABY_RFC_FACT (!(r2_valid && r2_acted) || (u_rfc.r2_merge_entry[0] == '0
                                                          && !u_rfc.r2_load_spill[0]));
      r2_spill_named: `ABY_RFC_FACT (!u_rfc.r2_load_spill[0] || u_rfc.r2_load_entry[0] != '0);
    end
  end

  for (genvar k = 0; k < ENTRIES; k++) begin : g_inv_r2_entry
    always_comb begin
      if (rst_n) begin
        r2_load_tag: `ABY_RFC_FACT (!(r2_waits && u_rfc.r2_load_entry[0][k])
                             || ((!entry_valid[r2_slot][k] || entry_tag[r2_slot][k] == r2_inst.uop.rd)
                                 && (!u_rfc.r2_load_spill[0] || entry_valid[r2_slot][k])
                                 && r2_inst.uop.unit == UNIT_LSU && r2_inst.uop.rd_en));
        r2_load_keeps_live: `ABY_RFC_FACT (!(r2_waits && u_rfc.r2_load_entry[0][k] && entry_track[r2_slot][k]
                                      && entry_filled[r2_slot][k][track_thread]
                                      && !entry_dead[r2_slot][k][track_thread]
                                      && !r2_inst.mask[track_thread])
                                    || u_rfc.r2_load_spill[0]);
        r2_merge_tag: `ABY_RFC_FACT (!(r2_waits && u_rfc.r2_merge_entry[0][k])
                              || ((entry_valid[r2_slot][k] || u_rfc.r2_load_entry[0][k]) && (
                                  (offer_src_en[0] && entry_tag[r2_slot][k] == offer_src[0])
                                  || (offer_src_en[1] && entry_tag[r2_slot][k] == offer_src[1])
                                  || (offer_src_en[2] && entry_tag[r2_slot][k] == offer_src[2]))));
      end
    end
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      always_comb begin
        if (rst_n) begin
          r2_hit_tag: `ABY_RFC_FACT (!(r2_waits && u_rfc.u_rstage.r2_hit_entry[0][j][k])
                              || (entry_valid[r2_slot][k] && offer_src_en[j]
                                  && entry_tag[r2_slot][k] == offer_src[j]
                                  && (r2_inst.mask & ~entry_filled[r2_slot][k]) == '0
                                  && !u_rfc.r2_merge_entry[0][k]
                                  && !(u_rfc.r2_load_spill[0] && u_rfc.r2_load_entry[0][k])));
          r2_dead_tag: `ABY_RFC_FACT (!(r2_waits && u_rfc.r2_dead_entry[0][j][k])
                               || (entry_valid[r2_slot][k] && r2_inst.uop.dead
                                   && r2_inst.uop.dead_en[j] && entry_tag[r2_slot][k] == offer_src[j]));
        end
      end
    end
  end

  // Pushes of the tracked thread's value at the push stage and on the ports

  for (genvar q = 0; q < QUEUE_PORTS; q++) begin : g_inv_push
    always_comb begin
      if (rst_n) begin
        push_value: assert (`ABY_RFC_DATA_OFF || (!push_lane[q] || (u_rfc.push_from_entry[q]
            ? entry_data[u_rfc.push_slot[q]][u_rfc.push_entry[q]] == shadow
            : u_rfc.u_queue.push_result[q][track_lane][0] == shadow)
            || (misses == '0 && (live_copy || (q == 0 && push_lane[1])))));
        sent_value_latest: assert (`ABY_RFC_DATA_OFF || (!late_set[q] || sent_value[q] == shadow
                                                        || (misses_q == '0 && (live_copy || (|push_lane)
                                                                               || (q == 0 && late_set[1])))));
      end
    end
  end
`endif

  // Reachability of the cases the proof is for
  localparam int unsigned WALK_PUSHES = RFC_ENTRIES * BEATS;
  localparam int unsigned FLUSH_COUNT_W = $clog2(WALK_PUSHES + 1);

  logic [1:0] flush_pushes;
  logic [FLUSH_COUNT_W-1:0] walk_writes;
  logic walk_met_full;
  logic wrote_partial;
  logic wrote_load;
  logic wrote_held;
  logic flushed_deep;
  logic evicted;
  logic merged;
  logic killed;

  always_comb begin
    flush_pushes[0] = queue_fire[0] && mrfwr_rfc0.cause == MRFWR_FLUSH && mrfwr_rfc0.warp == track_warp;
    flush_pushes[1] = queue_fire[1] && mrfwr_rfc1.cause == MRFWR_FLUSH && mrfwr_rfc1.warp == track_warp;
  end

  // The last pushes of a walk leave their registers after the walk ends
  logic walk_ended;
  logic walk_deep;

  assign walk_deep = walk_ended && 32'(walk_writes) == WALK_PUSHES && walk_met_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_writes <= '0;
      walk_met_full <= 1'b0;
      walk_ended <= 1'b0;
      wrote_partial <= 1'b0;
      wrote_load <= 1'b0;
      wrote_held <= 1'b0;
      flushed_deep <= 1'b0;
      evicted <= 1'b0;
      merged <= 1'b0;
      killed <= 1'b0;
    end else begin
      if (flush_fire && slot.flush_ready) begin
        walk_writes <= '0;
        walk_met_full <= 1'b0;
        walk_ended <= 1'b0;
      end else begin
        if (32'(walk_writes) < WALK_PUSHES) begin
          walk_writes <= walk_writes + FLUSH_COUNT_W'(flush_pushes[0]) + FLUSH_COUNT_W'(flush_pushes[1]);
        end
        if (flushing && flushing_warp == track_warp) begin
          walk_met_full <= walk_met_full || !queue_ready[0];
        end
        if (slot.flush_done && flushing_warp == track_warp) begin
          walk_ended <= 1'b1;
        end
      end
      if (walk_deep) begin
        flushed_deep <= 1'b1;
      end
      for (int q = 0; q < QUEUE_PORTS; q++) begin
        if (queue_fire[q] && queue_track[q]) begin
          if (q == 0 ? mrfwr_rfc0.cause == MRFWR_EVICT : mrfwr_rfc1.cause == MRFWR_EVICT) begin
            evicted <= 1'b1;
          end
          if (q == 0 ? mrfwr_rfc0.cause == MRFWR_SPILL : mrfwr_rfc1.cause == MRFWR_SPILL) begin
            merged <= 1'b1;
          end
        end
      end
      if (issue_fire && issue_track && kills_reg(issue_inst, track_rd)) begin
        killed <= 1'b1;
      end
      for (int p = 0; p < UNITS; p++) begin
        if (wb_writer[p] && wb_fire[p] && wb_wr_en[p]) begin
          wrote_partial <= !(&writer_mask);
          wrote_load <= 1'b0;
          wrote_held <= p == 3 && wb_lsu_global;
          flushed_deep <= 1'b0;
          evicted <= 1'b0;
          merged <= 1'b0;
        end
      end
      if (load_fire && load_writer) begin
        wrote_partial <= !(&writer_mask);
        wrote_load <= 1'b1;
        wrote_held <= 1'b0;
        flushed_deep <= 1'b0;
        evicted <= 1'b0;
        merged <= 1'b0;
      end
    end
  end

  localparam int unsigned REACH_POINTS = 10;

  logic read_hit;
  logic read_miss;
  logic [REACH_POINTS-1:0] reach;

  always_comb begin
    read_hit = |(read_live & operand.hit[0]) && shadow;
    read_miss = |(read_live & ~operand.hit[0]) && shadow;
    reach[0] = walk_deep;
    reach[1] = read_hit && !wrote_load;
    reach[2] = read_miss && flushed_deep;
    reach[3] = (read_hit || read_miss) && wrote_partial;
    reach[4] = read_miss && evicted;
    reach[5] = read_miss && merged;
    reach[6] = read_miss && wrote_load;
    reach[7] = (read_hit || read_miss) && wrote_held;
    reach[8] = (read_hit || read_miss) && killed;
    reach[9] = read_miss && bypass;
  end

`ifdef GUIDE
  // A narrower environment for finding a planted fault's trace quickly. One
  // warp does everything, so every guided trace is also a trace of the full
  // environment.
  always_comb begin
    if (rst_n) begin
      assume (track_warp == '0 && track_reg == REG_SEL_W'(1) && track_thread == '0 && !bypass);
      assume (issue_warp == '0 && assign_warp == '0 && flush_warp == '0 && load_warp == '0);
      assume (wb_warp == '0 && !issue_dead && !issue_fma_acc && operand_ready && load_ready);
    end
  end
`endif

`ifdef REACH
  always_comb begin
    if (rst_n) begin
      unreached: assert (!reach[`REACH]);
    end
  end
`endif

endmodule
