// FP lane unit test: softfloat vectors, fcsr accesses and flags, dynamic
// rounding, divider flag port, launch clear and SFU interleaving
module tb_fpu;
  import aby_pkg::*;

  localparam int unsigned TEST_WARPS = 8;
  localparam int unsigned MAX_VECTORS = 65536;
  localparam int unsigned MAX_CYCLES = 2_000_000;
  localparam int unsigned CSR_ROUNDS = 400;
  localparam reg_t DEST_REG = 6'd40;
  localparam int unsigned SFU_STREAM = 16;
  // Pipeline fill and drain, and the idle cycles wait_idle adds at the end
  localparam int unsigned SFU_STREAM_SLACK = 30;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aby_launch_if launch ();
  aby_exec_if exec ();
  aby_wb_if wb ();
  aby_fcsr_if fcsr ();

  aby_fpu u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .launch(launch.sink),
      .exec  (exec.unit),
      .wb    (wb.unit),
      .fcsr  (fcsr.owner)
  );

  // Reference model of the per-thread fcsr
  logic [2:0] model_frm  [WARPS][THREADS];
  logic [4:0] model_flags[WARPS][THREADS];

  // Outstanding instructions, keyed by warp and sequence number
  typedef struct {
    warp_data_t data;
    mask_t mask;
    logic [31:0] pc;
    logic rd_fp;
    int beats;
  } expect_t;

  expect_t expected[int];
  seq_t next_seq[WARPS];
  int errors;
  int checked_lanes;
  int checked_instructions;
  int cycle;

  // Vectors
  logic [5:0] vec_op[MAX_VECTORS];
  logic [2:0] vec_rm[MAX_VECTORS];
  word_t vec_a[MAX_VECTORS];
  word_t vec_b[MAX_VECTORS];
  word_t vec_c[MAX_VECTORS];
  word_t vec_result[MAX_VECTORS];
  logic [4:0] vec_flags[MAX_VECTORS];
  logic [2:0] vec_frm[MAX_VECTORS];
  int vector_count;
  logic [5:0] sfu_op[MAX_VECTORS];
  word_t sfu_a[MAX_VECTORS];
  word_t sfu_result[MAX_VECTORS];
  logic [4:0] sfu_flags[MAX_VECTORS];
  int sfu_count;

  task automatic load(string name, output int count, input logic is_sfu);
    int fd;
    int fields;
    logic [31:0] op, rm, a, b, c, result, flags, frm;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", op, rm, a, b, c, result, flags, frm);
      if (fields != 8) break;
      if (is_sfu) begin
        sfu_op[count] = op[5:0];
        sfu_a[count] = a;
        sfu_result[count] = result;
        sfu_flags[count] = flags[4:0];
      end else begin
        vec_op[count] = op[5:0];
        vec_rm[count] = rm[2:0];
        vec_a[count] = a;
        vec_b[count] = b;
        vec_c[count] = c;
        vec_result[count] = result;
        vec_flags[count] = flags[4:0];
        vec_frm[count] = frm[2:0];
      end
      count++;
    end
    $fclose(fd);
    if (count == 0 || count % THREADS != 0) $fatal(1, "%s: bad vector count %0d", name, count);
  endtask

  // Cycle count and timeout
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "timeout with %0d instructions outstanding", expected.num());
  end

  // Write-back backpressure
  int ready_percent;

  always @(negedge clk) begin
    wb.ready <= ($urandom % 100) < ready_percent;
  end

  // Write-back checks, sampled mid-cycle ahead of the edge that takes the beat
  always @(negedge clk) begin
    #2;
    if (rst_n && wb.valid && wb.ready) begin
      int key;
      key = int'(wb.warp) * 256 + int'(wb.seq);
      if (!expected.exists(key)) begin
        $display("ERROR: unexpected write-back warp %0d seq %0d", wb.warp, wb.seq);
        errors++;
      end else begin
        if (wb.rd != DEST_REG || !wb.rd_en || !wb.wr_en || wb.pc != expected[key].pc ||
            wb.rd_fp != expected[key].rd_fp || wb.mask != expected[key].mask ||
            int'(wb.beat) != expected[key].beats ||
            wb.last != (int'(wb.beat) == BEATS - 1)) begin
          $display("ERROR: write-back header wrong for warp %0d seq %0d", wb.warp, wb.seq);
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          int thread;
          thread = int'(wb.beat) * LANES + lane;
          if (expected[key].mask[thread]) begin
            checked_lanes++;
            if (wb.data[lane] !== expected[key].data[thread]) begin
              if (errors < 40) begin
                $display("ERROR: warp %0d seq %0d thread %0d: got %08h expected %08h", wb.warp,
                         wb.seq, thread, wb.data[lane], expected[key].data[thread]);
              end
              errors++;
            end
          end
        end
        expected[key].beats++;
        if (expected[key].beats == BEATS) begin
          expected.delete(key);
          checked_instructions++;
        end
      end
    end
  end

  // Dispatch of one instruction, all beats
  task automatic send(fpu_op_e op, logic [2:0] rm, warp_t warp, mask_t mask, warp_data_t a,
                      warp_data_t b, warp_data_t c, logic [31:0] imm, logic use_imm,
                      warp_data_t result, logic rd_fp);
    issue_t inst;
    int key;
    inst = '0;
    inst.uop.unit = UNIT_FPU;
    inst.uop.op = 6'(op);
    inst.uop.rm = rm;
    inst.uop.pc = 32'h1000 + 32'(next_seq[warp]) * 4;
    inst.uop.rd = DEST_REG;
    inst.uop.rd_en = 1'b1;
    inst.uop.rd_fp = rd_fp;
    inst.uop.imm = imm;
    inst.uop.use_imm = use_imm;
    inst.uop.is_csr = op inside {FPU_CSRRW, FPU_CSRRS, FPU_CSRRC};
    inst.warp = warp;
    inst.seq = next_seq[warp];
    inst.mask = mask;
    next_seq[warp]++;
    key = int'(warp) * 256 + int'(inst.seq);
    if (expected.exists(key)) $fatal(1, "sequence number reused while in flight");
    expected[key] = '{data: result, mask: mask, pc: inst.uop.pc, rd_fp: rd_fp, beats: 0};
    for (int beat = 0; beat < BEATS; beat++) begin
      exec.valid = 1'b1;
      exec.inst  = inst;
      exec.beat  = beat_t'(beat);
      for (int lane = 0; lane < LANES; lane++) begin
        exec.a[lane] = a[beat*LANES+lane];
        exec.b[lane] = b[beat*LANES+lane];
        exec.c[lane] = c[beat*LANES+lane];
      end
      #1;
      while (!exec.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      exec.valid = 1'b0;
      exec.a = 'x;
      exec.b = 'x;
      exec.c = 'x;
    end
  endtask

  task automatic wait_idle();
    while (expected.num() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  function automatic mask_t random_mask();
    mask_t mask;
    if ($urandom % 4 != 0) return '1;
    mask = {$urandom, $urandom};
    if (mask == '0) mask[$urandom%THREADS] = 1'b1;
    return mask;
  endfunction

  // fcsr access through the pipeline, checked against the model
  task automatic csr_access(fpu_op_e op, logic [11:0] csr, warp_t warp, mask_t mask,
                            warp_data_t source, logic use_imm, logic [4:0] uimm);
    warp_data_t result;
    warp_data_t unused;
    logic [7:0] previous;
    logic [7:0] value;
    logic [7:0] updated;
    unused = '0;
    csr_in_flight = 1'b1;
    for (int thread = 0; thread < THREADS; thread++) begin
      case (csr)
        CSR_FFLAGS: previous = {3'd0, model_flags[warp][thread]};
        CSR_FRM: previous = {5'd0, model_frm[warp][thread]};
        default: previous = {model_frm[warp][thread], model_flags[warp][thread]};
      endcase
      result[thread] = 32'(previous);
      value = use_imm ? 8'(uimm) : source[thread][7:0];
      case (op)
        FPU_CSRRS: updated = previous | value;
        FPU_CSRRC: updated = previous & ~value;
        default:   updated = value;
      endcase
      if (mask[thread]) begin
        if (csr != CSR_FRM) model_flags[warp][thread] = updated[4:0];
        if (csr == CSR_FRM) model_frm[warp][thread] = (updated[2:0] > 3'd4) ? 3'd0 : updated[2:0];
        if (csr == CSR_FCSR) model_frm[warp][thread] = (updated[7:5] > 3'd4) ? 3'd0 : updated[7:5];
      end
    end
    send(op, 3'd0, warp, mask, source, unused, unused, {15'd0, uimm, csr}, use_imm, result, 1'b0);
    csr_in_flight = 1'b0;
  endtask

  task automatic read_and_clear_flags(warp_t warp);
    warp_data_t zero;
    zero = '0;
    csr_access(FPU_CSRRW, CSR_FFLAGS, warp, '1, zero, 1'b0, 5'd0);
  endtask

  // One warp instruction from the vector list
  task automatic send_vector(int first, warp_t warp, mask_t mask);
    warp_data_t a;
    warp_data_t b;
    warp_data_t c;
    warp_data_t result;
    fpu_op_e op;
    op = fpu_op_e'(vec_op[first]);
    if (vec_rm[first] == RM_DYN) begin
      warp_data_t frm;
      for (int thread = 0; thread < THREADS; thread++) begin
        frm[thread] = 32'(vec_frm[first+thread]);
      end
      csr_access(FPU_CSRRW, CSR_FRM, warp, '1, frm, 1'b0, 5'd0);
    end
    for (int thread = 0; thread < THREADS; thread++) begin
      a[thread] = vec_a[first+thread];
      b[thread] = vec_b[first+thread];
      c[thread] = vec_c[first+thread];
      result[thread] = vec_result[first+thread];
      if (mask[thread]) model_flags[warp][thread] |= vec_flags[first+thread];
    end
    send(
        op, vec_rm[first], warp, mask, a, b, c, 32'd0, 1'b0, result,
        !(op inside {FPU_FEQ, FPU_FLT, FPU_FLE, FPU_FCLASS, FPU_FCVT_W, FPU_FCVT_WU, FPU_FMV_X_W}));
  endtask

  task automatic send_sfu(int first, warp_t warp, mask_t mask);
    warp_data_t a;
    warp_data_t unused;
    warp_data_t result;
    unused = '0;
    for (int thread = 0; thread < THREADS; thread++) begin
      a[thread] = sfu_a[first+thread];
      result[thread] = sfu_result[first+thread];
      if (mask[thread]) model_flags[warp][thread] |= sfu_flags[first+thread];
    end
    send(fpu_op_e'(sfu_op[first]), 3'd0, warp, mask, a, unused, unused, 32'd0, 1'b0, result, 1'b1);
  endtask

  task automatic launch_warp(warp_t warp);
    csr_in_flight = 1'b1;
    launch.valid = 1'b1;
    launch.warp  = warp;
    @(negedge clk);
    launch.valid = 1'b0;
    launched[warp] = 1'b1;
    for (int thread = 0; thread < THREADS; thread++) begin
      model_frm[warp][thread]   = '0;
      model_flags[warp][thread] = '0;
    end
    csr_in_flight = 1'b0;
  endtask

  // Divider flag pulses and frm lookups, both checked against the model. The
  // frm of a warp is registered, so each negedge checks the warp given at the
  // one before. The lookup check pauses while an fcsr write is between the
  // model and the DUT and for the cycle after it. A warp's fcsr is defined
  // from its first launch on, and reset leaves it as it was.
  logic [WARPS-1:0] launched = '0;
  logic  div_traffic;
  logic  csr_in_flight;
  logic  csr_settling;
  warp_t frm_warp_taken;

  always @(posedge clk) begin
    frm_warp_taken <= fcsr.frm_warp;
    csr_settling   <= csr_in_flight;
  end

  always @(negedge clk) begin
    for (int thread = 0; thread < THREADS; thread++) begin
      if (rst_n && !csr_in_flight && !csr_settling && launched[frm_warp_taken]
          && fcsr.frm[thread] !== model_frm[frm_warp_taken][thread]) begin
        $display("ERROR: divider frm of warp %0d thread %0d is %0d, expected %0d", frm_warp_taken,
                 thread, fcsr.frm[thread], model_frm[frm_warp_taken][thread]);
        errors++;
      end
    end
    fcsr.flags_valid = 1'b0;
    if (rst_n && div_traffic && ($urandom % 3 == 0)) begin
      fcsr.flags_valid = 1'b1;
      fcsr.flags_warp  = warp_t'($urandom % TEST_WARPS);
      fcsr.flags_beat  = beat_t'($urandom % BEATS);
      fcsr.flags_mask  = lane_mask_t'({$urandom, $urandom});
      for (int lane = 0; lane < LANES; lane++) begin
        fcsr.flags[lane] = 5'($urandom);
        if (fcsr.flags_mask[lane]) begin
          model_flags[fcsr.flags_warp][int'(fcsr.flags_beat)*LANES+lane] |= fcsr.flags[lane];
        end
      end
    end
    fcsr.frm_warp = warp_t'($urandom % TEST_WARPS);
  end

  // First work after a reset: an instruction of the warp that stayed idle
  // across it, taken from the first cycle on, then a launch of every other
  // warp. Nothing issued before the reset may come out.
  task automatic resume_after_reset();
    int completed_before;
    int start_cycle;
    completed_before = checked_instructions;
    start_cycle = cycle;
    send_vector(($urandom % 64) * THREADS, warp_t'(TEST_WARPS - 1), '1);
    if (cycle - start_cycle != BEATS) begin
      $display("ERROR: first instruction after reset took %0d cycles, expected %0d",
               cycle - start_cycle, BEATS);
      errors++;
    end
    for (int w = 0; w < TEST_WARPS - 1; w++) launch_warp(warp_t'(w));
    wait_idle();
    read_and_clear_flags(warp_t'(TEST_WARPS - 1));
    wait_idle();
    if (checked_instructions != completed_before + 2) begin
      $display("ERROR: %0d instructions completed after reset, expected 2",
               checked_instructions - completed_before);
      errors++;
    end
  endtask

  // One-edge resets at chosen pipeline states
  typedef enum int unsigned {
    RESET_LANES_FULL,
    RESET_SKID_HELD,
    RESET_SFU_RESULT_HELD,
    RESET_SFU_STALLED,
    RESET_SFU_TAKE,
    RESET_SFU_QUEUED,
    RESET_POINTS
  } reset_point_e;

  localparam int unsigned RESET_WAIT_LIMIT = 4000;

  function automatic logic sfu_point(reset_point_e point);
    return point inside {RESET_SFU_RESULT_HELD, RESET_SFU_STALLED, RESET_SFU_TAKE, RESET_SFU_QUEUED};
  endfunction

  function automatic logic at_reset_point(reset_point_e point);
    case (point)
      RESET_LANES_FULL: return u_dut.stage_valid == '1 && !wb.ready;
      RESET_SKID_HELD: return u_dut.skid_valid;
      RESET_SFU_RESULT_HELD: return u_dut.out_is_sfu && wb.valid && !wb.ready;
      RESET_SFU_STALLED: return !u_dut.u_sfu.advance;
      RESET_SFU_TAKE: return u_dut.sfu_take;
      default: return u_dut.u_sfu.in_valid == '1;
    endcase
  endfunction

  initial begin
    int seed;
    int vectors_done;
    int first;
    int instructions;
    errors = 0;
    checked_lanes = 0;
    checked_instructions = 0;
    cycle = 0;
    ready_percent = 100;
    div_traffic = 1'b0;
    csr_in_flight = 1'b0;
    exec.valid = 1'b0;
    launch.valid = 1'b0;
    launch.warp = '0;
    launch.cta = '0;
    launch.pc = '0;
    launch.mask = '0;
    fcsr.flags_valid = 1'b0;
    for (int w = 0; w < WARPS; w++) next_seq[w] = '0;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    load("vectors.hex", vector_count, 1'b0);
    load("sfu_exact.hex", sfu_count, 1'b1);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int w = 0; w < TEST_WARPS; w++) launch_warp(warp_t'(w));

    // Vectors in batches of one instruction per warp, flags read back per thread
    ready_percent = 70;
    instructions = vector_count / THREADS;
    first = 0;
    while (first < instructions) begin
      int batch;
      batch = (instructions - first < TEST_WARPS) ? instructions - first : TEST_WARPS;
      for (int i = 0; i < batch; i++) begin
        send_vector((first + i) * THREADS, warp_t'(i), random_mask());
      end
      wait_idle();
      for (int i = 0; i < batch; i++) read_and_clear_flags(warp_t'(i));
      first += batch;
    end
    wait_idle();
    $display("vectors: %0d instructions, %0d lanes checked", instructions, checked_lanes);

    // Random fcsr accesses, back to back, with divider flags arriving
    div_traffic = 1'b1;
    for (int round = 0; round < CSR_ROUNDS; round++) begin
      warp_data_t source;
      fpu_op_e op;
      logic [11:0] csr;
      for (int thread = 0; thread < THREADS; thread++) source[thread] = $urandom;
      op = fpu_op_e'(int'(FPU_CSRRW) + $urandom % 3);
      csr = 12'(1 + $urandom % 3);
      // Divider flags must not land between the model update and the access
      div_traffic = 1'b0;
      @(negedge clk);
      csr_access(op, csr, warp_t'($urandom % TEST_WARPS), random_mask(), source, 1'($urandom),
                 5'($urandom));
      div_traffic = 1'b1;
    end
    div_traffic = 1'b0;
    wait_idle();
    $display("fcsr accesses: %0d instructions checked", checked_instructions);

    // Lane results, divider flags and SFU results flowing together
    div_traffic   = 1'b1;
    ready_percent = 50;
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < TEST_WARPS; i++) begin
        if ($urandom % 3 == 0) begin
          send_sfu(($urandom % (sfu_count / THREADS)) * THREADS, warp_t'(i), random_mask());
        end else begin
          int pick;
          pick = $urandom % (vector_count / THREADS);
          while (vec_rm[pick*THREADS] == RM_DYN) pick = $urandom % (vector_count / THREADS);
          send_vector(pick * THREADS, warp_t'(i), random_mask());
        end
      end
      wait_idle();
      div_traffic = 1'b0;
      repeat (2) @(negedge clk);
      for (int i = 0; i < TEST_WARPS; i++) read_and_clear_flags(warp_t'(i));
      wait_idle();
      div_traffic = 1'b1;
    end
    div_traffic = 1'b0;
    wait_idle();

    // Every SFU exact case once, full backpressure mix
    for (int i = 0; i < sfu_count / THREADS; i++) begin
      send_sfu(i * THREADS, warp_t'(i % TEST_WARPS), '1);
    end
    wait_idle();
    for (int i = 0; i < TEST_WARPS; i++) read_and_clear_flags(warp_t'(i));
    wait_idle();

    // SFU instructions back to back with write-back always ready: the SFU
    // lanes take one pass a cycle, so every beat costs LANES / SFU_LANES
    // cycles and the beats of one instruction overlap
    begin
      int start_cycle;
      int cycles;
      int limit;
      ready_percent = 100;
      @(negedge clk);
      start_cycle = cycle;
      for (int i = 0; i < SFU_STREAM; i++) begin
        send_sfu((i % (sfu_count / THREADS)) * THREADS, warp_t'(i % TEST_WARPS), '1);
      end
      wait_idle();
      cycles = cycle - start_cycle;
      limit = SFU_STREAM * BEATS * (LANES / SFU_LANES) + SFU_STREAM_SLACK;
      $display("SFU stream: %0d instructions in %0d cycles (at most %0d)", SFU_STREAM, cycles,
               limit);
      if (cycles > limit) begin
        $display("ERROR: SFU stream took %0d cycles, more than %0d", cycles, limit);
        errors++;
      end
      for (int i = 0; i < TEST_WARPS; i++) read_and_clear_flags(warp_t'(i));
      wait_idle();
    end

    // Launch clears the warp's fcsr
    begin
      warp_data_t source;
      for (int thread = 0; thread < THREADS; thread++) source[thread] = 32'hFF;
      csr_access(FPU_CSRRW, CSR_FCSR, warp_t'(2), '1, source, 1'b0, 5'd0);
      wait_idle();
      launch_warp(warp_t'(2));
      csr_access(FPU_CSRRS, CSR_FCSR, warp_t'(2), '1, source, 1'b0, 5'd0);
      csr_access(FPU_CSRRS, CSR_FCSR, warp_t'(2), '1, source, 1'b0, 5'd0);
      wait_idle();
    end

    // Reset with lane and SFU beats in flight and write-back stalled, then a
    // beat in the first cycle after reset. Nothing issued earlier may come out.
    // The last warp stays idle across the reset, so its fcsr model holds.
    for (int round = 0; round < 6; round++) begin
      ready_percent = 30;
      fork
        begin
          for (int i = 0; i < TEST_WARPS - 1; i++) begin
            if (i % 3 == round % 3) begin
              send_sfu(($urandom % (sfu_count / THREADS)) * THREADS, warp_t'(i), '1);
            end else begin
              send_vector(($urandom % 64) * THREADS, warp_t'(i), '1);
            end
          end
        end
      join_none
      repeat (3 + $urandom % 12) @(negedge clk);
      disable fork;
      rst_n = 1'b0;
      exec.valid = 1'b0;
      ready_percent = 100;
      repeat (1 + round % 3) begin
        @(negedge clk);
        #1;
        if (exec.ready || wb.valid) begin
          $display("ERROR: exec ready or wb valid during reset");
          errors++;
        end
      end
      expected.delete();
      rst_n = 1'b1;
      resume_after_reset();
    end
    $display("reset under traffic: 6 rounds");

    // rst_n low for exactly one rising edge, taken at a falling edge once the
    // pipeline is in the chosen state, so the reset edge sees that state
    for (int round = 0; round < 2 * RESET_POINTS; round++) begin
      reset_point_e point;
      int waited;
      logic reached;
      point = reset_point_e'(round % RESET_POINTS);
      ready_percent = 10 + 10 * (round % 3);
      fork
        begin
          for (int pass = 0; pass < 4; pass++) begin
            for (int i = 0; i < TEST_WARPS - 1; i++) begin
              if (sfu_point(point)) begin
                send_sfu(($urandom % (sfu_count / THREADS)) * THREADS, warp_t'(i), '1);
              end else begin
                send_vector(($urandom % 64) * THREADS, warp_t'(i), '1);
              end
            end
          end
        end
      join_none
      waited  = 0;
      reached = 1'b0;
      while (!reached && waited < RESET_WAIT_LIMIT) begin
        @(negedge clk);
        #3;
        waited++;
        reached = at_reset_point(point);
      end
      disable fork;
      if (!reached) begin
        $display("ERROR: reset point %s never reached", point.name());
        errors++;
      end
      rst_n = 1'b0;
      exec.valid = 1'b0;
      ready_percent = 100;
      @(negedge clk);
      #1;
      if (exec.ready || wb.valid) begin
        $display("ERROR: exec ready or wb valid during reset at %s", point.name());
        errors++;
      end
      expected.delete();
      rst_n = 1'b1;
      #1;
      if (!exec.ready || wb.valid) begin
        $display("ERROR: exec not ready or wb valid right after reset at %s", point.name());
        errors++;
      end
      resume_after_reset();
    end
    $display("one-edge resets: %0d rounds", 2 * RESET_POINTS);

    ready_percent = 100;
    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_fpu: %0d instructions, %0d lanes checked, %0d cycles", checked_instructions,
             checked_lanes, cycle);
    $finish;
  end

endmodule
