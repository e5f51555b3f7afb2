// The FP lanes run every FMA-lane, misc and fcsr op in four stages, and the
// SFU works on its beats beside them. exec.ready comes from flops and does not
// look at the offered beat, so a lane beat can be taken while older SFU beats
// are still in the SFU. Each lane beat counts the SFU beats ahead of it and
// waits in the skid register, with the lane stages stalled behind it, until
// they have moved to the output stage. The skid also catches a beat that
// leaves stage 3 while write-back is held.
module aby_fpu
  import aby_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          aby_launch_if.sink launch,
          aby_exec_if.unit   exec,
          aby_wb_if.unit     wb,
          aby_fcsr_if.owner  fcsr
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned SFU_BEATS = 4;
  localparam int unsigned SFU_COUNT_W = $clog2(SFU_BEATS + 1);
  localparam int unsigned SFU_PTR_W = $clog2(SFU_BEATS);

  typedef logic [SFU_COUNT_W-1:0] sfu_count_t;

  typedef struct packed {
    warp_t       warp;
    seq_t        seq;
    logic [31:0] pc;
    mask_t       mask;
    reg_t        rd;
    logic        rd_en;
    logic        rd_fp;
    logic        fma_acc;
    beat_t       beat;
    fpu_op_e     op;
    lane_mask_t  lanes;
  } header_t;

  function automatic lane_mask_t beat_lanes(mask_t mask, beat_t beat);
    lane_mask_t lanes;
    lanes = '0;
    for (int i = 0; i < BEATS; i++) begin
      if (32'(beat) == i) begin
        lanes = mask[i*LANES+:LANES];
      end
    end
    return lanes;
  endfunction

  function automatic logic is_fma_op(fpu_op_e op);
    return op inside {FPU_FADD, FPU_FSUB, FPU_FMUL, FPU_FMADD, FPU_FMSUB, FPU_FNMSUB, FPU_FNMADD};
  endfunction

  function automatic logic [2:0] legal_frm(logic [2:0] value);
    return (value > RM_RMM) ? RM_RNE : value;
  endfunction

  // Incoming beat
  fpu_op_e op;
  header_t incoming;
  logic is_sfu;
  logic is_csr;

  always_comb begin
    op = fpu_op_e'(exec.inst.uop.op);
    is_sfu = op inside {FPU_FRCP, FPU_FRSQRT, FPU_FLOG2, FPU_FEXP2};
    is_csr = op inside {FPU_CSRRW, FPU_CSRRS, FPU_CSRRC};
    incoming.warp = exec.inst.warp;
    incoming.seq = exec.inst.seq;
    incoming.pc = exec.inst.uop.pc;
    incoming.mask = exec.inst.mask;
    incoming.rd = exec.inst.uop.rd;
    incoming.rd_en = exec.inst.uop.rd_en;
    incoming.rd_fp = exec.inst.uop.rd_fp;
    incoming.fma_acc = exec.inst.uop.fma_acc;
    incoming.beat = exec.beat;
    incoming.op = op;
    incoming.lanes = beat_lanes(exec.inst.mask, exec.beat);
  end

  // Pipeline control
  logic move;
  logic out_free;
  logic skid_valid;
  logic stage3_clear;
  logic stage3_to_out;
  logic stage3_to_skid;
  logic skid_to_out;
  header_t skid;
  logic accept;
  logic lane_load;
  logic sfu_start;
  logic sfu_ready;
  logic sfu_done;
  logic sfu_take;
  logic sfu_release;
  logic [STAGES-1:0] stage_valid;
  header_t [STAGES-1:0] stage;
  logic out_is_sfu;
  logic wb_fire;
  // The output stage's op is not read, because the lanes' output registers
  // already hold the chosen result
  // verilator lint_off UNUSEDSIGNAL
  header_t out;
  // verilator lint_on UNUSEDSIGNAL

  // SFU beats ahead of each lane beat. sfu_queued counts the SFU beats that
  // have not yet moved to the output stage, and a lane beat takes that count
  // when it is accepted. Every SFU take lowers all the counts by one.
  sfu_count_t sfu_queued;
  sfu_count_t [STAGES-2:0] stage_ahead;
  sfu_count_t skid_ahead;
  logic lane_first;

  function automatic sfu_count_t after_take(sfu_count_t count, logic take);
    return (take && count != '0) ? count - 1'b1 : count;
  endfunction

  assign move = !skid_valid;
  assign out_free = !stage_valid[STAGES-1] || wb.ready;
  assign exec.ready = rst_n && move && sfu_ready;
  assign accept = exec.valid && exec.ready;
  assign lane_load = accept && !is_sfu;
  assign sfu_start = accept && is_sfu;
  assign stage3_clear = stage_ahead[STAGES-2] == '0;
  assign stage3_to_out = move && stage_valid[STAGES-2] && stage3_clear && out_free;
  assign stage3_to_skid = move && stage_valid[STAGES-2] && !(stage3_clear && out_free);
  assign skid_to_out = skid_valid && skid_ahead == '0 && out_free;
  assign sfu_take = out_free && sfu_done && !out_is_sfu && !lane_first;
  assign sfu_release = wb_fire && out_is_sfu;
  assign wb_fire = wb.valid && wb.ready;
  assign out = stage[STAGES-1];

  // A lane beat with no SFU beat ahead of it is older than the SFU's head
  always_comb begin
    lane_first = skid_valid && skid_ahead == '0;
    for (int i = 0; i < STAGES - 1; i++) begin
      lane_first |= stage_valid[i] && stage_ahead[i] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_ahead <= '0;
      skid_ahead  <= '0;
      out_is_sfu  <= 1'b0;
      sfu_queued  <= '0;
      skid_valid  <= 1'b0;
    end else begin
      if (move) begin
        stage_valid[STAGES-2:0] <= {stage_valid[STAGES-3:0], lane_load};
        stage_ahead[0] <= after_take(sfu_queued, sfu_take);
        for (int i = 1; i < STAGES - 1; i++) begin
          stage_ahead[i] <= after_take(stage_ahead[i-1], sfu_take);
        end
      end else begin
        for (int i = 0; i < STAGES - 1; i++) begin
          stage_ahead[i] <= after_take(stage_ahead[i], sfu_take);
        end
      end
      if (out_free) begin
        stage_valid[STAGES-1] <= skid_to_out || stage3_to_out || sfu_take;
        out_is_sfu <= sfu_take;
      end
      if (skid_to_out) begin
        skid_valid <= 1'b0;
      end else if (stage3_to_skid) begin
        skid_valid <= 1'b1;
      end
      if (stage3_to_skid) begin
        skid_ahead <= after_take(stage_ahead[STAGES-2], sfu_take);
      end else begin
        skid_ahead <= after_take(skid_ahead, sfu_take);
      end
      sfu_queued <= sfu_queued + sfu_count_t'(sfu_start) - sfu_count_t'(sfu_take);
    end
  end

  // Stage headers. SFU beats keep their headers in a queue until their
  // results take the output stage.
  header_t [SFU_BEATS-1:0] sfu_header;
  logic [SFU_PTR_W-1:0] sfu_header_write;
  logic [SFU_PTR_W-1:0] sfu_header_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfu_header_write <= '0;
      sfu_header_read  <= '0;
    end else begin
      if (sfu_start) begin
        sfu_header_write <= sfu_header_write + 1'b1;
      end
      if (sfu_take) begin
        sfu_header_read <= sfu_header_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sfu_start) begin
      sfu_header[sfu_header_write] <= incoming;
    end
    if (move) begin
      stage[0] <= incoming;
      for (int i = 1; i < STAGES - 1; i++) begin
        stage[i] <= stage[i-1];
      end
    end
    if (skid_to_out) begin
      stage[STAGES-1] <= skid;
    end else if (sfu_take) begin
      stage[STAGES-1] <= sfu_header[sfu_header_read];
    end else if (stage3_to_out) begin
      stage[STAGES-1] <= stage[STAGES-2];
    end
    if (stage3_to_skid) begin
      skid <= stage[STAGES-2];
    end
  end

  // Per-thread fcsr
  logic [LANES-1:0][2:0] thread_frm;
  lane_flags_t thread_flags;
  logic [LANES-1:0][2:0] write_frm;
  lane_flags_t write_flags;
  logic write_frm_en;
  logic write_flags_en;
  lane_data_t lane_a;
  logic [LANES-1:0][2:0] lane_rm;
  lane_flags_t out_flags;

  // fcsr access: the old value goes down the lane as operand a, and the new
  // one is written when the beat is accepted. The scheduler serializes these
  // instructions, so no FP result of the warp is in flight.
  always_comb begin
    logic [11:0] csr;
    logic [ 7:0] source;
    logic [ 7:0] previous;
    logic [ 7:0] updated;
    csr = exec.inst.uop.imm[11:0];
    write_frm_en = csr == CSR_FRM || csr == CSR_FCSR;
    write_flags_en = csr == CSR_FFLAGS || csr == CSR_FCSR;
    for (int lane = 0; lane < LANES; lane++) begin
      case (csr)
        CSR_FFLAGS: previous = {3'd0, thread_flags[lane]};
        CSR_FRM: previous = {5'd0, thread_frm[lane]};
        default: previous = {thread_frm[lane], thread_flags[lane]};
      endcase
      source = exec.inst.uop.use_imm ? 8'(exec.inst.uop.imm[16:12]) : exec.a[lane][7:0];
      case (op)
        FPU_CSRRS: updated = previous | source;
        FPU_CSRRC: updated = previous & ~source;
        default:   updated = source;
      endcase
      write_flags[lane] = updated[4:0];
      write_frm[lane] = legal_frm((csr == CSR_FRM) ? updated[2:0] : updated[7:5]);
      lane_a[lane] = is_csr ? 32'(previous) : exec.a[lane];
      lane_rm[lane] = (exec.inst.uop.rm == RM_DYN) ? thread_frm[lane] : exec.inst.uop.rm;
    end
  end

  aby_fpu_fcsr u_fcsr (
      .clk            (clk),
      .launch_valid   (launch.valid),
      .launch_warp    (launch.warp),
      .read_warp      (exec.inst.warp),
      .read_beat      (exec.beat),
      .read_frm       (thread_frm),
      .read_flags     (thread_flags),
      .div_warp       (fcsr.frm_warp),
      .div_frm        (fcsr.frm),
      .write_valid    (accept && is_csr),
      .write_warp     (exec.inst.warp),
      .write_beat     (exec.beat),
      .write_mask     (incoming.lanes),
      .write_frm_en   (write_frm_en),
      .write_flags_en (write_flags_en),
      .write_frm      (write_frm),
      .write_flags    (write_flags),
      .fpu_flags_valid(wb_fire),
      .fpu_flags_warp (wb.warp),
      .fpu_flags_beat (wb.beat),
      .fpu_flags_mask (out.lanes),
      .fpu_flags      (out_flags),
      .div_flags_valid(fcsr.flags_valid),
      .div_flags_warp (fcsr.flags_warp),
      .div_flags_beat (fcsr.flags_beat),
      .div_flags_mask (fcsr.flags_mask),
      .div_flags      (fcsr.flags)
  );

  // FMA and misc lanes, whose output registers also take the SFU results
  lane_data_t  lane_result;
  lane_flags_t lane_flags;
  lane_data_t  sfu_result;
  lane_flags_t sfu_flags;
  lane_mask_t  sfu_lanes;

  assign sfu_lanes = sfu_header[sfu_header_read].lanes;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [STAGES-2:0] fma_enable;
    logic [STAGES-2:0] misc_enable;
    logic              out_enable;
    logic              skid_enable;

    always_comb begin
      fma_enable[0]  = lane_load && incoming.lanes[lane] && is_fma_op(op);
      misc_enable[0] = lane_load && incoming.lanes[lane] && !is_fma_op(op);
      for (int i = 1; i < STAGES - 1; i++) begin
        fma_enable[i] = move && stage_valid[i-1] && stage[i-1].lanes[lane] &&
            is_fma_op(stage[i-1].op);
        misc_enable[i] = move && stage_valid[i-1] && stage[i-1].lanes[lane] &&
            !is_fma_op(stage[i-1].op);
      end
      out_enable = (stage3_to_out && stage[STAGES-2].lanes[lane])
          || (skid_to_out && skid.lanes[lane]) || (sfu_take && sfu_lanes[lane]);
      skid_enable = stage3_to_skid && stage[STAGES-2].lanes[lane];
    end

    aby_fpu_lane u_lane (
        .clk        (clk),
        .fma_enable (fma_enable),
        .misc_enable(misc_enable),
        .op         (op),
        .rm         (lane_rm[lane]),
        .a          (lane_a[lane]),
        .b          (exec.b[lane]),
        .c          (exec.c[lane]),
        .stage3_fma (is_fma_op(stage[STAGES-2].op)),
        .out_enable (out_enable),
        .skid_enable(skid_enable),
        .from_skid  (skid_valid),
        .from_sfu   (sfu_take),
        .sfu_result (sfu_result[lane]),
        .sfu_flags  (sfu_flags[lane]),
        .result     (lane_result[lane]),
        .flags      (lane_flags[lane])
    );
  end

  // Special-function unit

  aby_fpu_sfu #(
      .MAX_BEATS(SFU_BEATS)
  ) u_sfu (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (sfu_start),
      .ready   (sfu_ready),
      .func    (2'(op - FPU_FRCP)),
      .lanes   (incoming.lanes),
      .operands(exec.a),
      .take    (sfu_release),
      .done    (sfu_done),
      .results (sfu_result),
      .flags   (sfu_flags)
  );

  // Write-back
  assign out_flags = lane_flags;
  assign wb.valid = stage_valid[STAGES-1];
  assign wb.warp = out.warp;
  assign wb.seq = out.seq;
  assign wb.pc = out.pc;
  assign wb.mask = out.mask;
  assign wb.rd = out.rd;
  assign wb.rd_en = out.rd_en;
  assign wb.rd_fp = out.rd_fp;
  assign wb.wr_en = out.rd_en;
  assign wb.fma_acc = out.fma_acc;
  assign wb.global_load = 1'b0;
  assign wb.beat = out.beat;
  assign wb.last = 32'(out.beat) == BEATS - 1;
  assign wb.data = lane_result;

endmodule
