// Load-store unit. Stages G, K and Q gather and check an instruction without
// stalling, so the scheduler gets the check a fixed time after acceptance. Q
// then pushes the instruction into an in-order shared queue, an in-order
// global queue with a return tag, or both, and each queue drains at its own
// pace. Dispatch is held back only when a queue or the tags could not take
// every instruction in G and Q plus one more.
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

  localparam int unsigned SHARED_COUNT_W = $clog2(SHARED_QUEUE_DEPTH + 1);
  localparam int unsigned GLOBAL_COUNT_W = $clog2(GLOBAL_QUEUE_DEPTH + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(LSU_TAGS + 1);

  // Stages G, K and Q
  logic accept_open;
  logic g_valid;
  logic q_valid;
  mem_inst_t q_inst;
  lsu_op_e q_op;
  mask_t q_shared;
  mask_t q_global;
  logic q_fault;
  logic q_long;
  logic [4:0] q_fault_lane;
  fault_e q_fault_cause;
  logic q_killed;
  smem_words_t q_word;
  lane_bytes_t q_byte;
  logic [LINE_ADDR_W-1:0] q_first_line;
  mask_t q_first_mask;

  aby_lsu_agen u_agen (
      .clk          (clk),
      .rst_n        (rst_n),
      .exec         (exec),
      .ctx          (ctx),
      .accept_open  (accept_open),
      .g_valid      (g_valid),
      .q_valid      (q_valid),
      .q_inst       (q_inst),
      .q_op         (q_op),
      .q_shared     (q_shared),
      .q_global     (q_global),
      .q_fault      (q_fault),
      .q_long       (q_long),
      .q_fault_lane (q_fault_lane),
      .q_fault_cause(q_fault_cause),
      .q_killed     (q_killed),
      .q_word       (q_word),
      .q_byte       (q_byte),
      .q_first_line (q_first_line),
      .q_first_mask (q_first_mask)
  );

  // Routing at Q
  logic q_clean;
  logic q_fence;
  logic q_store;
  logic q_load;
  logic q_has_shared;
  logic q_has_global;
  logic to_global;
  logic to_shared;

  assign q_clean = !q_fault && !q_killed;
  assign q_fence = (q_op == LSU_FENCE);
  assign q_store = is_store_op(q_op);
  assign q_load = is_load_op(q_op);
  assign q_has_shared = |q_shared;
  assign q_has_global = |q_global;
  assign to_global = q_clean && (q_fence || q_has_global);
  assign to_shared = !(q_clean && !q_fence && q_has_global && !q_has_shared);

  assign sched.check_valid = q_valid;
  assign sched.check_warp  = q_inst.inst.warp;
  assign sched.check_fault = q_fault;
  assign sched.check_long  = q_long;

  // Places for the instructions in G and Q and one more
  logic [SHARED_COUNT_W-1:0] shared_count;
  logic [GLOBAL_COUNT_W-1:0] global_count;
  logic [TAG_COUNT_W-1:0] tags_used;
  logic q_takes_shared;
  logic q_takes_global;

  assign q_takes_shared = q_valid && to_shared;
  assign q_takes_global = q_valid && to_global;
  assign accept_open =
      (int'(shared_count) + int'(q_takes_shared) + int'(g_valid) < SHARED_QUEUE_DEPTH)
      && (int'(global_count) + int'(q_takes_global) + int'(g_valid) < GLOBAL_QUEUE_DEPTH)
      && (int'(tags_used) + int'(q_takes_global) + int'(g_valid) < LSU_TAGS);

  // Queue entries
  lsu_tag_t free_tag;
  shared_entry_t shared_push;
  global_entry_t global_push;
  done_t q_done;

  always_comb begin
    q_done = '{
        warp: q_inst.inst.warp,
        seq: q_inst.inst.seq,
        pc: q_inst.inst.uop.pc,
        mask: q_inst.inst.mask,
        rd: q_inst.inst.uop.rd,
        rd_en: q_inst.inst.uop.rd_en && !q_fence,
        rd_fp: q_inst.inst.uop.rd_fp
    };

    shared_push.done = q_done;
    shared_push.op = q_op;
    shared_push.done_long = q_long;
    shared_push.has_data = q_clean && q_has_shared && !q_store;
    shared_push.to_return = to_global;
    shared_push.tag = free_tag;
    shared_push.lanes = q_clean ? q_shared : '0;
    shared_push.word = q_word;
    shared_push.byte_offset = q_byte;
    shared_push.data = q_inst.data;
    shared_push.data2 = q_inst.data2;

    global_push.kind = q_fence ? DMEM_FENCE : q_store ? DMEM_STORE : q_load ? DMEM_LOAD : DMEM_ATOMIC;
    global_push.op = q_op;
    global_push.warp = q_inst.inst.warp;
    global_push.tag = free_tag;
    global_push.lanes = q_global;
    global_push.first_line = q_first_line;
    global_push.first_mask = q_first_mask;
    global_push.first_last = (q_global & ~q_first_mask) == '0;
    global_push.addr = q_inst.addr;
    // AMOCAS sends its compare value as data and its swap value as data2
    global_push.data = (q_op == LSU_AMOCAS) ? q_inst.data2 : q_inst.data;
    global_push.data2 = q_inst.data;
  end

  // Shared queue and pipeline
  shared_entry_t shared_head;
  shared_entry_t shared_second;
  logic shared_pop;

  aby_lsu_fifo #(
      .WIDTH($bits(shared_entry_t)),
      .DEPTH(SHARED_QUEUE_DEPTH)
  ) u_shared_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (q_takes_shared),
      .push_data(shared_push),
      .pop      (shared_pop),
      .head     (shared_head),
      .second   (shared_second),
      .count    (shared_count)
  );

  logic result_free;
  result_index_t result_next;
  logic result_alloc;
  logic result_write_valid;
  result_index_t result_write_index;
  mask_t result_write_mask;
  warp_data_t result_write_data;
  logic result_commit;
  logic smem_replay;

  aby_lsu_smem u_smem (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (shared_count != '0),
      .head       (shared_head),
      .pop        (shared_pop),
      .result_free(result_free),
      .result_next(result_next),
      .alloc      (result_alloc),
      .write_valid(result_write_valid),
      .write_index(result_write_index),
      .write_mask (result_write_mask),
      .write_data (result_write_data),
      .commit     (result_commit),
      .replay     (smem_replay)
  );

  assign count.smem_replay = smem_replay;

  logic out_valid;
  done_t out_done;
  logic out_long;
  logic out_has_data;
  logic out_to_return;
  lsu_tag_t out_tag;
  mask_t out_lanes;
  warp_data_t out_data;
  logic out_pop;

  aby_lsu_result u_result (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (result_alloc),
      .alloc_entry  (shared_head),
      .free         (result_free),
      .next         (result_next),
      .write_valid  (result_write_valid),
      .write_index  (result_write_index),
      .write_mask   (result_write_mask),
      .write_data   (result_write_data),
      .commit       (result_commit),
      .out_valid    (out_valid),
      .out_done     (out_done),
      .out_long     (out_long),
      .out_has_data (out_has_data),
      .out_to_return(out_to_return),
      .out_tag      (out_tag),
      .out_lanes    (out_lanes),
      .out_data     (out_data),
      .out_pop      (out_pop)
  );

  // Global queue and coalescer
  global_entry_t global_head;
  global_entry_t global_second;
  logic global_pop;
  logic line_sent;
  lsu_tag_t sent_tag;
  logic sent_counts;
  logic sent_last;

  aby_lsu_fifo #(
      .WIDTH($bits(global_entry_t)),
      .DEPTH(GLOBAL_QUEUE_DEPTH)
  ) u_global_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (q_takes_global),
      .push_data(global_push),
      .pop      (global_pop),
      .head     (global_head),
      .second   (global_second),
      .count    (global_count)
  );

  aby_lsu_coalesce u_coalesce (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (global_count != '0),
      .head        (global_head),
      .second_valid(global_count > GLOBAL_COUNT_W'(1)),
      .second      (global_second),
      .pop         (global_pop),
      .line_sent   (line_sent),
      .sent_tag    (sent_tag),
      .sent_counts (sent_counts),
      .sent_last   (sent_last),
      .req_valid   (dmem.req_valid),
      .req_ready   (dmem.req_ready),
      .req_kind    (dmem.req_kind),
      .req_op      (dmem.req_op),
      .req_warp    (dmem.req_warp),
      .req_tag     (dmem.req_tag),
      .req_line    (dmem.req_line),
      .req_mask    (dmem.req_mask),
      .req_offset  (dmem.req_offset),
      .req_data    (dmem.req_data),
      .req_data2   (dmem.req_data2)
  );

  // Return path
  lane_bytes_t alloc_byte;
  logic handoff_valid;
  logic handoff_taken;
  logic done_valid;
  done_t done_head;
  logic done_held;
  warp_data_t held_data;
  logic done_ready;
  logic bus_error;
  logic bus_fault_pending;
  warp_t bus_error_warp;
  logic [31:0] bus_error_pc;
  logic [THREAD_W-1:0] bus_error_lane;
  logic miss_mark_valid;
  warp_t miss_mark_warp;
  reg_t miss_mark_rd;

  // Shared threads arrive already extracted, and offset zero leaves them unchanged
  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      alloc_byte[l] = q_shared[l] ? 2'b00 : q_inst.addr[l][1:0];
    end
  end

  assign handoff_valid = out_valid && out_to_return;

  // A global load whose active threads sit on one line can return through
  // write-back into the RFC. Under bypass it keeps the MRF path, so the
  // bypass reference run is not changed by it.
  logic q_single;

  assign q_single = q_load && !to_shared && q_inst.inst.uop.rd_en && global_push.first_last
      && !ctx.rfc_bypass;

  aby_lsu_return u_return (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (q_takes_global),
      .alloc_done    (q_done),
      .alloc_op      (q_op),
      .alloc_byte    (alloc_byte),
      .alloc_shared  (to_shared),
      .alloc_single  (q_single),
      .free_tag      (free_tag),
      .tags_used     (tags_used),
      .line_sent     (line_sent),
      .sent_tag      (sent_tag),
      .sent_counts   (sent_counts),
      .sent_last     (sent_last),
      .handoff_valid (handoff_valid),
      .handoff_tag   (out_tag),
      .handoff_mask  (out_has_data ? out_lanes : '0),
      .handoff_data  (out_data),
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
      .mark_valid    (miss_mark_valid),
      .mark_warp     (miss_mark_warp),
      .mark_rd       (miss_mark_rd),
      .done_valid    (done_valid),
      .done_head     (done_head),
      .done_held     (done_held),
      .held_data     (held_data),
      .done_ready    (done_ready),
      .fault_pending (bus_fault_pending),
      .bus_error     (bus_error),
      .bus_error_warp(bus_error_warp),
      .bus_error_pc  (bus_error_pc),
      .bus_error_lane(bus_error_lane)
  );

  // Write-back, alternating between shared and tagged completions. A held
  // global result leaves in BEATS beats like a shared result, and its last
  // beat is the completion.
  logic shared_offer;
  logic pick_global;
  logic hold_shared;
  logic hold_global;
  logic prefer_global;
  beat_t out_beat;
  beat_t global_beat;
  logic shared_take;
  logic global_take;
  logic wb_take;

  assign shared_offer = out_valid && !out_to_return;
  assign pick_global = done_valid && !hold_shared && (out_beat == '0)
      && (!shared_offer || hold_global || prefer_global || (global_beat != '0));
  assign wb_take = wb.valid && wb.ready;
  assign shared_take = wb_take && !pick_global;
  assign global_take = wb_take && pick_global;
  assign done_ready = wb.ready && pick_global && wb.last;
  assign out_pop = (shared_take && wb.last) || handoff_taken;
  // Write-back reports a completion a few cycles after its last beat, and
  // hands a long-latency one back in the cycle it reaches the scheduler
  assign sched.done_long = wb.retire_long;
  assign sched.done_long_warp = wb.retire_warp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_shared <= 1'b0;
      hold_global <= 1'b0;
      prefer_global <= 1'b0;
      out_beat <= '0;
      global_beat <= '0;
    end else begin
      hold_shared <= wb.valid && !wb.ready && !pick_global;
      hold_global <= wb.valid && !wb.ready && pick_global;
      if (wb_take && wb.last) begin
        prefer_global <= !pick_global;
      end
      if (shared_take && out_has_data) begin
        out_beat <= wb.last ? '0 : out_beat + 1'b1;
      end
      if (global_take && done_held) begin
        global_beat <= wb.last ? '0 : global_beat + 1'b1;
      end
    end
  end

  always_comb begin
    wb.valid   = pick_global || shared_offer;
    wb.fma_acc = 1'b0;
    wb.long_done = pick_global || out_long;
    if (pick_global) begin
      wb.warp  = done_head.warp;
      wb.seq   = done_head.seq;
      wb.pc    = done_head.pc;
      wb.mask  = done_head.mask;
      wb.rd    = done_head.rd;
      wb.rd_en = done_head.rd_en;
      wb.rd_fp = done_head.rd_fp;
      wb.wr_en = done_held && done_head.rd_en && !ctx.warp_killed[done_head.warp];
      wb.global_load = done_held;
      wb.beat  = done_held ? global_beat : beat_t'(BEATS - 1);
      wb.last  = !done_held || (global_beat == beat_t'(BEATS - 1));
      wb.data  = held_data[int'(wb.beat)*LANES+:LANES];
    end else begin
      wb.warp  = out_done.warp;
      wb.seq   = out_done.seq;
      wb.pc    = out_done.pc;
      wb.mask  = out_done.mask;
      wb.rd    = out_done.rd;
      wb.rd_en = out_done.rd_en;
      wb.rd_fp = out_done.rd_fp;
      wb.wr_en = out_has_data && out_done.rd_en && !ctx.warp_killed[out_done.warp];
      wb.global_load = 1'b0;
      wb.beat  = out_has_data ? out_beat : beat_t'(BEATS - 1);
      wb.last  = !out_has_data || (out_beat == beat_t'(BEATS - 1));
      wb.data  = out_data[int'(wb.beat)*LANES+:LANES];
    end
  end

  // Miss marks toward the scheduler, from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched.mark_valid <= 1'b0;
    end else begin
      sched.mark_valid <= miss_mark_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (miss_mark_valid) begin
      sched.mark_warp <= miss_mark_warp;
      sched.mark_rd   <= miss_mark_rd;
    end
  end

  // Faults: address checks first, a bus error waits for a free cycle
  warp_t bus_fault_warp;
  logic [31:0] bus_fault_pc;
  logic [THREAD_W-1:0] bus_fault_lane;
  logic check_fault_now;

  assign check_fault_now = q_valid && q_fault;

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
      bus_fault_lane <= bus_error_lane;
    end
  end

  assign fault.valid = check_fault_now || bus_fault_pending;
  assign fault.cause = check_fault_now ? q_fault_cause : FAULT_BUS;
  assign fault.pc = check_fault_now ? q_inst.inst.uop.pc : bus_fault_pc;
  assign fault.lane = check_fault_now ? q_fault_lane : bus_fault_lane;
  assign fault.warp_valid = 1'b1;
  assign fault.warp = check_fault_now ? q_inst.inst.warp : bus_fault_warp;

endmodule
