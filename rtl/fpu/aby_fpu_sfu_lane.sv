// One SFU lane: reciprocal, reciprocal square root, log2 and exp2 by table
// lookup and quadratic interpolation over 128 segments of the reduced
// argument. log2 is computed as e + t * g(t) with g(t) = log2(1 + t) / t and
// t = x / 2^e - 1 kept in [-0.25, 0.5), so results near x = 1 keep their
// relative precision. The lane is fully pipelined, SFU_DEPTH stages deep.
module aby_fpu_sfu_lane
  import aby_pkg::*;
  import aby_fpu_pkg::*;
#(
    parameter int unsigned DEPTH = 7
) (
    input  logic  [DEPTH-1:0] stage_clk,
    input  logic  [      1:0] func,
    input  word_t             x,
    output word_t             result,
    output logic  [      4:0] flags
);

  localparam logic [1:0] FUNC_RCP = 2'd0;
  localparam logic [1:0] FUNC_RSQRT = 2'd1;
  localparam logic [1:0] FUNC_LOG2 = 2'd2;
  localparam logic [1:0] FUNC_EXP2 = 2'd3;
  localparam word_t CANONICAL_NAN = 32'h7FC0_0000;
  localparam word_t POS_INF = 32'h7F80_0000;
  localparam word_t NEG_INF = 32'hFF80_0000;
  localparam word_t ONE = 32'h3F80_0000;
  localparam logic [4:0] FLAG_NV = 5'b10000;
  localparam logic [4:0] FLAG_DZ = 5'b01000;
  localparam int unsigned FIXED_W = 38;
  localparam int unsigned LOG_FRAC = 54;

  typedef logic signed [9:0] exp_t;

  // Two-level count over bytes to keep the priority chain short
  function automatic logic [6:0] lead_zeros_64(logic [63:0] value);
    logic [6:0] count;
    logic found;
    count = 7'd64;
    found = 1'b0;
    for (int group = 0; group < 8; group++) begin
      logic [7:0] bits;
      logic [2:0] inner;
      bits  = value[63-group*8-:8];
      inner = 3'd0;
      for (int i = 0; i < 8; i++) begin
        if (bits[i]) begin
          inner = 3'(7 - i);
        end
      end
      if (!found && bits != '0) begin
        count = 7'(group * 8) + 7'(inner);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // Stage 1: classify, normalize, exp2 argument to fixed point
  fp_unpacked_t x_op;
  logic [FP_LEAD_W-1:0] x_shift;
  exp_t x_exp;
  logic [FIXED_W-1:0] fixed_magnitude;
  logic special;
  word_t special_value;
  logic [4:0] special_flags;

  always_comb begin
    x_op = fp_unpack(x);
    x_shift = fp_lead_zeros(x_op.sig);
    x_exp = exp_t'(x_op.exp) - exp_t'(127) - exp_t'(x_shift);

    // x in units of 2^-30, only needed below 256 in magnitude
    if (x_op.exp >= 8'd120) begin
      fixed_magnitude = FIXED_W'(x_op.sig) << (x_op.exp - 8'd120);
    end else begin
      fixed_magnitude = FIXED_W'(x_op.sig) >> (8'd120 - x_op.exp);
    end
  end

  always_comb begin
    special = 1'b1;
    special_value = CANONICAL_NAN;
    special_flags = '0;
    if (x_op.nan) begin
      special_flags = x_op.snan ? FLAG_NV : 5'd0;
    end else begin
      case (func)
        FUNC_RCP: begin
          special = x_op.zero || x_op.infinity;
          special_value = {x_op.sign, x_op.zero ? 8'hFF : 8'h00, 23'd0};
          special_flags = x_op.zero ? FLAG_DZ : 5'd0;
        end
        FUNC_RSQRT: begin
          special = x_op.zero || x_op.sign || x_op.infinity;
          if (x_op.zero) begin
            special_value = {x_op.sign, 8'hFF, 23'd0};
            special_flags = FLAG_DZ;
          end else if (x_op.sign) begin
            special_flags = FLAG_NV;
          end else begin
            special_value = '0;
          end
        end
        FUNC_LOG2: begin
          special = x_op.zero || x_op.sign || x_op.infinity;
          if (x_op.zero) begin
            special_value = NEG_INF;
            special_flags = FLAG_DZ;
          end else if (x_op.sign) begin
            special_flags = FLAG_NV;
          end else begin
            special_value = POS_INF;
          end
        end
        default: begin
          special = x_op.zero || x_op.exp >= (x_op.sign ? 8'd135 : 8'd134);
          if (x_op.zero) begin
            special_value = ONE;
          end else begin
            special_value = x_op.sign ? 32'd0 : POS_INF;
          end
        end
      endcase
    end
  end

  logic [1:0] s1_func;
  logic s1_sign;
  logic [22:0] s1_fraction;
  exp_t s1_exp;
  logic [FIXED_W-1:0] s1_fixed;
  logic s1_special;
  word_t s1_special_value;
  logic [4:0] s1_special_flags;

  always_ff @(posedge stage_clk[0]) begin
    s1_func <= func;
    s1_sign <= x_op.sign;
    s1_fraction <= 23'(x_op.sig << x_shift);
    s1_exp <= x_exp;
    s1_fixed <= fixed_magnitude;
    s1_special <= special;
    s1_special_value <= special_value;
    s1_special_flags <= special_flags;
  end

  // Stage 2: segment, offset and coefficients
  logic signed [FIXED_W:0] fixed;
  logic [7:0] index;
  logic [22:0] offset;
  exp_t result_exp;
  logic exact;
  logic signed [24:0] log_t;
  exp_t log_exp;
  logic signed [33:0] c0;
  logic signed [26:0] c1;
  logic signed [18:0] c2;

  always_comb begin
    exp_t half_exp;
    fixed = s1_sign ? -$signed({1'b0, s1_fixed}) : $signed({1'b0, s1_fixed});
    half_exp = s1_exp >>> 1;
    index = {1'b0, s1_fraction[22:16]};
    offset = {s1_fraction[15:0], 7'd0};
    exact = s1_fraction == '0;
    result_exp = exp_t'(126) - s1_exp;
    case (s1_func)
      FUNC_RCP: begin
        if (exact) begin
          result_exp = exp_t'(127) - s1_exp;
        end
      end
      FUNC_RSQRT: begin
        index[7] = s1_exp[0];
        exact = s1_fraction == '0 && !s1_exp[0];
        result_exp = (exact ? exp_t'(127) : exp_t'(126)) - half_exp;
      end
      FUNC_EXP2: begin
        index = {1'b0, fixed[29:23]};
        offset = fixed[22:0];
        exact = 1'b0;
        result_exp = exp_t'($signed(fixed[FIXED_W:30])) + exp_t'(127);
      end
      default: exact = 1'b0;
    endcase
    log_t   = s1_fraction[22] ? 25'(s1_fraction) - 25'sh80_0000 : 25'({s1_fraction, 1'b0});
    log_exp = s1_exp + exp_t'(s1_fraction[22]);
  end

  aby_fpu_sfu_rom u_rom (
      .func (s1_func),
      .index(index),
      .c0   (c0),
      .c1   (c1),
      .c2   (c2)
  );

  logic [1:0] s2_func;
  logic s2_sign;
  logic [22:0] s2_offset;
  logic s2_exact;
  exp_t s2_result_exp;
  logic signed [24:0] s2_log_t;
  exp_t s2_log_exp;
  logic signed [33:0] s2_c0;
  logic signed [26:0] s2_c1;
  logic signed [18:0] s2_c2;
  logic s2_special;
  word_t s2_special_value;
  logic [4:0] s2_special_flags;

  always_ff @(posedge stage_clk[1]) begin
    s2_func <= s1_func;
    s2_sign <= s1_sign;
    s2_offset <= offset;
    s2_exact <= exact;
    s2_result_exp <= result_exp;
    s2_log_t <= log_t;
    s2_log_exp <= log_exp;
    s2_c0 <= c0;
    s2_c1 <= c1;
    s2_c2 <= c2;
    s2_special <= s1_special;
    s2_special_value <= s1_special_value;
    s2_special_flags <= s1_special_flags;
  end

  // Stage 3: first Horner step. c1 is added inside the multiplier so the
  // partial products and the addend share one carry-propagate adder.
  logic signed [48:0] slope_sum;

  assign slope_sum = (49'(s2_c1) <<< 22) + s2_c2 * $signed({1'b0, s2_offset});

  logic [1:0] s3_func;
  logic s3_sign;
  logic [22:0] s3_offset;
  logic s3_exact;
  exp_t s3_result_exp;
  logic signed [24:0] s3_log_t;
  exp_t s3_log_exp;
  logic signed [33:0] s3_c0;
  logic signed [26:0] s3_slope;
  logic s3_special;
  word_t s3_special_value;
  logic [4:0] s3_special_flags;

  always_ff @(posedge stage_clk[2]) begin
    s3_func <= s2_func;
    s3_sign <= s2_sign;
    s3_offset <= s2_offset;
    s3_exact <= s2_exact;
    s3_result_exp <= s2_result_exp;
    s3_log_t <= s2_log_t;
    s3_log_exp <= s2_log_exp;
    s3_c0 <= s2_c0;
    s3_slope <= 27'(slope_sum >>> 22);
    s3_special <= s2_special;
    s3_special_value <= s2_special_value;
    s3_special_flags <= s2_special_flags;
  end

  // Stage 4: second Horner step, c0 folded in the same way
  logic signed [57:0] value_sum;

  assign value_sum = (58'(s3_c0) <<< 24) + s3_slope * $signed({1'b0, s3_offset});

  logic [1:0] s4_func;
  logic s4_sign;
  logic s4_exact;
  exp_t s4_result_exp;
  logic signed [24:0] s4_log_t;
  exp_t s4_log_exp;
  logic signed [33:0] s4_value;
  logic s4_special;
  word_t s4_special_value;
  logic [4:0] s4_special_flags;

  always_ff @(posedge stage_clk[3]) begin
    s4_func <= s3_func;
    s4_sign <= s3_sign;
    s4_exact <= s3_exact;
    s4_result_exp <= s3_result_exp;
    s4_log_t <= s3_log_t;
    s4_log_exp <= s3_log_exp;
    s4_value <= 34'(value_sum >>> 24);
    s4_special <= s3_special;
    s4_special_value <= s3_special_value;
    s4_special_flags <= s3_special_flags;
  end

  // Stage 5: clamp into the function's range, log2 product t * g(t). We
  // multiply the unclamped value and patch the clamped cases afterwards, which
  // keeps the range compare off the multiplier path. Only log2 uses the
  // product, so the log2 bounds serve every function here.
  localparam logic signed [33:0] UNIT_LOW = 34'sh0_4000_0000;
  localparam logic signed [33:0] UNIT_HIGH = 34'sh0_7FFF_FFFF;

  logic [30:5] clamped;
  logic signed [56:0] raw_product;
  logic signed [56:0] log_product;

  assign raw_product = s4_log_t * $signed({1'b0, s4_value[30:0]});

  always_comb begin
    if (s4_value < UNIT_LOW) begin
      log_product = 57'(s4_log_t) <<< 30;
    end else if (s4_value > UNIT_HIGH) begin
      log_product = (57'(s4_log_t) <<< 31) - 57'(s4_log_t);
    end else begin
      log_product = raw_product;
    end
  end

  always_comb begin
    logic signed [33:0] low;
    logic signed [33:0] high;
    if (s4_func inside {FUNC_LOG2, FUNC_EXP2}) begin
      low  = UNIT_LOW;
      high = UNIT_HIGH;
    end else begin
      low  = 34'sh0_2000_0000;
      high = 34'sh0_3FFF_FFFF;
    end
    if (s4_value < low) begin
      clamped = low[30:5];
    end else if (s4_value > high) begin
      clamped = high[30:5];
    end else begin
      clamped = s4_value[30:5];
    end
  end

  logic [1:0] s5_func;
  logic s5_sign;
  logic [24:0] s5_significand;
  logic s5_round;
  exp_t s5_result_exp;
  logic signed [56:0] s5_log_product;
  exp_t s5_log_exp;
  logic s5_log_negative;
  logic s5_special;
  word_t s5_special_value;
  logic [4:0] s5_special_flags;

  always_ff @(posedge stage_clk[4]) begin
    s5_func <= s4_func;
    s5_sign <= s4_sign;
    if (s4_exact) begin
      s5_significand <= 25'h80_0000;
      s5_round <= 1'b0;
    end else if (s4_func == FUNC_EXP2) begin
      s5_significand <= 25'(clamped[30:7]);
      s5_round <= clamped[6];
    end else begin
      s5_significand <= 25'(clamped[29:6]);
      s5_round <= clamped[5];
    end
    s5_result_exp <= s4_result_exp;
    s5_log_product <= log_product;
    s5_log_exp <= s4_log_exp;
    s5_log_negative <= s4_log_exp < 0 || (s4_log_exp == 0 && s4_log_t < 0);
    s5_special <= s4_special;
    s5_special_value <= s4_special_value;
    s5_special_flags <= s4_special_flags;
  end

  // Stage 6: round the significand, log2 magnitude e + t * g(t)
  logic [24:0] significand_rounded;
  logic [63:0] log_magnitude;

  always_comb begin
    logic [63:0] whole;
    logic [63:0] product;
    significand_rounded = s5_significand + 25'(s5_round);
    product = 64'(s5_log_product);
    if (s5_log_negative) begin
      whole = 64'(-s5_log_exp) << LOG_FRAC;
      log_magnitude = whole - product;
    end else begin
      whole = 64'(s5_log_exp) << LOG_FRAC;
      log_magnitude = whole + product;
    end
  end

  logic [1:0] s6_func;
  logic s6_sign;
  logic [24:0] s6_significand;
  exp_t s6_result_exp;
  logic [63:0] s6_log_magnitude;
  logic s6_log_negative;
  logic s6_special;
  word_t s6_special_value;
  logic [4:0] s6_special_flags;

  always_ff @(posedge stage_clk[5]) begin
    s6_func <= s5_func;
    s6_sign <= s5_sign;
    s6_significand <= significand_rounded;
    s6_result_exp <= s5_result_exp;
    s6_log_magnitude <= log_magnitude;
    s6_log_negative <= s5_log_negative;
    s6_special <= s5_special;
    s6_special_value <= s5_special_value;
    s6_special_flags <= s5_special_flags;
  end

  // Stage 7: pack. Results below the normal range are shifted right and
  // truncated, which stays within the allowed error there.
  logic [6:0] log_lead;
  logic [23:0] log_top;
  logic [30:0] log_packed;
  logic [23:0] significand;
  exp_t biased;
  logic [22:0] denormal;
  word_t packed_value;
  word_t value;

  always_comb begin
    log_lead = lead_zeros_64(s6_log_magnitude);
    log_top = 24'((s6_log_magnitude << log_lead[5:0]) >> 39);
    log_packed = {8'd136 - 8'(log_lead), log_top[23:1]} + 31'(log_top[0]);

    if (s6_significand[24]) begin
      significand = 24'h80_0000;
      biased = s6_result_exp + exp_t'(1);
    end else begin
      significand = s6_significand[23:0];
      biased = s6_result_exp;
    end
    denormal = (biased < exp_t'(-23)) ? 23'd0 : 23'(significand >> (exp_t'(1) - biased));
    if (biased >= exp_t'(255)) begin
      packed_value = {s6_sign, 8'hFF, 23'd0};
    end else if (biased >= exp_t'(1)) begin
      packed_value = {s6_sign, biased[7:0], significand[22:0]};
    end else begin
      packed_value = {s6_sign, 8'd0, denormal};
    end

    if (s6_special) begin
      value = s6_special_value;
    end else if (s6_func == FUNC_LOG2) begin
      value = (s6_log_magnitude == '0) ? 32'd0 : {s6_log_negative, log_packed};
    end else if (s6_func == FUNC_EXP2) begin
      value = {1'b0, packed_value[30:0]};
    end else begin
      value = packed_value;
    end
  end

  always_ff @(posedge stage_clk[6]) begin
    result <= value;
    flags  <= s6_special ? s6_special_flags : 5'd0;
  end

endmodule
