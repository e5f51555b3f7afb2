// Compare, min/max, sign injection, classify, move and integer conversion
// ops of one FP lane. Everything except the conversions finishes in stage 1.
// The conversions shift in stage 1 and round in stage 2, and operand a passes
// through unchanged for the moves and fcsr accesses.
module aby_fpu_misc
  import aby_pkg::*;
(
    input  logic    [1:0] stage_clk,
    input  fpu_op_e       op,
    input  logic    [2:0] rm,
    input  word_t         a,
    input  word_t         b,
    output word_t         result,
    output logic    [4:0] flags
);

  localparam word_t CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [4:0] FLAG_NV = 5'b10000;
  localparam logic [4:0] FLAG_NX = 5'b00001;
  localparam int unsigned FRACTION_W = 25;

  typedef enum logic [1:0] {
    FINISH_DONE,
    FINISH_TO_INT,
    FINISH_TO_FLOAT
  } finish_e;

  function automatic logic round_up(logic [2:0] mode, logic sign, logic lsb, logic guard,
                                    logic sticky);
    case (mode)
      RM_RNE:  return guard && (sticky || lsb);
      RM_RDN:  return sign && (guard || sticky);
      RM_RUP:  return !sign && (guard || sticky);
      RM_RMM:  return guard;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [5:0] lead_zeros_32(logic [31:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        count = 6'(31 - i);
      end
    end
    return count;
  endfunction

  // Operand classes
  logic a_zero;
  logic a_subnormal;
  logic a_inf;
  logic a_nan;
  logic a_snan;
  logic b_zero;
  logic b_nan;
  logic b_snan;

  always_comb begin
    a_zero = a[30:0] == '0;
    b_zero = b[30:0] == '0;
    a_subnormal = a[30:23] == '0 && !a_zero;
    a_inf = a[30:23] == 8'hFF && a[22:0] == '0;
    a_nan = a[30:23] == 8'hFF && a[22:0] != '0;
    b_nan = b[30:23] == 8'hFF && b[22:0] != '0;
    a_snan = a_nan && !a[22];
    b_snan = b_nan && !b[22];
  end

  // Ordering with -0 below +0, for min and max
  logic a_below_b;
  logic both_zero;
  logic equal;
  logic less;

  always_comb begin
    if (a[31] != b[31]) begin
      a_below_b = a[31];
    end else if (!a[31]) begin
      a_below_b = a[30:0] < b[30:0];
    end else begin
      a_below_b = a[30:0] > b[30:0];
    end
    both_zero = a_zero && b_zero;
    equal = !a_nan && !b_nan && (a == b || both_zero);
    less = !a_nan && !b_nan && !both_zero && a_below_b;
  end

  // Float to integer, shift step
  logic [7:0] a_exp;
  logic [23:0] a_sig;
  logic [32:0] int_whole;
  logic int_guard;
  logic int_sticky;
  logic int_huge;

  always_comb begin
    logic [23+FRACTION_W:0] shifted;
    logic [7:0] right_shift;
    a_exp = (a[30:23] == '0) ? 8'd1 : a[30:23];
    a_sig = {a[30:23] != '0, a[22:0]};
    int_huge = a[30:23] >= 8'd159;
    int_whole = '0;
    int_guard = 1'b0;
    int_sticky = 1'b0;
    shifted = '0;
    right_shift = 8'd150 - a_exp;
    if (a_exp >= 8'd150) begin
      int_whole = 33'(a_sig) << (a_exp - 8'd150);
    end else if (right_shift > 8'(FRACTION_W)) begin
      int_sticky = !a_zero;
    end else begin
      shifted = {a_sig, FRACTION_W'(0)} >> right_shift;
      int_whole = 33'(shifted[23+FRACTION_W:FRACTION_W]);
      int_guard = shifted[FRACTION_W-1];
      int_sticky = shifted[FRACTION_W-2:0] != '0;
    end
  end

  // Integer to float, normalize step
  logic to_float_sign;
  logic [31:0] to_float_magnitude;
  logic [5:0] to_float_lead;

  always_comb begin
    to_float_sign = op == FPU_FCVT_S_W && a[31];
    to_float_magnitude = to_float_sign ? -a : a;
    to_float_lead = lead_zeros_32(to_float_magnitude);
  end

  // Single-stage results
  word_t simple_value;
  logic [4:0] simple_flags;
  finish_e finish;

  always_comb begin
    simple_value = a;
    simple_flags = '0;
    finish = FINISH_DONE;
    case (op)
      FPU_FMIN, FPU_FMAX: begin
        if (a_nan && b_nan) begin
          simple_value = CANONICAL_NAN;
        end else if (a_nan) begin
          simple_value = b;
        end else if (b_nan) begin
          simple_value = a;
        end else begin
          simple_value = ((op == FPU_FMIN) == a_below_b) ? a : b;
        end
        simple_flags = (a_snan || b_snan) ? FLAG_NV : 5'd0;
      end
      FPU_FSGNJ: simple_value = {b[31], a[30:0]};
      FPU_FSGNJN: simple_value = {!b[31], a[30:0]};
      FPU_FSGNJX: simple_value = {a[31] ^ b[31], a[30:0]};
      FPU_FEQ: begin
        simple_value = 32'(equal);
        simple_flags = (a_snan || b_snan) ? FLAG_NV : 5'd0;
      end
      FPU_FLT, FPU_FLE: begin
        simple_value = 32'(op == FPU_FLT ? less : less || equal);
        simple_flags = (a_nan || b_nan) ? FLAG_NV : 5'd0;
      end
      FPU_FCLASS: begin
        simple_value = '0;
        simple_value[0] = a[31] && a_inf;
        simple_value[1] = a[31] && !a_inf && !a_nan && !a_zero && !a_subnormal;
        simple_value[2] = a[31] && a_subnormal;
        simple_value[3] = a[31] && a_zero;
        simple_value[4] = !a[31] && a_zero;
        simple_value[5] = !a[31] && a_subnormal;
        simple_value[6] = !a[31] && !a_inf && !a_nan && !a_zero && !a_subnormal;
        simple_value[7] = !a[31] && a_inf;
        simple_value[8] = a_snan;
        simple_value[9] = a_nan && !a_snan;
      end
      FPU_FCVT_W, FPU_FCVT_WU: finish = FINISH_TO_INT;
      FPU_FCVT_S_W, FPU_FCVT_S_WU: finish = FINISH_TO_FLOAT;
      default: ;
    endcase
  end

  // Stage 1 registers
  finish_e s1_finish;
  word_t s1_simple_value;
  logic [4:0] s1_simple_flags;
  logic [2:0] s1_rm;
  logic s1_sign;
  logic s1_unsigned;
  logic s1_nan;
  logic s1_huge;
  logic [32:0] s1_whole;
  logic s1_guard;
  logic s1_sticky;
  logic [30:0] s1_normalized;
  logic [7:0] s1_float_exp;
  logic s1_float_zero;

  always_ff @(posedge stage_clk[0]) begin
    s1_finish <= finish;
    s1_simple_value <= simple_value;
    s1_simple_flags <= simple_flags;
    s1_rm <= rm;
    s1_unsigned <= op inside {FPU_FCVT_WU, FPU_FCVT_S_WU};
    s1_nan <= a_nan;
    s1_huge <= int_huge;
    s1_whole <= int_whole;
    s1_guard <= int_guard;
    s1_sticky <= int_sticky;
    s1_sign <= (finish == FINISH_TO_FLOAT) ? to_float_sign : a[31];
    s1_normalized <= 31'(to_float_magnitude << to_float_lead[4:0]);
    s1_float_exp <= 8'd158 - 8'(to_float_lead);
    s1_float_zero <= to_float_magnitude == '0;
  end

  // Stage 2: round the conversions. Out-of-range and NaN inputs saturate with
  // NV only, as RISC-V specifies.
  logic [32:0] whole_rounded;
  logic to_int_invalid;
  word_t to_int_value;
  logic [30:0] float_rounded;
  word_t value;
  logic [4:0] value_flags;

  always_comb begin
    whole_rounded = s1_whole + 33'(round_up(s1_rm, s1_sign, s1_whole[0], s1_guard, s1_sticky));
    if (s1_unsigned) begin
      to_int_invalid = s1_nan || s1_huge || whole_rounded[32] || (s1_sign && whole_rounded != '0);
    end else if (s1_sign) begin
      to_int_invalid = s1_nan || s1_huge || whole_rounded > 33'h0_8000_0000;
    end else begin
      to_int_invalid = s1_nan || s1_huge || whole_rounded[32:31] != '0;
    end
    if (to_int_invalid) begin
      if (s1_unsigned) begin
        to_int_value = (s1_nan || !s1_sign) ? 32'hFFFF_FFFF : 32'h0000_0000;
      end else begin
        to_int_value = (s1_nan || !s1_sign) ? 32'h7FFF_FFFF : 32'h8000_0000;
      end
    end else begin
      to_int_value = s1_sign ? -whole_rounded[31:0] : whole_rounded[31:0];
    end

    float_rounded = {s1_float_exp, s1_normalized[30:8]} +
        31'(round_up(s1_rm, s1_sign, s1_normalized[8], s1_normalized[7], s1_normalized[6:0] != '0));

    case (s1_finish)
      FINISH_TO_INT: begin
        value = to_int_value;
        if (to_int_invalid) begin
          value_flags = FLAG_NV;
        end else begin
          value_flags = (s1_guard || s1_sticky) ? FLAG_NX : 5'd0;
        end
      end
      FINISH_TO_FLOAT: begin
        value = s1_float_zero ? '0 : {s1_sign, float_rounded[30:0]};
        value_flags = (s1_normalized[7:0] != '0) ? FLAG_NX : 5'd0;
      end
      default: begin
        value = s1_simple_value;
        value_flags = s1_simple_flags;
      end
    endcase
  end

  always_ff @(posedge stage_clk[1]) begin
    result <= value;
    flags  <= value_flags;
  end

endmodule
