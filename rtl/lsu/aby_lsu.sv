// Load-store unit. An instruction is gathered and checked on every active
// thread first, and only then do its shared threads go to the banks and its
// global threads to the coalescer, both at once. Shared results are written
// back by this instruction's own completion. Global loads and atomics hold a
// tag on the return path and complete from there when their last line is in.
module aby_lsu
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.unit ctx,
    aby_exec_if.unit exec,
    aby_wb_if.unit wb,
    aby_mrfwr_if.src mrfwr,
    aby_dmem_if.lsu dmem,
    aby_lsu_sched_if.lsu sched,
    aby_fault_if.src fault,
    aby_count_if.lsu count
);

  localparam int unsigned WORD_ADDR_W = $clog2(SMEM_BYTES / 4);

  // Address generation and checks
  logic gathered;
  logic gather_taken;
  mem_inst_t cur;
  lsu_op_e cur_op;
  logic cur_load;
  logic cur_store;
  logic cur_fence;
  mask_t lane_shared;
  mask_t lane_global;
  logic check_fault;
  logic [4:0] fault_lane;
  fault_e fault_cause;
  logic [THREADS-1:0][WORD_ADDR_W-1:0] smem_word;
  logic [THREADS-1:0][1:0] smem_byte;

  aby_lsu_agen u_agen (
      .clk        (clk),
      .rst_n      (rst_n),
      .exec       (exec),
      .ctx        (ctx),
      .gathered   (gathered),
      .take       (gather_taken),
      .cur        (cur),
      .cur_op     (cur_op),
      .cur_load   (cur_load),
      .cur_store  (cur_store),
      .cur_fence  (cur_fence),
      .lane_shared(lane_shared),
      .lane_global(lane_global),
      .check_fault(check_fault),
      .fault_lane (fault_lane),
      .fault_cause(fault_cause),
      .smem_word  (smem_word),
      .smem_byte  (smem_byte)
  );

  // Current instruction
  typedef enum logic [2:0] {
    CUR_IDLE,
    CUR_CHECK,
    CUR_FENCE_WAIT,
    CUR_RUN,
    CUR_DATA,
    CUR_COMPLETE,
    CUR_HANDOFF
  } cur_e;

  cur_e state;
  logic needs_tag;
  logic start_access;
  logic has_shared;
  mask_t lane_global_q;
  logic tag_free_found;
  logic [LSU_TAG_W-1:0] tag_free;
  logic warp_busy;
  logic smem_idle;
  logic smem_done;
  logic smem_replay;
  warp_data_t smem_result;
  logic smem_finished;
  logic coalesce_idle;
  logic coalesce_line_sent;
  logic coalesce_last_sent;
  logic coalesce_finished;
  logic handoff_taken;
  logic wb_take_cur;
  logic wb_hold_cur;

  assign gather_taken = gathered && (state == CUR_IDLE);
  assign needs_tag = cur_fence || (!cur_store && (|lane_global));
  assign start_access = smem_idle && coalesce_idle
      && ((state == CUR_CHECK && !check_fault && !cur_fence) || (state == CUR_FENCE_WAIT && !warp_busy))
      && (!needs_tag || tag_free_found);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CUR_IDLE;
    end else begin
      unique case (state)
        CUR_IDLE: begin
          if (gathered) begin
            state <= CUR_CHECK;
          end
        end
        CUR_CHECK: begin
          if (check_fault) begin
            state <= CUR_COMPLETE;
          end else if (cur_fence) begin
            state <= CUR_FENCE_WAIT;
          end else if (start_access) begin
            state <= CUR_RUN;
          end
        end
        CUR_FENCE_WAIT: begin
          if (start_access) begin
            state <= CUR_RUN;
          end
        end
        CUR_RUN: begin
          if (smem_finished && coalesce_finished) begin
            if (needs_tag) begin
              state <= (has_shared && !cur_store) ? CUR_HANDOFF : CUR_IDLE;
            end else if (cur_store || !has_shared) begin
              state <= CUR_COMPLETE;
            end else begin
              state <= CUR_DATA;
            end
          end
        end
        CUR_DATA: begin
          if (wb_take_cur && wb.last) begin
            state <= CUR_IDLE;
          end
        end
        CUR_COMPLETE: begin
          if (wb_take_cur) begin
            state <= CUR_IDLE;
          end
        end
        CUR_HANDOFF: begin
          if (handoff_taken) begin
            state <= CUR_IDLE;
          end
        end
        default: state <= CUR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_access) begin
      has_shared <= |lane_shared;
      lane_global_q <= lane_global;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smem_finished <= 1'b0;
      coalesce_finished <= 1'b0;
    end else if (start_access) begin
      smem_finished <= !(|lane_shared);
      coalesce_finished <= !(|lane_global) && !cur_fence;
    end else begin
      if (smem_done) begin
        smem_finished <= 1'b1;
      end
      if (coalesce_last_sent) begin
        coalesce_finished <= 1'b1;
      end
    end
  end

  // Checks reported once per instruction, even while a start waits for a tag
  logic check_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || gather_taken) begin
      check_sent <= 1'b0;
    end else if (state == CUR_CHECK) begin
      check_sent <= 1'b1;
    end
  end

  assign sched.check_valid = (state == CUR_CHECK) && !check_sent;
  assign sched.check_warp  = cur.inst.warp;
  assign sched.check_fault = check_fault;
  assign sched.check_long  = check_fault || needs_tag || cur_store || !(|lane_shared);

  // Shared memory and atomics
  aby_lsu_smem u_smem (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_access && (|lane_shared)),
      .start_op   (cur_op),
      .start_mask (lane_shared),
      .start_word (smem_word),
      .start_byte (smem_byte),
      .start_data (cur.data),
      .start_data2(cur.data2),
      .idle       (smem_idle),
      .done       (smem_done),
      .result     (smem_result),
      .replay     (smem_replay)
  );

  // Global coalescer
  aby_lsu_coalesce u_coalesce (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_access && (|lane_global || cur_fence)),
      .start_kind (cur_fence ? DMEM_FENCE : cur_store ? DMEM_STORE : cur_load ? DMEM_LOAD : DMEM_ATOMIC),
      .start_op(cur_op),
      .start_warp(cur.inst.warp),
      .start_tag(DMEM_TAG_W'(tag_free)),
      .start_mask(lane_global),
      .start_addr(cur.addr),
      .start_data(cur.data),
      .start_data2(cur.data2),
      .idle(coalesce_idle),
      .line_sent(coalesce_line_sent),
      .last_sent(coalesce_last_sent),
      .req_valid(dmem.req_valid),
      .req_ready(dmem.req_ready),
      .req_kind(dmem.req_kind),
      .req_op(dmem.req_op),
      .req_warp(dmem.req_warp),
      .req_tag(dmem.req_tag),
      .req_line(dmem.req_line),
      .req_mask(dmem.req_mask),
      .req_offset(dmem.req_offset),
      .req_data(dmem.req_data),
      .req_data2(dmem.req_data2)
  );

  assign count.smem_replay = smem_replay;

  // Global return path
  done_t alloc_done;
  logic [THREADS-1:0][1:0] alloc_byte;
  logic done_valid;
  done_t done_head;
  logic bus_error;
  warp_t bus_error_warp;
  logic [31:0] bus_error_pc;

  always_comb begin
    alloc_done = '{
        warp: cur.inst.warp,
        seq: cur.inst.seq,
        pc: cur.inst.uop.pc,
        mask: cur.inst.mask,
        rd: cur.inst.uop.rd,
        rd_en: cur.inst.uop.rd_en && !cur_fence,
        rd_fp: cur.inst.uop.rd_fp
    };
    // Shared threads arrive already extracted, and offset zero leaves them unchanged
    for (int l = 0; l < THREADS; l++) begin
      alloc_byte[l] = lane_shared[l] ? 2'b00 : cur.addr[l][1:0];
    end
  end

  aby_lsu_return u_return (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (start_access && needs_tag),
      .alloc_done    (alloc_done),
      .alloc_op      (cur_op),
      .alloc_byte    (alloc_byte),
      .free_found    (tag_free_found),
      .free_tag      (tag_free),
      .query_warp    (cur.inst.warp),
      .warp_busy     (warp_busy),
      .line_sent     (needs_tag && coalesce_line_sent),
      .lines_done    (needs_tag && coalesce_last_sent && !(has_shared && !cur_store)),
      .handoff_valid (state == CUR_HANDOFF),
      .handoff_mask  (cur.inst.mask & ~lane_global_q),
      .handoff_data  (smem_result),
      .handoff_taken (handoff_taken),
      .resp_valid    (dmem.resp_valid),
      .resp_ready    (dmem.resp_ready),
      .resp_tag      (LSU_TAG_W'(dmem.resp_tag)),
      .resp_mask     (dmem.resp_mask),
      .resp_data     (dmem.resp_data),
      .resp_err      (dmem.resp_err),
      .miss_valid    (dmem.miss_valid),
      .miss_tag      (LSU_TAG_W'(dmem.miss_tag)),
      .warp_killed   (ctx.warp_killed),
      .mrfwr         (mrfwr),
      .mark_valid    (sched.mark_valid),
      .mark_warp     (sched.mark_warp),
      .mark_rd       (sched.mark_rd),
      .done_valid    (done_valid),
      .done_head     (done_head),
      .done_ready    (wb.ready && !wb_hold_cur),
      .bus_error     (bus_error),
      .bus_error_warp(bus_error_warp),
      .bus_error_pc  (bus_error_pc)
  );

  // Write-back: global completions first, then the current instruction
  beat_t data_beat;
  logic  cur_wb_valid;
  logic  wb_pick_done;

  // A refused beat of the current instruction keeps the port until it is
  // taken, because a global completion queued during the stall would
  // otherwise replace it while valid is high.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_hold_cur <= 1'b0;
    end else begin
      wb_hold_cur <= cur_wb_valid && !wb_pick_done && !wb.ready;
    end
  end

  assign cur_wb_valid = (state == CUR_COMPLETE) || (state == CUR_DATA);
  assign wb_pick_done = done_valid && !wb_hold_cur;
  assign wb_take_cur  = !wb_pick_done && cur_wb_valid && wb.ready;
  assign sched.done_long = (wb_pick_done && wb.ready) || (wb_take_cur && state == CUR_COMPLETE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_beat <= '0;
    end else if (wb_take_cur && state == CUR_DATA) begin
      data_beat <= wb.last ? '0 : data_beat + 1'b1;
    end
  end

  always_comb begin
    wb.valid   = done_valid || cur_wb_valid;
    wb.fma_acc = 1'b0;
    if (wb_pick_done) begin
      wb.warp = done_head.warp;
      wb.seq = done_head.seq;
      wb.pc = done_head.pc;
      wb.mask = done_head.mask;
      wb.rd = done_head.rd;
      wb.rd_en = done_head.rd_en;
      wb.rd_fp = done_head.rd_fp;
      wb.wr_en = 1'b0;
      wb.beat = beat_t'(BEATS - 1);
      wb.last = 1'b1;
      wb.data = '0;
    end else begin
      wb.warp = cur.inst.warp;
      wb.seq = cur.inst.seq;
      wb.pc = cur.inst.uop.pc;
      wb.mask = cur.inst.mask;
      wb.rd = cur.inst.uop.rd;
      wb.rd_en = cur.inst.uop.rd_en;
      wb.rd_fp = cur.inst.uop.rd_fp;
      wb.wr_en = (state == CUR_DATA) && cur.inst.uop.rd_en && !ctx.warp_killed[cur.inst.warp];
      wb.beat = (state == CUR_DATA) ? data_beat : beat_t'(BEATS - 1);
      wb.last = (state == CUR_COMPLETE) || (data_beat == beat_t'(BEATS - 1));
      wb.data = smem_result[int'(wb.beat)*LANES+:LANES];
    end
  end

  // Faults: address checks first, a bus error waits a cycle if they collide
  logic bus_fault_pending;
  warp_t bus_fault_warp;
  logic [31:0] bus_fault_pc;
  logic check_fault_now;

  assign check_fault_now = (state == CUR_CHECK) && check_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_fault_pending <= 1'b0;
    end else if (bus_error) begin
      bus_fault_pending <= 1'b1;
    end else if (!check_fault_now) begin
      bus_fault_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bus_error) begin
      bus_fault_warp <= bus_error_warp;
      bus_fault_pc   <= bus_error_pc;
    end
  end

  assign fault.valid = check_fault_now || bus_fault_pending;
  assign fault.cause = check_fault_now ? fault_cause : FAULT_BUS;
  assign fault.pc = check_fault_now ? cur.inst.uop.pc : bus_fault_pc;
  assign fault.lane = check_fault_now ? fault_lane : '0;
  assign fault.warp_valid = 1'b1;
  assign fault.warp = check_fault_now ? cur.inst.warp : bus_fault_warp;

endmodule
