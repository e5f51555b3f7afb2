// Unit testbench of the divider: integer ops against a model, FP ops against softfloat vectors
module tb_div;
  import aby_pkg::*;

  localparam int unsigned INT_INSTRUCTIONS = 360;
  localparam int unsigned MAX_INSTRUCTIONS = 2000;
  localparam int unsigned TIMEOUT_CYCLES = 2000000;

  logic clk;
  logic rst_n;

  aby_exec_if exec ();
  aby_wb_if wb ();
  aby_fcsr_if fcsr ();

  aby_div u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .exec (exec.unit),
      .wb   (wb.unit),
      .fcsr (fcsr.user)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Per-thread frm of every warp, looked up by the divider
  logic [THREADS-1:0][2:0] frm_table[WARPS];

  assign fcsr.frm = frm_table[fcsr.frm_warp];

  // Test instructions with their expected results
  typedef struct {
    issue_t                  inst;
    warp_data_t              a;
    warp_data_t              b;
    logic [THREADS-1:0][2:0] thread_rm;
    warp_data_t              result;
    logic [THREADS-1:0][4:0] flags;
  } case_t;

  case_t cases[MAX_INSTRUCTIONS];
  int unsigned case_count;

  // Integer model, written from the RISC-V M extension
  function automatic logic [31:0] model_int(div_op_e op, logic [31:0] a, logic [31:0] b);
    logic overflow;
    overflow = (a == 32'h8000_0000) && (b == 32'hffff_ffff);
    case (op)
      DIV_DIV: begin
        if (b == 0) return 32'hffff_ffff;
        if (overflow) return a;
        return 32'($signed(a) / $signed(b));
      end
      DIV_DIVU: begin
        if (b == 0) return 32'hffff_ffff;
        return a / b;
      end
      DIV_REM: begin
        if (b == 0) return a;
        if (overflow) return 32'd0;
        return 32'($signed(a) % $signed(b));
      end
      DIV_REMU: begin
        if (b == 0) return a;
        return a % b;
      end
      default: return 'x;
    endcase
  endfunction

  function automatic logic [31:0] random_word();
    logic [31:0] edges[10] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'hffff_ffff,
        32'h8000_0000,
        32'h7fff_ffff,
        32'h8000_0001,
        32'h0000_0002,
        32'hffff_fffe,
        32'h0001_0000,
        32'h0000_ffff
    };
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 30) return edges[$urandom_range(9)];
    if (pick < 45) return 32'($signed($urandom_range(200)) - 100);
    if (pick < 60) return $urandom >> $urandom_range(31);
    return $urandom;
  endfunction

  function automatic mask_t random_mask();
    int unsigned pick;
    mask_t mask;
    pick = $urandom_range(99);
    if (pick < 50) return '1;
    if (pick < 75) return $urandom;
    if (pick < 85) begin
      mask = '0;
      mask[$urandom_range(THREADS-1)] = 1'b1;
      return mask;
    end
    if (pick < 92) return 32'h0000_00ff << (8 * $urandom_range(3));
    return 32'hffff_0000;
  endfunction

  function automatic issue_t random_issue(div_op_e op, logic [2:0] rm);
    issue_t inst;
    inst = '0;
    inst.uop.pc = {$urandom, 2'b00};
    inst.uop.unit = UNIT_DIV;
    inst.uop.op = 6'(op);
    inst.uop.rm = rm;
    inst.uop.rd = reg_t'($urandom);
    inst.uop.rd_en = ($urandom_range(9) != 0);
    inst.uop.rd_fp = (op inside {DIV_FDIV, DIV_FSQRT});
    inst.warp = warp_t'($urandom_range(WARPS - 1));
    inst.seq = seq_t'($urandom);
    inst.mask = random_mask();
    return inst;
  endfunction

  task automatic build_int_cases();
    for (int i = 0; i < INT_INSTRUCTIONS; i++) begin
      div_op_e op;
      op = div_op_e'($urandom_range(DIV_REMU));
      cases[case_count].inst = random_issue(op, 3'($urandom_range(4)));
      for (int t = 0; t < THREADS; t++) begin
        logic [31:0] a;
        logic [31:0] b;
        a = random_word();
        b = random_word();
        if ($urandom_range(19) == 0) b = 32'hffff_ffff;
        if ($urandom_range(15) == 0) begin
          a = 32'h8000_0000;
          b = 32'hffff_ffff;
        end
        cases[case_count].a[t] = a;
        cases[case_count].b[t] = b;
        cases[case_count].thread_rm[t] = '0;
        cases[case_count].result[t] = model_int(op, a, b);
        cases[case_count].flags[t] = '0;
      end
      case_count++;
    end
  endtask

  task automatic load_fp_cases();
    int file;
    int fields;
    int op;
    int static_rm;
    int thread_rm;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] result;
    int flags;
    file = $fopen("fp_vectors.txt", "r");
    if (file == 0) $fatal(1, "FAIL fp_vectors.txt missing (run the prepare script)");
    while (!$feof(
        file
    ) && case_count < MAX_INSTRUCTIONS) begin
      for (int t = 0; t < THREADS; t++) begin
        fields =
            $fscanf(file, "%d %d %d %h %h %h %d\n", op, static_rm, thread_rm, a, b, result, flags);
        if (fields != 7) begin
          if (t == 0) break;
          $fatal(1, "FAIL malformed vector file");
        end
        if (t == 0) begin
          cases[case_count].inst = random_issue(div_op_e'(op), 3'(static_rm));
        end
        cases[case_count].a[t] = a;
        cases[case_count].b[t] = b;
        cases[case_count].thread_rm[t] = 3'(thread_rm);
        cases[case_count].result[t] = result;
        cases[case_count].flags[t] = 5'(flags);
        if (t == THREADS - 1) case_count++;
      end
    end
    $fclose(file);
  endtask

  // Expected beat at the write-back port
  typedef struct {
    int unsigned index;
    beat_t       beat;
  } expect_t;

  expect_t     expected      [$];
  logic        flags_due;
  expect_t     flags_expected;

  int unsigned ready_percent;
  int unsigned next_case;
  int unsigned beat_index;
  int unsigned beats_checked;
  int unsigned lanes_checked;
  int unsigned flags_checked;
  int unsigned errors;
  logic        traffic_on;

  task automatic fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  // Corner cases seen among the checked lanes
  int unsigned seen[string];

  function automatic logic is_subnormal(logic [31:0] value);
    return value[30:23] == '0 && value[22:0] != '0;
  endfunction

  function automatic logic is_nan(logic [31:0] value, logic quiet);
    return value[30:23] == '1 && value[22:0] != '0 && value[22] == quiet;
  endfunction

  task automatic note(string name);
    seen[name] = seen.exists(name) ? seen[name] + 1 : 1;
  endtask

  task automatic tally(case_t c, int unsigned t);
    div_op_e op;
    op = div_op_e'(c.inst.uop.op);
    note(op.name());
    if (op inside {DIV_FDIV, DIV_FSQRT}) begin
      note($sformatf("%s rm %0d", op.name(), c.thread_rm[t]));
      if (c.inst.uop.rm == RM_DYN) note("dynamic rounding");
      if (c.flags[t][4]) note($sformatf("%s NV", op.name()));
      if (c.flags[t][3]) note("DZ");
      if (c.flags[t][2]) note("OF");
      if (c.flags[t][1]) note("UF");
      if (c.flags[t][0]) note($sformatf("%s NX", op.name()));
      if (is_subnormal(c.result[t])) note("subnormal result");
      if (is_subnormal(c.a[t])) note($sformatf("%s subnormal input", op.name()));
      if (is_nan(c.a[t], 1'b0)) note($sformatf("%s signalling NaN input", op.name()));
      if (is_nan(c.a[t], 1'b1)) note($sformatf("%s quiet NaN input", op.name()));
      if (c.a[t][30:0] == 31'h7f80_0000) note($sformatf("%s infinity input", op.name()));
      if (c.a[t][30:0] == '0) note($sformatf("%s zero input", op.name()));
      if (op == DIV_FDIV && is_subnormal(c.b[t])) note("FDIV subnormal divisor");
    end else begin
      if (c.b[t] == '0) note($sformatf("%s by zero", op.name()));
      if (c.a[t] == 32'h8000_0000 && c.b[t] == '1) note($sformatf("%s overflow", op.name()));
    end
  endtask

  // Rounding modes of a case, set as its first beat is taken. The divider
  // reads them while it works, and a warp's modes cannot change then.
  task automatic set_rounding(case_t c);
    for (int w = 0; w < WARPS; w++) begin
      for (int t = 0; t < THREADS; t++) begin
        frm_table[w][t] = 3'($urandom_range(4));
      end
    end
    frm_table[c.inst.warp] = c.thread_rm;
  endtask

  // Driver: beats of each case in order, held until accepted
  task automatic drive_beat();
    case_t c;
    c = cases[next_case];
    exec.valid <= 1'b1;
    exec.inst  <= c.inst;
    exec.beat  <= beat_t'(beat_index);
    for (int lane = 0; lane < LANES; lane++) begin
      exec.a[lane] <= c.a[beat_index*LANES+lane];
      exec.b[lane] <= c.b[beat_index*LANES+lane];
      exec.c[lane] <= $urandom;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // A case cut off by reset is given again from its first beat
      expected.delete();
      beat_index = 0;
      if (traffic_on && next_case < case_count) begin
        drive_beat();
      end else begin
        exec.valid <= 1'b0;
      end
    end else begin
      if (exec.valid && exec.ready) begin
        if (beat_index == 0) begin
          set_rounding(cases[next_case]);
        end
        expected.push_back('{index: next_case, beat: exec.beat});
        beat_index++;
        if (beat_index == BEATS) begin
          beat_index = 0;
          next_case++;
        end
      end
      if (!exec.valid || exec.ready) begin
        if (traffic_on && next_case < case_count && ($urandom_range(
                3
            ) != 0 || beat_index != 0)) begin
          drive_beat();
        end else begin
          exec.valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    wb.ready <= ($urandom_range(99) < ready_percent);
  end

  // Monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      if (exec.ready) fail("exec ready during reset");
      flags_due = 1'b0;
    end else begin
      // Flags of the beat taken in the cycle before
      if (fcsr.flags_valid !== flags_due) begin
        fail($sformatf("flags valid %b, expected %b", fcsr.flags_valid, flags_due));
      end else if (flags_due) begin
        case_t c;
        c = cases[flags_expected.index];
        if (fcsr.flags_warp !== c.inst.warp || fcsr.flags_beat !== flags_expected.beat
            || fcsr.flags_mask !== c.inst.mask[32'(flags_expected.beat)*LANES+:LANES]) begin
          fail($sformatf("case %0d: flags header mismatch", flags_expected.index));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          int unsigned t;
          t = 32'(flags_expected.beat) * LANES + lane;
          if (c.inst.mask[t]) begin
            flags_checked++;
            if (fcsr.flags[lane] !== c.flags[t]) begin
              fail($sformatf(
                   "case %0d %s rm %0d thread %0d: %08h, %08h flags %05b expected %05b",
                   flags_expected.index,
                   div_op_e'(c.inst.uop.op),
                   c.thread_rm[t],
                   t,
                   c.a[t],
                   c.b[t],
                   fcsr.flags[lane],
                   c.flags[t]
                   ));
            end
          end
        end
      end
      flags_due = 1'b0;
      if (wb.valid && wb.ready) begin
        if (expected.size() == 0) begin
          fail("write-back beat with nothing expected");
        end else begin
          expect_t e;
          case_t   c;
          div_op_e op;
          logic    is_fp;
          e = expected.pop_front();
          c = cases[e.index];
          op = div_op_e'(c.inst.uop.op);
          is_fp = op inside {DIV_FDIV, DIV_FSQRT};
          beats_checked++;
          if (wb.warp !== c.inst.warp || wb.seq !== c.inst.seq || wb.pc !== c.inst.uop.pc
              || wb.mask !== c.inst.mask || wb.rd !== c.inst.uop.rd
              || wb.rd_en !== c.inst.uop.rd_en || wb.rd_fp !== c.inst.uop.rd_fp
              || wb.wr_en !== c.inst.uop.rd_en || wb.fma_acc !== 1'b0 || wb.beat !== e.beat
              || wb.last !== (32'(e.beat) == BEATS - 1)) begin
            fail($sformatf("header mismatch in case %0d beat %0d", e.index, e.beat));
          end
          flags_due = is_fp;
          flags_expected = e;
          for (int lane = 0; lane < LANES; lane++) begin
            int unsigned t;
            t = 32'(e.beat) * LANES + lane;
            if (c.inst.mask[t]) begin
              if (c.inst.uop.rd_en) begin
                lanes_checked++;
                tally(c, t);
                if (wb.data[lane] !== c.result[t]) begin
                  fail($sformatf(
                       "case %0d %s rm %0d thread %0d: %08h, %08h gave %08h expected %08h",
                       e.index,
                       op.name(),
                       c.thread_rm[t],
                       t,
                       c.a[t],
                       c.b[t],
                       wb.data[lane],
                       c.result[t]
                       ));
                end
              end
            end
          end
        end
      end
    end
  end

  // One-edge resets at chosen points of an instruction
  typedef enum int unsigned {
    RESET_TAKING_IN,
    RESET_DIVIDING,
    RESET_PASS_END,
    RESET_SEND_STALLED,
    RESET_BEAT_TAKEN,
    RESET_FLAGS_DUE,
    RESET_POINTS
  } reset_point_e;

  localparam int unsigned SHORT_RESETS = 2 * RESET_POINTS;
  localparam int unsigned SHORT_RESET_FIRST_CASE = 60;
  localparam int unsigned SHORT_RESET_SPACING = 80;

  int unsigned short_resets;
  int unsigned point_resets[RESET_POINTS];
  logic [5:0] reset_step;

  // Sampled at the falling edge, so these are the values the reset edge sees.
  // With one beat per instruction there is no partly collected case, so the
  // FP rounding-mode cycle stands in for it.
  function automatic logic at_reset_point(reset_point_e point);
    case (point)
      RESET_TAKING_IN: begin
        if (BEATS > 1) return u_dut.state == u_dut.STATE_COLLECT && beat_index != 0;
        return u_dut.state == u_dut.STATE_ROUNDING;
      end
      RESET_DIVIDING: return u_dut.state == u_dut.STATE_STEP && u_dut.steps_left == reset_step;
      RESET_PASS_END: return u_dut.state inside {u_dut.STATE_FINISH, u_dut.STATE_WRITE};
      RESET_SEND_STALLED: return wb.valid && !wb.ready;
      RESET_BEAT_TAKEN: return wb.valid && wb.ready && u_dut.is_fp;
      default: return fcsr.flags_valid;
    endcase
  endfunction

  // rst_n goes low at a falling edge and high at the next one, so exactly one
  // rising edge sees it. The driver gives the waiting case again through that edge.
  task automatic reset_one_edge(reset_point_e point);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    short_resets++;
    point_resets[point]++;
    reset_step = 6'($urandom_range(1, 25));
    #1;
    if (wb.valid) fail($sformatf("write-back valid right after reset at %s", point.name()));
    if (fcsr.flags_valid) fail($sformatf("flags valid right after reset at %s", point.name()));
    if (!(exec.valid && exec.ready)) begin
      fail($sformatf("beat not taken in the first cycle after reset at %s", point.name()));
    end
  endtask

  // Sequence
  string required[] = '{
      "DIV_DIV by zero",
      "DIV_DIVU by zero",
      "DIV_REM by zero",
      "DIV_REMU by zero",
      "DIV_DIV overflow",
      "DIV_REM overflow",
      "DIV_FDIV rm 0",
      "DIV_FDIV rm 1",
      "DIV_FDIV rm 2",
      "DIV_FDIV rm 3",
      "DIV_FDIV rm 4",
      "DIV_FSQRT rm 0",
      "DIV_FSQRT rm 1",
      "DIV_FSQRT rm 2",
      "DIV_FSQRT rm 3",
      "DIV_FSQRT rm 4",
      "dynamic rounding",
      "DIV_FDIV NV",
      "DIV_FSQRT NV",
      "DZ",
      "OF",
      "UF",
      "DIV_FDIV NX",
      "DIV_FSQRT NX",
      "subnormal result",
      "DIV_FDIV subnormal input",
      "DIV_FSQRT subnormal input",
      "FDIV subnormal divisor",
      "DIV_FDIV signalling NaN input",
      "DIV_FSQRT signalling NaN input",
      "DIV_FDIV quiet NaN input",
      "DIV_FSQRT quiet NaN input",
      "DIV_FDIV infinity input",
      "DIV_FSQRT infinity input",
      "DIV_FDIV zero input",
      "DIV_FSQRT zero input"
  };

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    case_count = 0;
    next_case = 0;
    beat_index = 0;
    beats_checked = 0;
    lanes_checked = 0;
    flags_checked = 0;
    errors = 0;
    traffic_on = 1'b0;
    ready_percent = 100;
    short_resets = 0;
    exec.valid = 1'b0;
    wb.ready = 1'b1;
    for (int w = 0; w < WARPS; w++) frm_table[w] = '0;
    foreach (point_resets[i]) point_resets[i] = 0;
    reset_step = 6'd20;
    build_int_cases();
    load_fp_cases();
    if (case_count <= INT_INSTRUCTIONS) $fatal(1, "FAIL no FP vectors loaded");
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    traffic_on = 1'b1;
    rst_n <= 1'b1;

    // Reset once while a case is in the recurrence, with the next case waiting
    cycles = 0;
    while (!(next_case > 20 && u_dut.state == u_dut.STATE_STEP) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (wb.valid) fail("write-back valid right after reset");

    // Remaining traffic, with back-pressure that changes over the run
    while ((next_case < case_count || expected.size() != 0 || exec.valid)
           && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % 5000 == 0) ready_percent = (ready_percent == 100) ? 30 : 100;
      if (short_resets < SHORT_RESETS
          && next_case >= SHORT_RESET_FIRST_CASE + short_resets * SHORT_RESET_SPACING) begin
        reset_point_e point;
        point = reset_point_e'(short_resets % RESET_POINTS);
        @(negedge clk);
        if (at_reset_point(point)) reset_one_edge(point);
      end
    end
    if (cycles >= TIMEOUT_CYCLES) fail("timed out");
    if (short_resets != SHORT_RESETS) begin
      fail($sformatf("%0d of %0d one-edge resets happened", short_resets, SHORT_RESETS));
    end
    foreach (required[i]) begin
      if (!seen.exists(required[i])) fail($sformatf("no checked lane with %s", required[i]));
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    foreach (seen[name]) $display("checked %6d lanes: %s", seen[name], name);
    for (int point = 0; point < RESET_POINTS; point++) begin
      $display("one-edge resets at %s: %0d", reset_point_e'(point), point_resets[point]);
    end
    $display("PASS div: %0d cases, %0d beats, %0d lane results, %0d lane flags checked",
             case_count, beats_checked, lanes_checked, flags_checked);
    $finish;
  end

endmodule
