// Unit testbench of the integer lanes against a reference model of RV32IM and the SIMT extension
module tb_alu;
  import aby_pkg::*;

  localparam int unsigned PHASES = 6;
  localparam int unsigned BEATS_PER_PHASE = 6000;
  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned OUTCOME_LATENCY = 1;

  logic clk;
  logic rst_n;

  aby_ctx_if ctx ();
  aby_exec_if exec ();
  aby_wb_if wb ();
  aby_branch_if branch ();

  aby_alu u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .ctx   (ctx.unit),
      .exec  (exec.unit),
      .wb    (wb.unit),
      .branch(branch.alu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Expected beat at the write-back port
  typedef struct {
    warp_t       warp;
    seq_t        seq;
    logic [31:0] pc;
    logic [31:0] imm;
    mask_t       mask;
    mask_t       branch_mask;
    alu_op_e     op;
    reg_t        rd;
    logic        rd_en;
    logic        rd_fp;
    logic        fma_acc;
    beat_t       beat;
    logic        last;
    lane_mask_t  lanes;
    logic        is_ctrl;
    logic        check_target;
    lane_data_t  data;
    lane_mask_t  taken;
    lane_data_t  target;
    int unsigned accepted_at;
  } expect_t;

  expect_t expected[$];
  expect_t outcomes[$];
  int unsigned edges;
  int unsigned ctrl_written;
  int unsigned outcome_latency_min;
  int unsigned outcome_latency_max;
  int unsigned outcome_early;

  // Reference model of one lane, written from the RISC-V unprivileged specification
  function automatic logic [31:0] model_value(alu_op_e op, logic [31:0] a, logic [31:0] b,
                                              logic [31:0] imm, logic use_imm, logic [31:0] pc,
                                              warp_t warp, int unsigned thread);
    logic        [31:0] operand;
    logic        [63:0] wide;
    int unsigned        shamt;
    ctaid_t             cta;
    operand = use_imm ? imm : b;
    shamt = int'(operand[4:0]);
    cta = ctx.cta_id[ctx.warp_cta[warp]];
    case (op)
      ALU_ADD: return a + operand;
      ALU_SUB: return a - operand;
      ALU_SLL: return a << shamt;
      ALU_SLT: return ($signed(a) < $signed(operand)) ? 32'd1 : 32'd0;
      ALU_SLTU: return (a < operand) ? 32'd1 : 32'd0;
      ALU_XOR: return a ^ operand;
      ALU_SRL: return a >> shamt;
      ALU_SRA: return 32'($signed(a) >>> shamt);
      ALU_OR: return a | operand;
      ALU_AND: return a & operand;
      ALU_LUI: return imm;
      ALU_AUIPC: return pc + imm;
      ALU_MUL: begin
        wide = {32'd0, a} * {32'd0, b};
        return wide[31:0];
      end
      ALU_MULH: begin
        wide = 64'($signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b}));
        return wide[63:32];
      end
      ALU_MULHSU: begin
        wide = 64'($signed({{32{a[31]}}, a}) * $signed({32'd0, b}));
        return wide[63:32];
      end
      ALU_MULHU: begin
        wide = {32'd0, a} * {32'd0, b};
        return wide[63:32];
      end
      ALU_JAL, ALU_JALR: return pc + 32'd4;
      ALU_GETID: begin
        case (imm[3:0])
          4'd0: return {22'd0, a[9:0]};
          4'd1: return {22'd0, a[19:10]};
          4'd2: return {26'd0, a[25:20]};
          4'd3: return {16'd0, cta.x};
          4'd4: return {16'd0, cta.y};
          4'd5: return {16'd0, cta.z};
          4'd6: return 32'(ctx.kparam.cta_x);
          4'd7: return 32'(ctx.kparam.cta_y);
          4'd8: return 32'(ctx.kparam.cta_z);
          4'd9: return 32'(ctx.kparam.grid_x);
          4'd10: return 32'(ctx.kparam.grid_y);
          4'd11: return 32'(ctx.kparam.grid_z);
          4'd12: return 32'(ctx.warp_index[warp]);
          4'd13: return thread;
          4'd14: return ctx.kparam.arg_ptr;
          default: return 'x;
        endcase
      end
      default: return 'x;
    endcase
  endfunction

  function automatic logic model_taken(alu_op_e op, logic [31:0] a, logic [31:0] b);
    case (op)
      ALU_BEQ: return a == b;
      ALU_BNE: return a != b;
      ALU_BLT: return $signed(a) < $signed(b);
      ALU_BGE: return $signed(a) >= $signed(b);
      ALU_BLTU: return a < b;
      ALU_BGEU: return a >= b;
      ALU_JAL, ALU_JALR: return 1'b1;
      ALU_PRED: return a != 0;
      default: return 1'b0;
    endcase
  endfunction

  // Stimulus values
  function automatic logic [31:0] random_word();
    logic [31:0] edges[14] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0002,
        32'h7fff_ffff,
        32'h8000_0000,
        32'hffff_ffff,
        32'hffff_fffe,
        32'h8000_0001,
        32'h0000_001f,
        32'h0000_0020,
        32'h0000_ffff,
        32'hffff_0000,
        32'h0001_0000,
        32'h0000_8000
    };
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25) return edges[$urandom_range(13)];
    if (pick < 35) return 32'($signed($urandom_range(80)) - 40);
    return $urandom;
  endfunction

  function automatic logic [31:0] random_imm(alu_op_e op);
    case (op)
      ALU_LUI, ALU_AUIPC: return {$urandom_range(32'hfffff), 12'd0};
      ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU, ALU_SSY:
      return {{19{$urandom_range(1) == 1}}, 12'($urandom), 1'b0};
      ALU_JAL: return {{11{$urandom_range(1) == 1}}, 20'($urandom), 1'b0};
      ALU_GETID: return 32'($urandom_range(14));
      default: return {{20{$urandom_range(1) == 1}}, 12'($urandom)};
    endcase
  endfunction

  function automatic mask_t random_mask();
    mask_t mask;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40) begin
      mask = '1;
    end else if (pick < 70) begin
      mask = $urandom;
    end else if (pick < 80) begin
      mask = '0;
      mask[$urandom_range(THREADS-1)] = 1'b1;
    end else if (pick < 90) begin
      mask = 32'hffff_0000;
    end else begin
      mask = 32'h0000_ffff;
    end
    return mask;
  endfunction

  task automatic randomize_context();
    ctx.kparam = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    for (int w = 0; w < WARPS; w++) begin
      ctx.warp_cta[w]   = cta_t'($urandom_range(CTAS - 1));
      ctx.warp_index[w] = 6'($urandom);
    end
    for (int c = 0; c < CTAS; c++) begin
      ctx.cta_id[c] = {16'($urandom), 16'($urandom), 16'($urandom)};
    end
  endtask

  // Traffic shape of the current phase
  int unsigned phase;
  int unsigned ready_percent;
  int unsigned valid_percent;
  int unsigned beats_sent;
  int unsigned beats_checked;
  int unsigned branches_checked;
  int unsigned lanes_checked;
  int unsigned errors;
  int unsigned op_beats[alu_op_e];

  // Driver: one beat at a time, held until accepted
  issue_t current;
  int unsigned beat_index;
  logic instruction_open;

  task automatic start_instruction();
    alu_op_e op;
    op = alu_op_e'($urandom_range(ALU_NOP));
    current = '0;
    current.uop.pc = {$urandom, 2'b00};
    current.uop.unit = UNIT_ALU;
    current.uop.op = 6'(op);
    current.uop.imm = random_imm(op);
    current.uop.use_imm = (op inside {ALU_JALR, ALU_LUI, ALU_AUIPC, ALU_GETID})
        || (op inside {ALU_ADD, ALU_SLL, ALU_SLT, ALU_SLTU, ALU_XOR, ALU_SRL, ALU_SRA, ALU_OR,
                       ALU_AND} && $urandom_range(1) == 1);
    current.uop.is_ctrl = op inside {[ALU_BEQ : ALU_EXIT]};
    current.uop.rd = reg_t'($urandom);
    current.uop.rd_en = (op inside {[ALU_BEQ : ALU_BGEU], ALU_SSY, ALU_SYNC, ALU_PRED, ALU_BAR,
                                    ALU_EXIT, ALU_NOP}) ? 1'b0 : ($urandom_range(7) != 0);
    current.uop.rd_fp = 1'b0;
    current.uop.fma_acc = 1'b0;
    current.warp = warp_t'($urandom_range(WARPS - 1));
    current.seq = seq_t'($urandom);
    current.mask = random_mask();
    beat_index = 0;
    instruction_open = 1'b1;
  endtask

  task automatic drive_beat();
    alu_op_e op;
    op = alu_op_e'(current.uop.op);
    exec.valid <= 1'b1;
    exec.inst  <= current;
    exec.beat  <= beat_t'(beat_index);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] a;
      logic [31:0] b;
      a = random_word();
      b = ($urandom_range(4) == 0) ? a : random_word();
      if (op == ALU_GETID && $urandom_range(3) != 0) begin
        a = {6'd0, 26'($urandom)};
      end
      exec.a[lane] <= a;
      exec.b[lane] <= b;
      exec.c[lane] <= $urandom;
    end
  endtask

  function automatic expect_t expect_beat(issue_t inst, beat_t beat, lane_data_t a, lane_data_t b);
    expect_t e;
    alu_op_e op;
    op = alu_op_e'(inst.uop.op);
    e.warp = inst.warp;
    e.seq = inst.seq;
    e.pc = inst.uop.pc;
    e.imm = inst.uop.imm;
    e.mask = inst.mask;
    e.op = op;
    e.rd = inst.uop.rd;
    e.rd_en = inst.uop.rd_en;
    e.rd_fp = inst.uop.rd_fp;
    e.fma_acc = inst.uop.fma_acc;
    e.beat = beat;
    e.last = (32'(beat) == BEATS - 1);
    e.is_ctrl = inst.uop.is_ctrl;
    e.check_target = op inside {[ALU_BEQ : ALU_SSY]};
    e.branch_mask = inst.mask;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned thread;
      thread = 32'(beat) * LANES + lane;
      e.lanes[lane] = inst.mask[thread];
      e.data[lane] = model_value(op, a[lane], b[lane], inst.uop.imm, inst.uop.use_imm, inst.uop.pc,
                                 inst.warp, thread);
      e.taken[lane] = inst.mask[thread] && model_taken(op, a[lane], b[lane]);
      e.target[lane] = (op == ALU_JALR) ? ((a[lane] + inst.uop.imm) & ~32'd1)
          : inst.uop.pc + inst.uop.imm;
    end
    return e;
  endfunction

  logic        jalr_reference_valid;
  logic [31:0] jalr_reference;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Keep a beat waiting through reset, so it is taken in the first cycle after
      instruction_open = 1'b0;
      start_instruction();
      drive_beat();
    end else begin
      if (exec.valid && exec.ready) begin
        expect_t e;
        e = expect_beat(exec.inst, exec.beat, exec.a, exec.b);
        e.accepted_at = edges;
        // A divergent JALR links only the lanes that jump with the lowest active lane
        if (e.op == ALU_JALR) begin
          if (exec.beat == '0) jalr_reference_valid = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (e.lanes[lane] && !jalr_reference_valid) begin
              jalr_reference_valid = 1'b1;
              jalr_reference = e.target[lane];
            end
          end
          for (int lane = 0; lane < LANES; lane++) begin
            e.lanes[lane] = e.lanes[lane] && (e.target[lane] == jalr_reference);
          end
          e.mask[32'(exec.beat)*LANES+:LANES] = e.lanes;
          e.fma_acc = 1'b1;
        end
        expected.push_back(e);
        if (e.is_ctrl) begin
          outcomes.push_back(e);
        end
        beats_sent++;
        beat_index++;
        if (beat_index == BEATS) begin
          instruction_open = 1'b0;
        end
      end
      if (!exec.valid || exec.ready) begin
        if (phase < PHASES && beats_sent < (phase + 1) * BEATS_PER_PHASE || instruction_open) begin
          if ($urandom_range(99) < valid_percent || instruction_open) begin
            if (!instruction_open) begin
              start_instruction();
            end
            drive_beat();
          end else begin
            exec.valid <= 1'b0;
          end
        end else begin
          exec.valid <= 1'b0;
        end
      end
    end
  end

  // Write-back back-pressure
  always @(posedge clk) begin
    wb.ready <= ($urandom_range(99) < ready_percent);
  end

  // Monitor
  task automatic fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Control outcomes leave stage 1 one edge after acceptance, unless stage 2
  // is held, and always before the beat's write-back
  task automatic check_outcome();
    expect_t e;
    int unsigned latency;
    if (outcomes.size() == 0) begin
      fail("branch outcome with no control beat accepted");
      return;
    end
    e = outcomes.pop_front();
    branches_checked++;
    latency = edges - e.accepted_at;
    outcome_latency_min = (latency < outcome_latency_min) ? latency : outcome_latency_min;
    outcome_latency_max = (latency > outcome_latency_max) ? latency : outcome_latency_max;
    if (latency == OUTCOME_LATENCY) begin
      outcome_early++;
    end
    if (latency < OUTCOME_LATENCY) begin
      fail($sformatf("op %s outcome %0d edges after acceptance", e.op.name(), latency));
    end
    if (branch.warp !== e.warp || branch.op !== e.op || branch.pc !== e.pc
        || branch.imm !== e.imm || branch.mask !== e.branch_mask || branch.beat !== e.beat) begin
      fail($sformatf("branch header mismatch op %s", e.op.name()));
    end
    if (branch.taken !== e.taken) begin
      fail($sformatf("op %s taken %h expected %h", e.op.name(), branch.taken, e.taken));
    end
    if (e.check_target) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (e.lanes[lane] && branch.target[lane] !== e.target[lane]) begin
          fail($sformatf(
               "op %s lane %0d target %08h expected %08h",
               e.op.name(),
               lane,
               branch.target[lane],
               e.target[lane]
               ));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    edges++;
    if (rst_n) begin
      if (wb.valid && wb.ready) begin
        if (expected.size() == 0) begin
          fail("write-back beat with nothing expected");
        end else begin
          expect_t e;
          e = expected.pop_front();
          beats_checked++;
          if (e.lanes != '0) op_beats[e.op]++;
          if (wb.warp !== e.warp || wb.seq !== e.seq || wb.pc !== e.pc || wb.mask !== e.mask
              || wb.rd !== e.rd || wb.rd_en !== e.rd_en || wb.rd_fp !== e.rd_fp
              || wb.wr_en !== e.rd_en || wb.fma_acc !== e.fma_acc || wb.beat !== e.beat
              || wb.last !== e.last) begin
            fail($sformatf(
                 "header mismatch op %s warp %0d seq %0d beat %0d",
                 e.op.name(),
                 e.warp,
                 e.seq,
                 e.beat
                 ));
          end
          if (e.rd_en) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (e.lanes[lane]) begin
                lanes_checked++;
                if (wb.data[lane] !== e.data[lane]) begin
                  fail($sformatf(
                       "op %s lane %0d: got %08h expected %08h",
                       e.op.name(),
                       lane,
                       wb.data[lane],
                       e.data[lane]
                       ));
                end
              end
            end
          end
          if (e.is_ctrl) begin
            if (branches_checked <= ctrl_written) begin
              fail($sformatf("op %s written back before its outcome", e.op.name()));
            end
            ctrl_written++;
          end
        end
      end
      if (branch.valid) begin
        check_outcome();
      end
    end
  end

  // Lane clock gating: a lane's stage clock pulses only for a beat in which the lane is active
  int unsigned gated_pulses;
  int unsigned idle_lane_beats;

  function automatic logic accepted_lane(int unsigned lane);
    return exec.valid && exec.ready && exec.inst.mask[32'(exec.beat)*LANES+lane];
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gate_check
    logic stage2_loaded;

    always @(posedge u_dut.g_lane[lane].u_lane.stage1_clk) begin
      if (rst_n && !accepted_lane(lane))
        fail($sformatf("lane %0d stage 1 clocked while idle", lane));
      gated_pulses++;
    end

    always @(posedge u_dut.g_lane[lane].u_lane.stage1_mul_clk) begin
      if (rst_n && !accepted_lane(lane))
        fail($sformatf("lane %0d multiplier clocked while idle", lane));
    end

    always @(posedge u_dut.g_lane[lane].u_lane.stage2_clk) begin
      stage2_loaded <= 1'b1;
    end

    // The beat that loaded stage 2 is on the write-back port one cycle later
    always @(posedge clk) begin
      if (stage2_loaded) begin
        stage2_loaded <= 1'b0;
        // A divergent JALR narrows the write-back mask to the jumping lanes, while
        // every active lane still computes its target
        if (rst_n && !(wb.valid && (wb.mask[32'(wb.beat)*LANES+lane] || wb.fma_acc))) begin
          fail($sformatf("lane %0d stage 2 clocked for a beat without it", lane));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (exec.valid && exec.ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!exec.inst.mask[32'(exec.beat)*LANES+lane]) idle_lane_beats++;
      end
    end
  end

  // Stalls and reset hold the dispatch port off
  int unsigned skid_cycles;

  always @(posedge clk) begin
    if (rst_n && u_dut.skid_valid) skid_cycles++;
    if (!rst_n && exec.ready) begin
      fail("exec ready during reset");
    end
    if (rst_n && u_dut.stage1_valid && u_dut.skid_valid && exec.ready) begin
      fail("exec ready while stage 1 and the skid hold beats");
    end
  end

  // One-edge resets at chosen pipeline states
  typedef enum int unsigned {
    RESET_STAGES_FULL,
    RESET_SKID_HELD,
    RESET_SKID_FILLING,
    RESET_SKID_DRAINING,
    RESET_OUTCOME_DUE,
    RESET_LAST_BEAT_TAKEN,
    RESET_POINTS
  } reset_point_e;

  localparam int unsigned SHORT_RESETS_PER_PHASE = 3;
  localparam int unsigned FIRST_SHORT_RESET_PHASE = 1;
  localparam int unsigned LAST_SHORT_RESET_PHASE = 4;
  localparam int unsigned SHORT_RESETS =
      SHORT_RESETS_PER_PHASE * (LAST_SHORT_RESET_PHASE - FIRST_SHORT_RESET_PHASE + 1);

  int unsigned short_resets;
  int unsigned point_resets [RESET_POINTS];

  // Sampled at the falling edge, so these are the values the reset edge sees
  function automatic logic at_reset_point(reset_point_e point);
    case (point)
      RESET_STAGES_FULL: return u_dut.stage1_valid && u_dut.stage2_valid && !wb.ready;
      RESET_SKID_HELD: return u_dut.skid_valid && u_dut.stage1_valid;
      RESET_SKID_FILLING: return u_dut.stage1_to_skid;
      RESET_SKID_DRAINING: return u_dut.skid_to_out;
      RESET_OUTCOME_DUE: return u_dut.branch_valid;
      default: return wb.valid && wb.ready && wb.last;
    endcase
  endfunction

  // rst_n goes low at a falling edge and high at the next one, so exactly one
  // rising edge sees it. The driver holds a fresh beat through that edge.
  task automatic reset_one_edge(reset_point_e point);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    short_resets++;
    point_resets[point]++;
    expected.delete();
    outcomes.delete();
    ctrl_written = branches_checked;
    #1;
    if (wb.valid) fail($sformatf("write-back valid right after reset at %s", point.name()));
    if (branch.valid) fail($sformatf("branch outcome right after reset at %s", point.name()));
    if (!(exec.valid && exec.ready)) begin
      fail($sformatf("beat not taken in the first cycle after reset at %s", point.name()));
    end
  endtask

  // Sequence of phases
  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned phase_resets;
    int unsigned next_reset_beats;
    logic reset_done;
    reset_done   = 1'b0;
    short_resets = 0;
    foreach (point_resets[i]) point_resets[i] = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    phase = 0;
    ready_percent = 100;
    valid_percent = 100;
    beats_sent = 0;
    beats_checked = 0;
    branches_checked = 0;
    ctrl_written = 0;
    outcome_latency_min = TIMEOUT_CYCLES;
    outcome_latency_max = 0;
    outcome_early = 0;
    lanes_checked = 0;
    errors = 0;
    gated_pulses = 0;
    idle_lane_beats = 0;
    wb.ready = 1'b1;
    ctx.kernel_start = 1'b0;
    ctx.kernel_active = 1'b1;
    ctx.warp_valid = '1;
    ctx.cta_smem_base = '0;
    ctx.kill_valid = 1'b0;
    ctx.kill_cta = '0;
    ctx.warp_killed = '0;
    ctx.rfc_bypass = 1'b0;
    ctx.active_limit = '0;
    ctx.halt_req = 1'b0;
    randomize_context();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (phase = 0; phase < PHASES; phase++) begin
      case (phase)
        0: begin
          ready_percent = 100;
          valid_percent = 100;
        end
        1: begin
          ready_percent = 60;
          valid_percent = 90;
        end
        2: begin
          ready_percent = 15;
          valid_percent = 100;
        end
        3: begin
          ready_percent = 90;
          valid_percent = 40;
        end
        4: begin
          ready_percent = 50;
          valid_percent = 100;
        end
        default: begin
          ready_percent = 100;
          valid_percent = 70;
        end
      endcase
      cycles = 0;
      phase_resets = 0;
      next_reset_beats = phase * BEATS_PER_PHASE + BEATS_PER_PHASE / 5 + $urandom_range(300);
      while ((beats_sent < (phase + 1) * BEATS_PER_PHASE || expected.size() != 0 || exec.valid)
             && cycles < TIMEOUT_CYCLES) begin
        @(posedge clk);
        cycles++;
        if (phase >= FIRST_SHORT_RESET_PHASE && phase <= LAST_SHORT_RESET_PHASE
            && phase_resets < SHORT_RESETS_PER_PHASE && beats_sent >= next_reset_beats) begin
          reset_point_e point;
          point = reset_point_e'(short_resets % RESET_POINTS);
          @(negedge clk);
          if (at_reset_point(point)) begin
            reset_one_edge(point);
            phase_resets++;
            next_reset_beats = beats_sent + BEATS_PER_PHASE / 5 + $urandom_range(300);
          end
        end
        // Reset in mid-traffic once, with both stages full, then carry on from scratch
        if (phase == 4 && !reset_done && beats_sent >= phase * BEATS_PER_PHASE + BEATS_PER_PHASE / 2
            && rst_n && u_dut.stage2_valid && u_dut.stage1_valid && !wb.ready) begin
          rst_n <= 1'b0;
          reset_done = 1'b1;
          @(posedge clk);
          expected.delete();
          outcomes.delete();
          ctrl_written = branches_checked;
          beats_sent = (phase + 1) * BEATS_PER_PHASE - BEATS_PER_PHASE / 4;
          rst_n <= 1'b1;
          @(posedge clk);
          if (wb.valid) fail("write-back valid right after reset");
        end
      end
      if (cycles >= TIMEOUT_CYCLES) fail($sformatf("phase %0d timed out", phase));
      randomize_context();
    end

    repeat (4) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d beats never written back", expected.size()));
    if (outcomes.size() != 0) fail($sformatf("%0d control beats never sent", outcomes.size()));
    $display("control outcome after acceptance: %0d to %0d edges, %0d of %0d at %0d",
             outcome_latency_min, outcome_latency_max, outcome_early, branches_checked,
             OUTCOME_LATENCY);
    if (outcome_latency_min != OUTCOME_LATENCY || outcome_early == 0) begin
      fail("no control outcome left stage 1 in the cycle after acceptance");
    end
    if (beats_checked < PHASES * BEATS_PER_PHASE / 2) fail("too few beats checked");
    if (!reset_done) fail("reset under traffic never happened");
    if (short_resets != SHORT_RESETS) begin
      fail($sformatf("%0d of %0d one-edge resets happened", short_resets, SHORT_RESETS));
    end
    if (idle_lane_beats == 0 || gated_pulses == 0) fail("lane clock gating never exercised");
    if (skid_cycles == 0) fail("write-back skid never used");
    for (int op = 0; op <= ALU_NOP; op++) begin
      if (!op_beats.exists(alu_op_e'(op)) || op_beats[alu_op_e'(op)] < 100) begin
        fail($sformatf("operation %s checked on too few beats", alu_op_e'(op)));
      end
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("lane stage 1 clock pulses %0d, idle lane beats %0d", gated_pulses, idle_lane_beats);
    for (int point = 0; point < RESET_POINTS; point++) begin
      $display("one-edge resets at %s: %0d", reset_point_e'(point), point_resets[point]);
    end
    $display("PASS alu: %0d beats, %0d lane results, %0d control beats checked", beats_checked,
             lanes_checked, branches_checked);
    $finish;
  end

endmodule
