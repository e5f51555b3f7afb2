// Address generation and checks. The beats of an instruction are gathered
// with base plus offset per thread, then handed to the current-instruction
// register, where every active thread is classed as shared or global and
// checked for alignment and for its window. Shared threads also get their
// word and byte in the banks at the CTA's base.
module aby_lsu_agen
  import aby_pkg::*;
  import aby_lsu_pkg::*;
#(
    localparam int unsigned WORD_ADDR_W = $clog2(SMEM_BYTES / 4)
) (
    input logic            clk,
    input logic            rst_n,
          aby_exec_if.unit exec,
          aby_ctx_if.unit  ctx,

    output logic gathered,
    input  logic take,

    output mem_inst_t                                cur,
    output lsu_op_e                                  cur_op,
    output logic                                     cur_load,
    output logic                                     cur_store,
    output logic                                     cur_fence,
    output mask_t                                    lane_shared,
    output mask_t                                    lane_global,
    output logic                                     check_fault,
    output logic      [        4:0]                  fault_lane,
    output fault_e                                   fault_cause,
    output logic      [THREADS-1:0][WORD_ADDR_W-1:0] smem_word,
    output logic      [THREADS-1:0][            1:0] smem_byte
);

  // Gather
  mem_inst_t gather;
  lsu_op_e exec_op;
  logic exec_amo;
  logic [31:0] exec_offset;

  assign exec_op = lsu_op_e'(exec.inst.uop.op);
  assign exec_amo = !is_load_op(exec_op) && !is_store_op(exec_op) && (exec_op != LSU_FENCE);
  assign exec_offset = exec_amo ? 32'd0 : exec.inst.uop.imm;
  assign exec.ready = !gathered && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gathered <= 1'b0;
    end else if (exec.valid && exec.ready && exec.beat == beat_t'(BEATS - 1)) begin
      gathered <= 1'b1;
    end else if (take) begin
      gathered <= 1'b0;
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
  logic [2:0] cur_size;

  always_ff @(posedge clk) begin
    if (take) begin
      cur <= gather;
    end
  end

  assign cur_op = lsu_op_e'(cur.inst.uop.op);
  assign cur_load = is_load_op(cur_op);
  assign cur_store = is_store_op(cur_op);
  assign cur_fence = (cur_op == LSU_FENCE);
  assign cur_size = (cur_op == LSU_LB || cur_op == LSU_LBU || cur_op == LSU_SB) ? 3'd1
      : (cur_op == LSU_LH || cur_op == LSU_LHU || cur_op == LSU_SH) ? 3'd2 : 3'd4;

  // Checks on every active thread
  mask_t lane_misaligned;
  mask_t lane_window;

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
  end

  // Lowest faulting lane and its cause
  mask_t fault_first;

  assign check_fault = |(lane_misaligned | lane_window);
  assign fault_first = first_thread(lane_misaligned | lane_window);
  assign fault_lane  = thread_number(fault_first);
  assign fault_cause = !check_fault ? FAULT_NONE
      : (|(fault_first & lane_misaligned)) ? FAULT_MISALIGNED : FAULT_WINDOW;

  // Shared words at the CTA's base
  logic [WORD_ADDR_W+1:0] cta_base;

  assign cta_base = (WORD_ADDR_W + 2)'(ctx.cta_smem_base[ctx.warp_cta[cur.inst.warp]]);

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic [WORD_ADDR_W+1:0] byte_addr;
      byte_addr = cta_base + cur.addr[l][WORD_ADDR_W+1:0];
      smem_word[l] = byte_addr[WORD_ADDR_W+1:2];
      smem_byte[l] = byte_addr[1:0];
    end
  end

endmodule
