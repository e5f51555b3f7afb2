// Integer and branch lanes. A beat enters stage 1 when it is accepted and
// leaves stage 2 on write-back two cycles later, in order. A control
// instruction resolves its lanes in stage 1 and sends the outcome to SIMT
// control from the stage 1 registers in the cycle after it is accepted.
// While write-back holds off, a beat leaving stage 1 waits in a skid register,
// so exec.ready comes from flops and never waits on wb.ready.
module aby_alu
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.unit ctx,
    aby_exec_if.unit exec,
    aby_wb_if.unit wb,
    aby_branch_if.alu branch
);

  localparam logic [31:0] LINK_OFFSET = 32'd4;

  // Per-beat instruction fields carried down the pipeline
  typedef struct packed {
    warp_t       warp;
    seq_t        seq;
    logic [31:0] pc;
    logic [31:0] imm;
    mask_t       mask;
    alu_op_e     op;
    reg_t        rd;
    logic        rd_en;
    logic        rd_fp;
    logic        fma_acc;
    beat_t       beat;
    lane_mask_t  lanes;
    lane_mask_t  group;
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

  // Pipeline control
  logic    stage1_valid;
  logic    stage2_valid;
  logic    skid_valid;
  logic    stage1_load;
  logic    out_free;
  logic    stage1_to_out;
  logic    stage1_to_skid;
  logic    skid_to_out;
  header_t stage1;
  // The control fields leave from stage 1, so synthesis drops their later copies
  // verilator lint_off UNUSEDSIGNAL
  header_t stage2;
  header_t skid;
  // verilator lint_on UNUSEDSIGNAL

  assign out_free = !stage2_valid || wb.ready;
  assign exec.ready = rst_n && (!stage1_valid || !skid_valid);
  assign stage1_load = exec.valid && exec.ready;
  assign stage1_to_out = rst_n && stage1_valid && !skid_valid && out_free;
  assign stage1_to_skid = rst_n && stage1_valid && !skid_valid && !out_free;
  assign skid_to_out = rst_n && skid_valid && out_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      skid_valid   <= 1'b0;
    end else begin
      if (exec.ready) begin
        stage1_valid <= exec.valid;
      end
      if (out_free) begin
        stage2_valid <= stage1_valid || skid_valid;
      end
      if (skid_to_out) begin
        skid_valid <= 1'b0;
      end else if (stage1_to_skid) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // Decode of the incoming beat
  alu_op_e           op;
  id_sel_e           id_sel;
  logic              is_mul;
  logic              lane_data;
  logic              lane_target;
  lane_mask_t        lanes;
  logic       [31:0] pc_imm;

  assign op = alu_op_e'(exec.inst.uop.op);
  assign id_sel = id_sel_e'(exec.inst.uop.imm[3:0]);
  assign is_mul = op inside {ALU_MUL, ALU_MULH, ALU_MULHSU, ALU_MULHU};
  assign lane_data = !(op inside {ALU_SSY, ALU_SYNC, ALU_BAR, ALU_EXIT, ALU_NOP});
  assign lane_target = lane_data || (op == ALU_SSY);
  assign lanes = beat_lanes(exec.inst.mask, exec.beat);
  assign pc_imm = exec.inst.uop.pc + exec.inst.uop.imm;

  // Divergent JALR group
  // Only the lanes whose target equals that of the lowest active lane jump and
  // write the link. The group is formed from the operands as beats are
  // accepted, in the ungated clock domain, and the reference target is carried
  // from beat to beat. This repeats the lanes' target adders, because comparing
  // the gated lane outputs across all lanes made Verilator's scheduling run out
  // of memory. The result never allocates in the RFC because the group is only
  // known at the last beat.
  logic              jalr_in;
  logic              group_valid;
  logic       [31:0] group_target;
  logic       [31:0] first_base;
  logic       [31:0] first_target;
  logic       [31:0] reference;
  lane_mask_t        group_in;

  assign jalr_in = (op == ALU_JALR);

  always_comb begin
    first_base = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lanes[lane]) begin
        first_base = exec.a[lane];
      end
    end
  end

  assign first_target = (first_base + exec.inst.uop.imm) & ~32'd1;
  assign reference = (group_valid && exec.beat != '0) ? group_target : first_target;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      group_in[lane] = lanes[lane]
          && (((exec.a[lane] + exec.inst.uop.imm) & ~32'd1) == reference);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else if (stage1_load && jalr_in) begin
      group_valid <= (group_valid && exec.beat != '0) || (|lanes);
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_load && jalr_in) begin
      group_target <= reference;
    end
  end

  // Values shared by every lane of the beat
  ctaid_t        cta_index;
  logic   [31:0] identity;
  logic   [31:0] uniform;

  assign cta_index = ctx.cta_id[ctx.warp_cta[exec.inst.warp]];

  always_comb begin
    identity = '0;
    case (id_sel)
      ID_CTAID_X:  identity = 32'(cta_index.x);
      ID_CTAID_Y:  identity = 32'(cta_index.y);
      ID_CTAID_Z:  identity = 32'(cta_index.z);
      ID_NTID_X:   identity = 32'(ctx.kparam.cta_x);
      ID_NTID_Y:   identity = 32'(ctx.kparam.cta_y);
      ID_NTID_Z:   identity = 32'(ctx.kparam.cta_z);
      ID_NCTAID_X: identity = 32'(ctx.kparam.grid_x);
      ID_NCTAID_Y: identity = 32'(ctx.kparam.grid_y);
      ID_NCTAID_Z: identity = 32'(ctx.kparam.grid_z);
      ID_WARP:     identity = 32'(ctx.warp_index[exec.inst.warp]);
      ID_ARG:      identity = ctx.kparam.arg_ptr;
      default:     identity = '0;
    endcase
  end

  // A branch, JAL or SSY keeps its target in the lanes' stage 1 result
  always_comb begin
    case (op)
      ALU_LUI: uniform = exec.inst.uop.imm;
      ALU_AUIPC, ALU_JAL, ALU_SSY, ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU:
      uniform = pc_imm;
      default: uniform = identity;
    endcase
  end

  // Stage 1 header
  logic stage1_lane_data;

  always_ff @(posedge clk) begin
    if (stage1_load) begin
      stage1.warp      <= exec.inst.warp;
      stage1.seq       <= exec.inst.seq;
      stage1.pc        <= exec.inst.uop.pc;
      stage1.imm       <= exec.inst.uop.imm;
      stage1.mask      <= exec.inst.mask;
      stage1.op        <= op;
      stage1.rd        <= exec.inst.uop.rd;
      stage1.rd_en     <= exec.inst.uop.rd_en;
      stage1.rd_fp     <= exec.inst.uop.rd_fp;
      stage1.fma_acc   <= exec.inst.uop.fma_acc;
      stage1.beat      <= exec.beat;
      stage1.lanes     <= lanes;
      stage1.group     <= jalr_in ? group_in : lanes;
      stage1_lane_data <= lane_data;
    end
  end

  // Stage 2 and skid headers, with the write-back mask narrowed to the
  // jumping lanes of a JALR
  logic        stage1_link;
  logic [31:0] link_address;
  mask_t       link_mask;
  logic        link_fma_acc;
  mask_t       stage2_mask;
  logic        stage2_fma_acc;
  mask_t       skid_mask;
  logic        skid_fma_acc;
  logic        skid_lane_data;

  assign stage1_link  = stage1.op inside {ALU_JAL, ALU_JALR};
  assign link_address = stage1.pc + LINK_OFFSET;

  always_comb begin
    link_mask = stage1.mask;
    for (int i = 0; i < BEATS; i++) begin
      if (32'(stage1.beat) == i) begin
        link_mask[i*LANES+:LANES] = stage1.group;
      end
    end
  end

  assign link_fma_acc = stage1.fma_acc || (stage1.op == ALU_JALR);

  always_ff @(posedge clk) begin
    if (skid_to_out) begin
      stage2         <= skid;
      stage2_mask    <= skid_mask;
      stage2_fma_acc <= skid_fma_acc;
    end else if (stage1_to_out) begin
      stage2         <= stage1;
      stage2_mask    <= link_mask;
      stage2_fma_acc <= link_fma_acc;
    end
    if (stage1_to_skid) begin
      skid           <= stage1;
      skid_mask      <= link_mask;
      skid_fma_acc   <= link_fma_acc;
      skid_lane_data <= stage1_lane_data;
    end
  end

  // Lanes
  lane_data_t value;
  lane_mask_t taken_next;
  lane_data_t jump_target;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    aby_alu_lane #(
        .LANE(lane)
    ) u_lane (
        .clk          (clk),
        .stage1_en    (stage1_load && lanes[lane] && lane_target && !is_mul),
        .stage1_mul_en(stage1_load && lanes[lane] && is_mul),
        .stage2_en    ((stage1_to_out && stage1.lanes[lane] && stage1_lane_data)
                       || (skid_to_out && skid.lanes[lane] && skid_lane_data)),
        .skid_en      (stage1_to_skid && stage1.lanes[lane] && stage1_lane_data),
        .from_skid    (skid_valid),
        .op           (op),
        .id_sel       (id_sel),
        .use_imm      (exec.inst.uop.use_imm),
        .imm          (exec.inst.uop.imm),
        .uniform      (uniform),
        .beat         (exec.beat),
        .a            (exec.a[lane]),
        .b            (exec.b[lane]),
        .stage1_op    (stage1.op),
        .link         (stage1_link),
        .link_address (link_address),
        .value        (value[lane]),
        .taken_next   (taken_next[lane]),
        .jump_target  (jump_target[lane])
    );
  end

  // Write-back
  assign wb.valid = stage2_valid;
  assign wb.warp = stage2.warp;
  assign wb.seq = stage2.seq;
  assign wb.pc = stage2.pc;
  assign wb.mask = stage2_mask;
  assign wb.rd = stage2.rd;
  assign wb.rd_en = stage2.rd_en;
  assign wb.rd_fp = stage2.rd_fp;
  assign wb.wr_en = stage2.rd_en;
  assign wb.fma_acc = stage2_fma_acc;
  assign wb.global_load = 1'b0;
  assign wb.beat = stage2.beat;
  assign wb.last = (32'(stage2.beat) == BEATS - 1);
  assign wb.data = value;

  // Control outcome, sent once in the cycle after its beat is accepted while
  // the beat is held in stage 1
  logic       branch_valid;
  lane_mask_t branch_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      branch_valid <= 1'b0;
    end else begin
      branch_valid <= stage1_load && exec.inst.uop.is_ctrl;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_load) begin
      branch_taken <= lanes & taken_next;
    end
  end

  assign branch.valid = branch_valid;
  assign branch.warp = stage1.warp;
  assign branch.op = stage1.op;
  assign branch.pc = stage1.pc;
  assign branch.imm = stage1.imm;
  assign branch.mask = stage1.mask;
  assign branch.beat = stage1.beat;
  assign branch.taken = branch_taken;
  assign branch.target = jump_target;

endmodule
