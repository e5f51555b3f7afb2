// SFU accuracy test: every case against an mpmath reference, error in ulp,
// with beats streamed back to back
module tb_sfu;
  import aby_pkg::*;

  localparam int unsigned MAX_CASES = 131072;
  localparam int unsigned FUNCS = 4;
  localparam real ULP_LIMIT = 2.0;
  localparam int unsigned THROUGHPUT_BEATS = 64;
  localparam int unsigned UNIT_BEATS = 4;
  // Pipeline fill and drain of the last beat
  localparam int unsigned THROUGHPUT_SLACK = 16;
  localparam real TWO_TO_128 = 340282366920938463463374607431768211456.0;
  localparam real SMALLEST_NORMAL = 1.1754943508222875e-38;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic start;
  logic ready;
  logic [1:0] func;
  lane_mask_t lanes;
  lane_data_t operands;
  logic take;
  logic done;
  lane_data_t results;
  lane_flags_t flags;

  aby_fpu_sfu #(
      .MAX_BEATS(UNIT_BEATS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .ready   (ready),
      .func    (func),
      .lanes   (lanes),
      .operands(operands),
      .take    (take),
      .done    (done),
      .results (results),
      .flags   (flags)
  );

  // Cases
  logic [1:0] case_func[MAX_CASES];
  word_t case_input[MAX_CASES];
  logic case_exact[MAX_CASES];
  word_t case_result[MAX_CASES];
  logic [4:0] case_flags[MAX_CASES];
  real case_reference[MAX_CASES];
  real case_ulp[MAX_CASES];
  int case_count;

  int errors;
  int checked[FUNCS];
  real worst[FUNCS];
  word_t worst_input[FUNCS];
  string names[FUNCS] = '{"FRCP", "FRSQRT", "FLOG2", "FEXP2"};

  task automatic load(string name);
    int fd;
    int fields;
    logic [31:0] f, x, kind, result, fl;
    logic [63:0] reference, ulp;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    case_count = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h\n", f, x, kind, result, fl, reference, ulp);
      if (fields != 7) break;
      case_func[case_count] = f[1:0];
      case_input[case_count] = x;
      case_exact[case_count] = kind[0];
      case_result[case_count] = result;
      case_flags[case_count] = fl[4:0];
      case_reference[case_count] = $bitstoreal(reference);
      case_ulp[case_count] = $bitstoreal(ulp);
      case_count++;
    end
    $fclose(fd);
    if (case_count == 0) $fatal(1, "%s: no cases", name);
  endtask

  function automatic real pow2(int exponent);
    real scale;
    scale = 1.0;
    for (int i = 0; i < exponent; i++) scale = scale * 2.0;
    for (int i = 0; i > exponent; i--) scale = scale / 2.0;
    return scale;
  endfunction

  function automatic real value_of(word_t bits);
    real magnitude;
    if (bits[30:23] == 8'hFF) begin
      magnitude = TWO_TO_128;
    end else if (bits[30:23] == 8'd0) begin
      magnitude = real'(bits[22:0]) * pow2(-149);
    end else begin
      magnitude = real'({1'b1, bits[22:0]}) * pow2(int'(bits[30:23]) - 150);
    end
    return bits[31] ? -magnitude : magnitude;
  endfunction

  task automatic check(int index, word_t got, logic [4:0] got_flags);
    int  f;
    real error;
    f = int'(case_func[index]);
    checked[f]++;
    if (case_exact[index]) begin
      if (got !== case_result[index] || got_flags !== case_flags[index]) begin
        if (errors < 40) begin
          $display("ERROR: %s(%08h) = %08h flags %02h, expected %08h flags %02h", names[f],
                   case_input[index], got, got_flags, case_result[index], case_flags[index]);
        end
        errors++;
      end
      return;
    end
    if (got[30:23] == 8'hFF && got[22:0] != '0) begin
      error = 1.0e9;
    end else if (got[30:0] == '0 && case_reference[index] < SMALLEST_NORMAL &&
                 case_reference[index] > -SMALLEST_NORMAL) begin
      error = 0.0;
    end else begin
      error = (value_of(got) - case_reference[index]) / case_ulp[index];
      if (error < 0.0) error = -error;
    end
    if (error > worst[f]) begin
      worst[f] = error;
      worst_input[f] = case_input[index];
    end
    if (error > ULP_LIMIT || got_flags != '0) begin
      if (errors < 40) begin
        $display("ERROR: %s(%08h) = %08h flags %02h, reference %e, error %f ulp", names[f],
                 case_input[index], got, got_flags, case_reference[index], error);
      end
      errors++;
    end
  endtask

  // Beats waiting to start and beats in the unit, in order
  typedef struct {
    logic [1:0] which;
    int index[LANES];
    lane_mask_t mask;
  } sfu_beat_t;

  sfu_beat_t to_send[$];
  int first_beat[FUNCS][LANES];
  sfu_beat_t in_unit[$];
  int take_percent;
  int beats_taken;

  // Start a beat whenever the unit has room
  always @(negedge clk) begin
    start = 1'b0;
    operands = 'x;
    if (rst_n && ready && to_send.size() != 0) begin
      sfu_beat_t beat;
      beat  = to_send.pop_front();
      start = 1'b1;
      func  = beat.which;
      lanes = beat.mask;
      for (int lane = 0; lane < LANES; lane++) begin
        operands[lane] = beat.mask[lane] ? case_input[beat.index[lane]] : $urandom;
      end
      in_unit.push_back(beat);
    end
  end

  // Take results, at random under backpressure, checking each against its beat
  always @(negedge clk) begin
    take = 1'b0;
    if (rst_n && done && ($urandom % 100) < take_percent) begin
      sfu_beat_t beat;
      if (in_unit.size() == 0) $fatal(1, "SFU result without a beat");
      beat = in_unit.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        if (beat.mask[lane]) check(beat.index[lane], results[lane], flags[lane]);
      end
      take = 1'b1;
      beats_taken++;
    end
  end

  task automatic queue_beat(logic [1:0] which, int index[LANES], lane_mask_t mask);
    sfu_beat_t beat;
    beat.which = which;
    beat.index = index;
    beat.mask  = mask;
    to_send.push_back(beat);
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (to_send.size() != 0 || in_unit.size() != 0) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4000000) $fatal(1, "SFU never finished");
    end
  endtask

  // One-edge resets at chosen states of the unit
  typedef enum int unsigned {
    RESET_OPERANDS_QUEUED,
    RESET_MID_BEAT,
    RESET_LANES_STALLED,
    RESET_RESULT_TAKEN,
    RESET_RESULT_LEAVING,
    RESET_UNIT_FULL,
    RESET_POINTS
  } reset_point_e;

  localparam int unsigned RESET_WAIT_LIMIT = 4000;
  localparam int unsigned RESET_QUEUE = 40;

  function automatic logic at_reset_point(reset_point_e point);
    case (point)
      RESET_OPERANDS_QUEUED: return u_dut.in_valid == '1;
      RESET_MID_BEAT: return u_dut.stage_valid != '0 && u_dut.issue_pass != '0;
      RESET_LANES_STALLED: return !u_dut.advance;
      RESET_RESULT_TAKEN: return take;
      RESET_RESULT_LEAVING: return u_dut.leave && u_dut.stage_last[$bits(u_dut.stage_last)-1];
      default: return 32'(u_dut.held) == UNIT_BEATS;
    endcase
  endfunction

  task automatic queue_random_beat();
    int index[LANES];
    logic [1:0] which;
    which = 2'($urandom % FUNCS);
    for (int lane = 0; lane < LANES; lane++) begin
      int pick;
      pick = $urandom % case_count;
      while (case_func[pick] != which) pick = $urandom % case_count;
      index[lane] = pick;
    end
    queue_beat(which, index, ($urandom % 4 == 0) ? lane_mask_t'({$urandom, $urandom}) : '1);
  endtask

  // Called after the start and take processes of a falling edge. rst_n is low
  // for the next rising edge only and high again before the falling edge
  // after it, where a queued beat must start.
  task automatic reset_one_edge(reset_point_e point);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_unit.delete();
    @(negedge clk);
    #1;
    if (!ready || done) begin
      $display("ERROR: ready %b done %b right after reset at %s", ready, done, point.name());
      errors++;
    end
    if (!start) begin
      $display("ERROR: no beat started in the first cycle after reset at %s", point.name());
      errors++;
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    for (int f = 0; f < FUNCS; f++) begin
      checked[f] = 0;
      worst[f] = 0.0;
      worst_input[f] = '0;
    end
    start = 1'b0;
    take = 1'b0;
    take_percent = 0;
    beats_taken = 0;
    for (int f = 0; f < FUNCS; f++) first_beat[f][0] = -1;
    func = '0;
    lanes = '0;
    operands = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    load("sfu_cases.hex");

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every case, with results taken at random
    take_percent = 60;
    for (int f = 0; f < FUNCS; f++) begin
      int index  [LANES];
      int filled;
      filled = 0;
      for (int i = 0; i < case_count; i++) begin
        if (int'(case_func[i]) == f) begin
          index[filled] = i;
          filled++;
          if (filled == LANES) begin
            lane_mask_t mask;
            if (first_beat[f][0] < 0) first_beat[f] = index;
            mask = ($urandom % 8 == 0) ? lane_mask_t'({$urandom, $urandom}) : '1;
            queue_beat(2'(f), index, mask);
            if (mask != '1) queue_beat(2'(f), index, ~mask);
            filled = 0;
          end
        end
      end
      if (filled != 0) queue_beat(2'(f), index, lane_mask_t'((64'd1 << filled) - 1));
    end
    drain();

    // Throughput: with every result taken at once the lanes take one pass a
    // cycle, so a beat costs LANES / SFU_LANES cycles
    take_percent = 100;
    begin
      longint start_time;
      longint cycles;
      int taken_before;
      taken_before = beats_taken;
      @(negedge clk);
      start_time = $time;
      for (int n = 0; n < THROUGHPUT_BEATS; n++) begin
        queue_beat(2'(n % FUNCS), first_beat[n%FUNCS], '1);
      end
      drain();
      cycles = ($time - start_time) / 10;
      $display("throughput: %0d beats in %0d cycles, %0d passes a beat",
               beats_taken - taken_before, cycles, LANES / SFU_LANES);
      if (cycles > THROUGHPUT_BEATS * (LANES / SFU_LANES) + THROUGHPUT_SLACK) begin
        $display("ERROR: %0d beats took %0d cycles, expected at most %0d", THROUGHPUT_BEATS,
                 cycles, THROUGHPUT_BEATS * (LANES / SFU_LANES) + THROUGHPUT_SLACK);
        errors++;
      end
    end

    // Resets between the unit's own states, with results checked after each
    for (int round = 0; round < 2 * RESET_POINTS; round++) begin
      reset_point_e point;
      int waited;
      logic reached;
      point = reset_point_e'(round % RESET_POINTS);
      take_percent = (point inside {RESET_LANES_STALLED, RESET_UNIT_FULL}) ? 5 : 40;
      waited = 0;
      reached = 1'b0;
      while (!reached && waited < RESET_WAIT_LIMIT) begin
        while (to_send.size() < RESET_QUEUE) queue_random_beat();
        @(negedge clk);
        #2;
        waited++;
        reached = at_reset_point(point);
      end
      if (!reached) begin
        $display("ERROR: reset point %s never reached", point.name());
        errors++;
      end
      reset_one_edge(point);
    end
    take_percent = 100;
    drain();
    $display("one-edge resets: %0d rounds", 2 * RESET_POINTS);

    for (int f = 0; f < FUNCS; f++) begin
      $display("%-7s %6d cases, worst error %.3f ulp at input %08h", names[f], checked[f],
               worst[f], worst_input[f]);
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_sfu");
    $finish;
  end

endmodule
