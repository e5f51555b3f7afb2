// Address generation and checks, stages G, K and Q. G gathers the beats of an
// instruction with base plus offset per thread, K classes every active thread
// as shared or global and checks it, and Q holds the result for the scheduler
// and the queues. None of the three stalls, so Q follows the last beat by
// exactly LSU_CHECK_LATENCY cycles.
module aby_lsu_agen
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          aby_exec_if.unit exec,
          aby_ctx_if.unit  ctx,
    input logic            accept_open,

    output logic g_valid,

    output logic                               q_valid,
    output mem_inst_t                          q_inst,
    output lsu_op_e                            q_op,
    output mask_t                              q_shared,
    output mask_t                              q_global,
    output logic                               q_fault,
    output logic                               q_long,
    output logic                  [       4:0] q_fault_lane,
    output fault_e                             q_fault_cause,
    output logic                               q_killed,
    output smem_words_t                        q_word,
    output lane_bytes_t                        q_byte,
    output logic                  [LINE_ADDR_W-1:0] q_first_line,
    output mask_t                              q_first_mask
);

  // Gather
  mem_inst_t gather;
  lsu_op_e exec_op;
  logic exec_amo;
  logic [31:0] exec_offset;
  logic exec_take;
  logic last_beat_taken;
  logic gathering;

  assign exec_op = lsu_op_e'(exec.inst.uop.op);
  assign exec_amo = !is_load_op(exec_op) && !is_store_op(exec_op) && (exec_op != LSU_FENCE);
  assign exec_offset = exec_amo ? 32'd0 : exec.inst.uop.imm;
  assign exec.ready = rst_n && (gathering || accept_open);
  assign exec_take = exec.valid && exec.ready;
  assign last_beat_taken = exec_take && (exec.beat == beat_t'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gathering <= 1'b0;
      g_valid   <= 1'b0;
    end else begin
      if (last_beat_taken) begin
        gathering <= 1'b0;
      end else if (exec_take) begin
        gathering <= 1'b1;
      end
      g_valid <= last_beat_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_take) begin
      gather.inst <= exec.inst;
      for (int l = 0; l < LANES; l++) begin
        gather.addr[int'(exec.beat)*LANES+l]  <= exec.a[l] + exec_offset;
        gather.data[int'(exec.beat)*LANES+l]  <= exec.b[l];
        gather.data2[int'(exec.beat)*LANES+l] <= exec.c[l];
      end
    end
  end

  // Class and checks of every active thread
  lsu_op_e g_op;
  logic g_fence;
  logic [2:0] g_size;
  mask_t lane_misaligned;
  mask_t lane_window;
  mask_t lane_shared;
  mask_t lane_global;

  assign g_op = lsu_op_e'(gather.inst.uop.op);
  assign g_fence = (g_op == LSU_FENCE);
  assign g_size = (g_op == LSU_LB || g_op == LSU_LBU || g_op == LSU_SB) ? 3'd1
      : (g_op == LSU_LH || g_op == LSU_LHU || g_op == LSU_SH) ? 3'd2 : 3'd4;

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic shared;
      shared = gather.addr[l] < SHARED_WINDOW;
      lane_misaligned[l] = gather.inst.mask[l] && !g_fence
          && ((g_size == 3'd2 && gather.addr[l][0]) || (g_size == 3'd4 && gather.addr[l][1:0] != 2'b00));
      lane_window[l] = gather.inst.mask[l] && !g_fence
          && (shared ? (gather.addr[l] >= 32'(ctx.kparam.smem_bytes))
                     : (gather.addr[l] < ctx.kparam.glob_base || gather.addr[l] >= ctx.kparam.glob_limit));
      lane_shared[l] = gather.inst.mask[l] && !g_fence && shared;
      lane_global[l] = gather.inst.mask[l] && !g_fence && !shared;
    end
  end

  // Lowest faulting lane and its cause
  mask_t lane_fault;
  mask_t fault_first;
  logic  g_fault;

  assign lane_fault  = lane_misaligned | lane_window;
  assign g_fault     = |lane_fault;
  assign fault_first = first_thread(lane_fault);

  // Completion kind, known at K so that the report leaves Q from a flop
  logic g_long;

  assign g_long = g_fault || g_fence || is_store_op(g_op) || (|lane_global) || !(|lane_shared);

  // Shared words at the CTA's base
  logic [SMEM_WORD_W+1:0] cta_base;
  smem_words_t g_word;
  lane_bytes_t g_byte;

  assign cta_base = (SMEM_WORD_W + 2)'(ctx.cta_smem_base[ctx.warp_cta[gather.inst.warp]]);

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic [SMEM_WORD_W+1:0] byte_addr;
      byte_addr = cta_base + gather.addr[l][SMEM_WORD_W+1:0];
      g_word[l] = byte_addr[SMEM_WORD_W+1:2];
      g_byte[l] = byte_addr[1:0];
    end
  end

  // CTAs whose fault Q has reported and whose kill has not arrived yet. The
  // flag is set only while the warp is not killed, because a CTA that is
  // already killed gets no second kill_valid to clear it.
  logic [CTAS-1:0] cta_faulted;
  cta_t q_cta;

  assign q_cta = ctx.warp_cta[q_inst.inst.warp];

  always_ff @(posedge clk) begin
    if (!rst_n || ctx.kernel_start) begin
      cta_faulted <= '0;
    end else begin
      for (int c = 0; c < CTAS; c++) begin
        if (ctx.kill_valid && ctx.kill_cta == cta_t'(c)) begin
          cta_faulted[c] <= 1'b0;
        end else if (q_valid && q_fault && q_cta == cta_t'(c) && !ctx.warp_killed[q_inst.inst.warp]) begin
          cta_faulted[c] <= 1'b1;
        end
      end
    end
  end

  assign q_killed = ctx.warp_killed[q_inst.inst.warp] || cta_faulted[q_cta];

  // Q stage
  mask_t fault_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= g_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid) begin
      q_inst <= gather;
      q_op <= g_op;
      q_shared <= lane_shared;
      q_global <= lane_global;
      q_fault <= g_fault;
      q_long <= g_long;
      fault_first_q <= fault_first;
      q_fault_cause <= (|(fault_first & lane_misaligned)) ? FAULT_MISALIGNED : FAULT_WINDOW;
      q_word <= g_word;
      q_byte <= g_byte;
    end
  end

  assign q_fault_lane = thread_number(fault_first_q);
  assign q_first_line = lead_line(q_global, q_inst.addr);
  assign q_first_mask = lanes_on_line(q_global, q_inst.addr, q_first_line);

endmodule
