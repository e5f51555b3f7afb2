// Load-store unit: address checks, shared memory and the global coalescer.
// Beats of an instruction are gathered, every active lane is checked, and only
// then do the shared lanes go to the banks and the global lanes to the
// coalescer, both at once. Global loads and atomics keep a tag entry that
// counts their lines, write their data to the MRF write queue as lines return
// and complete on write-back when the last line is in.
module aby_lsu
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.unit ctx,
    aby_exec_if.unit exec,
    aby_wb_if.unit wb,
    aby_mrfwr_if.src mrfwr,
    aby_dmem_if.lsu dmem,
    aby_lsu_sched_if.lsu sched,
    aby_fault_if.src fault
);

  localparam int unsigned WORD_ADDR_W = $clog2(SMEM_BYTES / 4);
  localparam int unsigned TAGS = 32;
  localparam int unsigned TAG_INDEX_W = $clog2(TAGS);
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_PTR_W = $clog2(DONE_DEPTH);

  // Instruction being gathered and the one being processed
  typedef struct packed {
    issue_t inst;
    warp_data_t addr;
    warp_data_t data;
    warp_data_t data2;
  } mem_inst_t;

  // Completion of a global instruction
  typedef struct packed {
    warp_t warp;
    seq_t seq;
    logic [31:0] pc;
    mask_t mask;
    reg_t rd;
    logic rd_en;
    logic rd_fp;
  } done_t;

  function automatic logic is_load_op(lsu_op_e op);
    return (op == LSU_LB) || (op == LSU_LH) || (op == LSU_LW) || (op == LSU_LBU) || (op == LSU_LHU);
  endfunction

  function automatic logic is_store_op(lsu_op_e op);
    return (op == LSU_SB) || (op == LSU_SH) || (op == LSU_SW);
  endfunction

  function automatic word_t extract(lsu_op_e op, word_t value, logic [1:0] offset);
    logic [ 7:0] byte_value;
    logic [15:0] half_value;
    byte_value = value[offset*8+:8];
    half_value = value[offset[1]*16+:16];
    unique case (op)
      LSU_LB:  return {{24{byte_value[7]}}, byte_value};
      LSU_LBU: return {24'd0, byte_value};
      LSU_LH:  return {{16{half_value[15]}}, half_value};
      LSU_LHU: return {16'd0, half_value};
      default: return value;
    endcase
  endfunction

  // Gather
  logic gather_taken;
  mask_t lane_global_q;
  logic shared_resp_taken;
  logic wb_take_cur;
  logic gather_valid;
  mem_inst_t gather;
  lsu_op_e exec_op;
  logic exec_amo;
  logic [31:0] exec_offset;

  assign exec_op = lsu_op_e'(exec.inst.uop.op);
  assign exec_amo = !is_load_op(exec_op) && !is_store_op(exec_op) && (exec_op != LSU_FENCE);
  assign exec_offset = exec_amo ? 32'd0 : exec.inst.uop.imm;
  assign exec.ready = !gather_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
    end else if (exec.valid && exec.ready && exec.beat == beat_t'(BEATS - 1)) begin
      gather_valid <= 1'b1;
    end else if (gather_taken) begin
      gather_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (exec.valid && exec.ready) begin
      gather.inst <= exec.inst;
      for (int l = 0; l < LANES; l++) begin
        gather.addr[int'(exec.beat)*LANES+l]  <= exec.a[l] + exec_offset;
        gather.data[int'(exec.beat)*LANES+l]  <= exec.b[l];
        gather.data2[int'(exec.beat)*LANES+l] <= exec.c[l];
      end
    end
  end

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
  mem_inst_t cur;
  lsu_op_e cur_op;
  logic cur_load;
  logic cur_store;
  logic cur_fence;
  logic [2:0] cur_size;

  assign gather_taken = gather_valid && (state == CUR_IDLE);
  assign cur_op = lsu_op_e'(cur.inst.uop.op);
  assign cur_load = is_load_op(cur_op);
  assign cur_store = is_store_op(cur_op);
  assign cur_fence = (cur_op == LSU_FENCE);
  assign cur_size = (cur_op == LSU_LB || cur_op == LSU_LBU || cur_op == LSU_SB) ? 3'd1
      : (cur_op == LSU_LH || cur_op == LSU_LHU || cur_op == LSU_SH) ? 3'd2 : 3'd4;

  // Address checks on every active lane
  mask_t lane_shared;
  mask_t lane_global;
  mask_t lane_misaligned;
  mask_t lane_window;
  logic check_fault;
  logic [4:0] fault_lane;
  fault_e fault_cause;

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic shared;
      shared = cur.addr[l] < SHARED_WINDOW;
      lane_misaligned[l] = cur.inst.mask[l] && !cur_fence
          && ((cur_size == 3'd2 && cur.addr[l][0]) || (cur_size == 3'd4 && cur.addr[l][1:0] != 2'b00));
      lane_window[l] = cur.inst.mask[l] && !cur_fence
          && (shared ? (cur.addr[l] >= 32'(ctx.kparam.smem_bytes))
                     : (cur.addr[l] < ctx.kparam.glob_base || cur.addr[l] >= ctx.kparam.glob_limit));
      lane_shared[l] = cur.inst.mask[l] && !cur_fence && shared;
      lane_global[l] = cur.inst.mask[l] && !cur_fence && !shared;
    end
    fault_lane  = '0;
    fault_cause = FAULT_NONE;
    for (int l = THREADS - 1; l >= 0; l--) begin
      if (lane_misaligned[l] || lane_window[l]) begin
        fault_lane  = 5'(l);
        fault_cause = lane_misaligned[l] ? FAULT_MISALIGNED : FAULT_WINDOW;
      end
    end
  end
  assign check_fault = |(lane_misaligned | lane_window);

  // Shared word addresses at the CTA's base
  logic [THREADS-1:0][WORD_ADDR_W-1:0] smem_word;
  logic [THREADS-1:0][1:0] smem_byte;
  logic [WORD_ADDR_W+1:0] cta_base;

  assign cta_base = (WORD_ADDR_W + 2)'(ctx.cta_smem_base[ctx.warp_cta[cur.inst.warp]]);

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic [WORD_ADDR_W+1:0] byte_addr;
      byte_addr = (WORD_ADDR_W + 2)'(cta_base) + cur.addr[l][WORD_ADDR_W+1:0];
      smem_word[l] = byte_addr[WORD_ADDR_W+1:2];
      smem_byte[l] = byte_addr[1:0];
    end
  end

  // Tag table of global loads, atomics and fences
  logic [TAGS-1:0] tag_valid;
  logic [TAGS-1:0][COUNT_W-1:0] tag_count;
  logic [TAGS-1:0] tag_sent;
  done_t [TAGS-1:0] tag_done;
  lsu_op_e [TAGS-1:0] tag_op;
  logic [TAGS-1:0][THREADS-1:0][1:0] tag_byte;
  logic tag_free_found;
  logic [TAG_INDEX_W-1:0] tag_free;
  logic [TAG_INDEX_W-1:0] cur_tag;
  logic warp_busy;

  always_comb begin
    tag_free_found = 1'b0;
    tag_free = '0;
    warp_busy = 1'b0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_valid[t]) begin
        tag_free_found = 1'b1;
        tag_free = TAG_INDEX_W'(t);
      end
      if (tag_valid[t] && tag_done[t].warp == cur.inst.warp) begin
        warp_busy = 1'b1;
      end
    end
  end

  // Start of the accesses once the checks have passed
  logic needs_tag;
  logic start_access;
  logic smem_idle;
  logic smem_done;
  logic smem_replay;
  warp_data_t smem_result;
  logic smem_finished;
  logic coalesce_idle;
  logic coalesce_line_sent;
  logic coalesce_last_sent;
  logic coalesce_finished;
  logic has_shared;

  assign needs_tag = cur_fence || (!cur_store && (|lane_global));
  assign start_access = smem_idle && coalesce_idle && ((state == CUR_CHECK && !check_fault && !cur_fence) || (state == CUR_FENCE_WAIT && !warp_busy))
      && (!needs_tag || tag_free_found);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CUR_IDLE;
    end else begin
      unique case (state)
        CUR_IDLE: begin
          if (gather_valid) begin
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
          if (shared_resp_taken) begin
            state <= CUR_IDLE;
          end
        end
        default: state <= CUR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (gather_taken) begin
      cur <= gather;
    end
    if (start_access) begin
      cur_tag <= tag_free;
      has_shared <= |lane_shared;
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

  // Checks reported once per instruction
  assign sched.check_valid  = (state == CUR_CHECK);
  assign sched.check_warp   = cur.inst.warp;
  assign sched.check_fault  = check_fault;
  assign sched.check_global = !check_fault && (|lane_global || cur_fence);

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

  aby_lsu_coalesce u_coalesce (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_access && (|lane_global || cur_fence)),
      .start_kind  (cur_fence ? DMEM_FENCE : cur_store ? DMEM_STORE : cur_load ? DMEM_LOAD : DMEM_ATOMIC),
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

  // Replays of shared passes, read by the testbench
  logic [31:0] smem_replays;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smem_replays <= '0;
    end else if (smem_replay) begin
      smem_replays <= smem_replays + 1'b1;
    end
  end

  // Response stage: a returned line, or the shared lanes of a mixed instruction
  logic shared_resp_valid;
  logic resp_busy;
  logic [TAG_INDEX_W-1:0] resp_tag;
  mask_t resp_mask;
  warp_data_t resp_data;
  logic resp_err;
  beat_t resp_beat;
  logic resp_beat_has_lanes;
  logic resp_last_beat;
  logic resp_finish;
  logic resp_count_done;
  logic done_full;
  logic resp_killed;

  assign shared_resp_valid = (state == CUR_HANDOFF);
  assign shared_resp_taken = shared_resp_valid && !resp_busy;
  assign dmem.resp_ready   = !resp_busy && !shared_resp_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_busy <= 1'b0;
    end else if (shared_resp_taken || (dmem.resp_valid && dmem.resp_ready)) begin
      resp_busy <= 1'b1;
    end else if (resp_finish) begin
      resp_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_resp_taken) begin
      resp_tag  <= cur_tag;
      resp_mask <= cur.inst.mask & ~lane_global_q;
      resp_data <= smem_result;
      resp_err  <= 1'b0;
      resp_beat <= '0;
    end else if (dmem.resp_valid && dmem.resp_ready) begin
      resp_tag  <= TAG_INDEX_W'(dmem.resp_tag);
      resp_mask <= dmem.resp_mask;
      resp_data <= dmem.resp_data;
      resp_err  <= dmem.resp_err;
      resp_beat <= '0;
    end else if (resp_busy && (!resp_beat_has_lanes || mrfwr.ready || resp_killed) && !resp_last_beat) begin
      resp_beat <= resp_beat + 1'b1;
    end
  end

  // Global lanes of the current instruction, kept for the handoff

  always_ff @(posedge clk) begin
    if (start_access) begin
      lane_global_q <= lane_global;
    end
  end

  // A destination of x0 writes nothing, since warp register 0 holds the thread index
  assign resp_beat_has_lanes = tag_done[resp_tag].rd_en && (|resp_mask[int'(resp_beat)*LANES+:LANES]);
  assign resp_last_beat = (resp_beat == beat_t'(BEATS - 1));
  assign resp_killed = ctx.warp_killed[tag_done[resp_tag].warp];
  assign resp_count_done = (tag_count[resp_tag] == COUNT_W'(1)) && tag_sent[resp_tag];
  assign resp_finish = resp_busy && resp_last_beat && (!resp_beat_has_lanes || mrfwr.ready || resp_killed)
      && !(resp_count_done && done_full);

  // MRF write queue
  always_comb begin
    mrfwr.valid = resp_busy && resp_beat_has_lanes && !resp_killed && !(resp_last_beat && resp_count_done && done_full);
    mrfwr.warp = tag_done[resp_tag].warp;
    mrfwr.rd = tag_done[resp_tag].rd;
    mrfwr.seq = tag_done[resp_tag].seq;
    mrfwr.beat = resp_beat;
    mrfwr.mask = resp_mask[int'(resp_beat)*LANES+:LANES];
    for (int l = 0; l < LANES; l++) begin
      mrfwr.data[l] = extract(
        tag_op[resp_tag],
        resp_data[int'(resp_beat)*LANES+l],
        tag_byte[resp_tag][int'(resp_beat)*LANES+l]
      );
    end
  end

  // Tag table updates
  logic [TAG_INDEX_W-1:0] miss_index;
  logic count_up;
  logic mark_sent;

  assign count_up = needs_tag && (coalesce_line_sent || shared_resp_taken);
  assign mark_sent = needs_tag && ((coalesce_last_sent && !(has_shared && !cur_store)) || shared_resp_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
      tag_count <= '0;
      tag_sent  <= '0;
    end else begin
      if (start_access && needs_tag) begin
        tag_valid[tag_free] <= 1'b1;
        tag_count[tag_free] <= '0;
        tag_sent[tag_free]  <= 1'b0;
      end
      if (!(count_up && resp_finish && cur_tag == resp_tag)) begin
        if (count_up) begin
          tag_count[cur_tag] <= tag_count[cur_tag] + 1'b1;
        end
        if (resp_finish) begin
          tag_count[resp_tag] <= tag_count[resp_tag] - 1'b1;
        end
      end
      if (mark_sent) begin
        tag_sent[cur_tag] <= 1'b1;
      end
      if (resp_finish && resp_count_done) begin
        tag_valid[resp_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_access && needs_tag) begin
      tag_done[tag_free] <= '{
          warp: cur.inst.warp,
          seq: cur.inst.seq,
          pc: cur.inst.uop.pc,
          mask: cur.inst.mask,
          rd: cur.inst.uop.rd,
          rd_en: cur.inst.uop.rd_en && !cur_fence,
          rd_fp: cur.inst.uop.rd_fp
      };
      tag_op[tag_free] <= cur_op;
      for (int l = 0; l < THREADS; l++) begin
        // Shared lanes arrive already extracted, and offset zero leaves them unchanged
        tag_byte[tag_free][l] <= lane_shared[l] ? 2'b00 : cur.addr[l][1:0];
      end
    end
  end

  // Long-latency marks from L1 misses
  assign miss_index = TAG_INDEX_W'(dmem.miss_tag);
  assign sched.mark_valid = dmem.miss_valid && tag_valid[miss_index] && tag_done[miss_index].rd_en;
  assign sched.mark_warp = tag_done[miss_index].warp;
  assign sched.mark_rd = tag_done[miss_index].rd;

  // Completions of global instructions
  done_t [DONE_DEPTH-1:0] done_entry;
  logic [DONE_DEPTH-1:0] done_valid;
  logic [DONE_PTR_W-1:0] done_head;
  logic [DONE_PTR_W-1:0] done_tail;
  logic done_push;
  logic done_pop;

  assign done_full = done_valid[done_tail];
  assign done_push = resp_finish && resp_count_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= '0;
      done_head  <= '0;
      done_tail  <= '0;
    end else begin
      if (done_push) begin
        done_valid[done_tail] <= 1'b1;
        done_tail <= done_tail + 1'b1;
      end
      if (done_pop) begin
        done_valid[done_head] <= 1'b0;
        done_head <= done_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_entry[done_tail] <= tag_done[resp_tag];
    end
  end

  // Write-back: global completions first, then the current instruction
  beat_t data_beat;
  logic  cur_wb_valid;

  assign cur_wb_valid = (state == CUR_COMPLETE) || (state == CUR_DATA);
  assign done_pop = done_valid[done_head] && wb.ready;
  assign wb_take_cur = !done_valid[done_head] && cur_wb_valid && wb.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_beat <= '0;
    end else if (wb_take_cur && state == CUR_DATA) begin
      data_beat <= wb.last ? '0 : data_beat + 1'b1;
    end
  end

  always_comb begin
    wb.valid   = done_valid[done_head] || cur_wb_valid;
    wb.fma_acc = 1'b0;
    if (done_valid[done_head]) begin
      wb.warp = done_entry[done_head].warp;
      wb.seq = done_entry[done_head].seq;
      wb.pc = done_entry[done_head].pc;
      wb.mask = done_entry[done_head].mask;
      wb.rd = done_entry[done_head].rd;
      wb.rd_en = done_entry[done_head].rd_en;
      wb.rd_fp = done_entry[done_head].rd_fp;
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
    end else if (resp_finish && resp_err) begin
      bus_fault_pending <= 1'b1;
    end else if (!check_fault_now) begin
      bus_fault_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_finish && resp_err) begin
      bus_fault_warp <= tag_done[resp_tag].warp;
      bus_fault_pc   <= tag_done[resp_tag].pc;
    end
  end

  assign fault.valid = check_fault_now || bus_fault_pending;
  assign fault.cause = check_fault_now ? fault_cause : FAULT_BUS;
  assign fault.pc = check_fault_now ? cur.inst.uop.pc : bus_fault_pc;
  assign fault.lane = check_fault_now ? fault_lane : '0;
  assign fault.warp_valid = 1'b1;
  assign fault.warp = check_fault_now ? cur.inst.warp : bus_fault_warp;

endmodule
