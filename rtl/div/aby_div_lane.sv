// One divider lane: radix-2 restoring recurrence shared by integer division,
// FP division and FP square root. The prepare step turns the operands into a
// partial remainder, a divisor and a bit stream, each step retires one quotient
// bit (one root bit for square root, taking two radicand bits), and the finish
// step fixes the integer signs or denormalizes the FP significand for rounding.
module aby_div_lane
  import aby_pkg::*;
(
    input  logic           clk,
    input  logic           prepare,
    input  logic           step,
    input  logic           finish,
    input  div_op_e        op,
    input  logic    [ 2:0] rm,
    input  logic    [31:0] a,
    input  logic    [31:0] b,
    output logic    [31:0] result,
    output logic    [ 4:0] flags
);

  localparam int unsigned REM_W = 34;
  localparam int unsigned STREAM_W = 64;
  localparam int unsigned SIG_W = 24;
  localparam int unsigned ROUND_SIG_W = 25;
  localparam int unsigned EXP_W = 11;
  localparam logic signed [EXP_W-1:0] BIAS = 11'sd127;
  localparam logic [31:0] CANONICAL_NAN = 32'h7fc0_0000;
  localparam logic [31:0] INFINITY = 32'h7f80_0000;
  localparam int unsigned FLAG_NV = 4;
  localparam int unsigned FLAG_DZ = 3;

  // Operand classes
  typedef struct packed {
    logic                    sign;
    logic                    zero;
    logic                    infinity;
    logic                    nan;
    logic                    snan;
    logic signed [EXP_W-1:0] exponent;
    logic [SIG_W-1:0]        significand;
  } unpacked_t;

  function automatic unpacked_t unpack(logic [31:0] value);
    unpacked_t u;
    logic [7:0] exponent;
    logic [22:0] fraction;
    logic [SIG_W-1:0] significand;
    int unsigned leading;
    exponent = value[30:23];
    fraction = value[22:0];
    significand = {exponent != '0, fraction};
    leading = 0;
    for (int i = 0; i < SIG_W; i++) begin
      if (significand[i]) begin
        leading = SIG_W - 1 - i;
      end
    end
    u.sign = value[31];
    u.zero = (exponent == '0) && (fraction == '0);
    u.infinity = (exponent == '1) && (fraction == '0);
    u.nan = (exponent == '1) && (fraction != '0);
    u.snan = u.nan && !fraction[22];
    u.significand = significand << leading;
    u.exponent = EXP_W'(signed'({1'b0, (exponent == '0) ? 8'd1 : exponent})) - EXP_W'(leading);
    return u;
  endfunction

  // Prepare
  unpacked_t        x;
  unpacked_t        y;
  logic             is_int;
  logic             is_sqrt;
  logic             int_signed;
  logic             a_negative;
  logic             b_negative;
  logic      [31:0] a_magnitude;
  logic      [31:0] b_magnitude;

  assign x = unpack(a);
  assign y = unpack(b);
  assign is_int = op inside {DIV_DIV, DIV_DIVU, DIV_REM, DIV_REMU};
  assign is_sqrt = (op == DIV_FSQRT);
  assign int_signed = op inside {DIV_DIV, DIV_REM};
  assign a_negative = int_signed && a[31];
  assign b_negative = int_signed && b[31];
  assign a_magnitude = a_negative ? -a : a;
  assign b_magnitude = b_negative ? -b : b;

  logic        [  SIG_W:0] dividend_significand;
  logic signed [EXP_W-1:0] quotient_exponent;
  logic signed [EXP_W-1:0] root_exponent;
  logic signed [EXP_W-1:0] unbiased;
  logic signed [EXP_W-1:0] even_exponent;
  logic        [     49:0] radicand;

  always_comb begin
    quotient_exponent = x.exponent - y.exponent + BIAS;
    dividend_significand = {1'b0, x.significand};
    if (x.significand < y.significand) begin
      dividend_significand = {x.significand, 1'b0};
      quotient_exponent = quotient_exponent - 11'sd1;
    end
  end

  assign unbiased = x.exponent - BIAS;
  assign even_exponent = {unbiased[EXP_W-1:1], 1'b0};
  assign root_exponent = (even_exponent >>> 1) + BIAS;
  assign radicand = unbiased[0] ? {x.significand, 26'd0} : {1'b0, x.significand, 25'd0};

  // Special results known before the recurrence
  logic        special;
  logic [31:0] special_result;
  logic [ 4:0] special_flags;
  logic        sign;

  assign sign = is_sqrt ? 1'b0 : x.sign ^ y.sign;

  always_comb begin
    special = 1'b0;
    special_result = '0;
    special_flags = '0;
    if (is_sqrt) begin
      special = 1'b1;
      if (x.nan) begin
        special_result = CANONICAL_NAN;
        special_flags[FLAG_NV] = x.snan;
      end else if (x.zero) begin
        special_result = a;
      end else if (x.sign) begin
        special_result = CANONICAL_NAN;
        special_flags[FLAG_NV] = 1'b1;
      end else if (x.infinity) begin
        special_result = INFINITY;
      end else begin
        special = 1'b0;
      end
    end else begin
      special = 1'b1;
      if (x.nan || y.nan) begin
        special_result = CANONICAL_NAN;
        special_flags[FLAG_NV] = x.snan || y.snan;
      end else if ((x.infinity && y.infinity) || (x.zero && y.zero)) begin
        special_result = CANONICAL_NAN;
        special_flags[FLAG_NV] = 1'b1;
      end else if (x.infinity) begin
        special_result = {sign, INFINITY[30:0]};
      end else if (y.zero) begin
        special_result = {sign, INFINITY[30:0]};
        special_flags[FLAG_DZ] = 1'b1;
      end else if (x.zero || y.infinity) begin
        special_result = {sign, 31'd0};
      end else begin
        special = 1'b0;
      end
    end
  end

  // Recurrence state
  logic        [   REM_W-1:0] partial;
  logic        [        31:0] quotient;
  logic        [STREAM_W-1:0] stream;
  logic        [   REM_W-1:0] divisor;
  logic                       held_int;
  logic                       held_sqrt;
  logic                       held_rem;
  logic                       held_sign;
  logic                       held_special;
  logic        [        31:0] held_special_result;
  logic        [         4:0] held_special_flags;
  logic signed [   EXP_W-1:0] held_exponent;
  logic        [         2:0] held_rm;
  logic                       negate_quotient;
  logic                       negate_remainder;
  logic                       divide_by_zero;
  logic        [        31:0] dividend;

  // One recurrence step
  logic        [   REM_W-1:0] shifted;
  logic        [   REM_W-1:0] trial;
  logic        [     REM_W:0] difference;
  logic                       digit;

  always_comb begin
    if (held_sqrt) begin
      shifted = {partial[REM_W-3:0], stream[STREAM_W-1-:2]};
      trial   = {quotient, 2'b01};
    end else begin
      shifted = {partial[REM_W-2:0], stream[STREAM_W-1]};
      trial   = divisor;
    end
  end

  assign difference = {1'b0, shifted} - {1'b0, trial};
  assign digit = !difference[REM_W];

  always_ff @(posedge clk) begin
    if (prepare) begin
      held_int <= is_int;
      held_sqrt <= is_sqrt;
      held_rem <= op inside {DIV_REM, DIV_REMU};
      held_sign <= sign;
      held_special <= special && !is_int;
      held_special_result <= special_result;
      held_special_flags <= special_flags;
      held_rm <= rm;
      negate_quotient <= a_negative ^ b_negative;
      negate_remainder <= a_negative;
      divide_by_zero <= (b == '0);
      dividend <= a;
      quotient <= '0;
      if (is_int) begin
        partial <= '0;
        stream <= {a_magnitude, 32'd0};
        divisor <= REM_W'(b_magnitude);
        held_exponent <= '0;
      end else if (is_sqrt) begin
        partial <= '0;
        stream <= {radicand, 14'd0};
        divisor <= '0;
        held_exponent <= root_exponent;
      end else begin
        partial <= REM_W'(dividend_significand[SIG_W:1]);
        stream <= {dividend_significand[0], 63'd0};
        divisor <= REM_W'(y.significand);
        held_exponent <= quotient_exponent;
      end
    end else if (step) begin
      partial  <= digit ? difference[REM_W-1:0] : shifted;
      quotient <= {quotient[30:0], digit};
      stream   <= held_sqrt ? (stream << 2) : (stream << 1);
    end
  end

  // Integer result
  logic [31:0] int_quotient;
  logic [31:0] int_remainder;
  logic [31:0] int_result;

  always_comb begin
    int_quotient  = negate_quotient ? -quotient : quotient;
    int_remainder = negate_remainder ? -partial[31:0] : partial[31:0];
    if (divide_by_zero) begin
      int_quotient  = '1;
      int_remainder = dividend;
    end
    int_result = held_rem ? int_remainder : int_quotient;
  end

  // Denormalize ahead of rounding
  logic [ROUND_SIG_W-1:0] significand;
  logic                   sticky;
  logic [ROUND_SIG_W-2:0] aligned;
  logic                   aligned_sticky;
  logic [            5:0] shift;
  logic                   tiny;

  assign significand = quotient[ROUND_SIG_W-1:0];
  assign sticky = (partial != '0);

  always_comb begin
    shift = '0;
    if (held_exponent < 11'sd1) begin
      shift = (held_exponent < -11'sd30) ? 6'd31 : 6'(11'sd1 - held_exponent);
    end
    aligned = (ROUND_SIG_W - 1)'(significand >> shift);
    aligned_sticky = sticky || ((significand & ~({ROUND_SIG_W{1'b1}} << shift)) != '0);
  end

  // A quotient of two 24-bit significands never lies within 2^-25 below a power
  // of two, and a root is never tiny, so no result below 2^-126 can round up to
  // it. Tininess after rounding is then the same as before rounding.
  assign tiny = (held_exponent < 11'sd1);

  // Finish registers
  logic                          out_int;
  logic                          out_special;
  logic        [           31:0] out_value;
  logic        [            4:0] out_flags;
  logic                          out_sign;
  logic        [            2:0] out_rm;
  logic        [ROUND_SIG_W-2:0] out_aligned;
  logic                          out_sticky;
  logic signed [      EXP_W-1:0] out_exponent;
  logic                          out_tiny;

  always_ff @(posedge clk) begin
    if (finish) begin
      out_int <= held_int;
      out_special <= held_special;
      out_value <= held_int ? int_result : held_special_result;
      out_flags <= held_special_flags;
      out_sign <= held_sign;
      out_rm <= held_rm;
      out_aligned <= aligned;
      out_sticky <= aligned_sticky;
      out_exponent <= (held_exponent < 11'sd1) ? '0 : held_exponent;
      out_tiny <= tiny;
    end
  end

  // Rounding
  logic [31:0] rounded;
  logic [ 4:0] rounded_flags;

  aby_div_round u_round (
      .sign       (out_sign),
      .rm         (out_rm),
      .exponent   (out_exponent),
      .significand(out_aligned),
      .sticky     (out_sticky),
      .tiny       (out_tiny),
      .result     (rounded),
      .flags      (rounded_flags)
  );

  assign result = (out_int || out_special) ? out_value : rounded;
  assign flags  = out_int ? '0 : (out_special ? out_flags : rounded_flags);

endmodule
