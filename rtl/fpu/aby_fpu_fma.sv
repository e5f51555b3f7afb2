// Fused multiply-add datapath of one FP lane, binary32 with subnormals.
// Stage 1 unpacks and normalizes the multiplicands, stage 2 multiplies and
// aligns the addend in a 77-bit window, stage 3 adds or subtracts, and stage 4
// normalizes, rounds and packs into the lane's output register. FADD, FSUB and
// FMUL reuse the same path with a unit multiplicand or a zero addend that
// carries the product's sign.
module aby_fpu_fma
  import aby_pkg::*;
  import aby_fpu_pkg::*;
(
    input  logic    [2:0] stage_clk,
    input  fpu_op_e       op,
    input  logic    [2:0] rm,
    input  word_t         a,
    input  word_t         b,
    input  word_t         c,
    output word_t         result,
    output logic    [4:0] flags
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned WINDOW_W = 77;
  localparam int unsigned ADDEND_LSB = 52;
  localparam int unsigned EXP_W = 11;
  localparam int unsigned SHIFT_MAX = 127;
  localparam word_t ONE = 32'h3F80_0000;
  localparam word_t CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [4:0] FLAG_NV = 5'b10000;
  localparam logic [4:0] FLAG_OF = 5'b00100;
  localparam logic [4:0] FLAG_UF = 5'b00010;
  localparam logic [4:0] FLAG_NX = 5'b00001;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Two-level count over bytes, so the priority chain is ten groups long
  // rather than one bit per stage
  function automatic logic [6:0] lead_zeros_window(logic [WINDOW_W-1:0] value);
    localparam int unsigned GROUPS = (WINDOW_W + 7) / 8;
    logic [GROUPS*8-1:0] padded;
    logic [6:0] count;
    logic found;
    padded = {value, {(GROUPS * 8 - WINDOW_W) {1'b1}}};
    count  = 7'(WINDOW_W);
    found  = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      logic [7:0] bits;
      logic [2:0] inner;
      bits  = padded[(GROUPS-group)*8-1-:8];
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

  // Operand mapping
  logic  negate_product;
  logic  negate_addend;
  word_t x;
  word_t y;
  word_t z;

  always_comb begin
    negate_product = op inside {FPU_FNMSUB, FPU_FNMADD};
    negate_addend = op inside {FPU_FSUB, FPU_FMSUB, FPU_FNMADD};
    x = {a[31] ^ negate_product, a[30:0]};
    y = b;
    z = {c[31] ^ negate_addend, c[30:0]};
    case (op)
      FPU_FADD, FPU_FSUB: begin
        y = ONE;
        z = {b[31] ^ negate_addend, b[30:0]};
      end
      FPU_FMUL: z = {x[31] ^ b[31], 31'd0};
      default:  ;
    endcase
  end

  // Stage 1: classify and normalize
  fp_unpacked_t x_op;
  fp_unpacked_t y_op;
  // A zero addend goes through the adder like any other, so its zero flag is not read
  // verilator lint_off UNUSEDSIGNAL
  fp_unpacked_t z_op;
  // verilator lint_on UNUSEDSIGNAL
  logic [FP_LEAD_W-1:0] x_shift;
  logic [FP_LEAD_W-1:0] y_shift;
  logic product_sign;
  logic special;
  word_t special_value;
  logic special_invalid;

  always_comb begin
    x_op = fp_unpack(x);
    y_op = fp_unpack(y);
    z_op = fp_unpack(z);
    x_shift = fp_lead_zeros(x_op.sig);
    y_shift = fp_lead_zeros(y_op.sig);
    product_sign = x_op.sign ^ y_op.sign;
  end

  // An infinite times zero product raises NV even when the addend is a quiet
  // NaN, but not when a multiplicand is a NaN, as RISC-V SoftFloat does
  always_comb begin
    logic nan_in;
    logic product_inf;
    logic invalid_product;
    logic invalid_sum;
    nan_in = x_op.nan || y_op.nan || z_op.nan;
    product_inf = (x_op.infinity || y_op.infinity) && !x_op.nan && !y_op.nan;
    invalid_product = !x_op.nan && !y_op.nan && ((x_op.infinity && y_op.zero) || (x_op.zero && y_op.infinity));
    invalid_sum = product_inf && !invalid_product && z_op.infinity && (product_sign != z_op.sign);
    special_invalid = x_op.snan || y_op.snan || z_op.snan || invalid_product || invalid_sum;
    special = nan_in || special_invalid || product_inf || z_op.infinity;
    if (nan_in || special_invalid) begin
      special_value = CANONICAL_NAN;
    end else if (product_inf) begin
      special_value = {product_sign, 8'hFF, 23'd0};
    end else begin
      special_value = {z_op.sign, 8'hFF, 23'd0};
    end
  end

  logic [SIG_W-1:0] s1_x_sig;
  logic [SIG_W-1:0] s1_y_sig;
  exp_t s1_x_exp;
  exp_t s1_y_exp;
  logic [SIG_W-1:0] s1_z_sig;
  logic [7:0] s1_z_exp;
  logic s1_z_sign;
  logic s1_product_sign;
  logic s1_product_zero;
  logic s1_special;
  word_t s1_special_value;
  logic s1_special_invalid;
  logic [2:0] s1_rm;

  always_ff @(posedge stage_clk[0]) begin
    s1_x_sig <= x_op.sig << x_shift;
    s1_y_sig <= y_op.sig << y_shift;
    s1_x_exp <= exp_t'(x_op.exp) - exp_t'(x_shift);
    s1_y_exp <= exp_t'(y_op.exp) - exp_t'(y_shift);
    s1_z_sig <= z_op.sig;
    s1_z_exp <= z_op.exp;
    s1_z_sign <= z_op.sign;
    s1_product_sign <= product_sign;
    s1_product_zero <= x_op.zero || y_op.zero;
    s1_special <= special;
    s1_special_value <= special_value;
    s1_special_invalid <= special_invalid;
    s1_rm <= rm;
  end

  // Stage 2: multiply and align the addend
  exp_t shift_raw;
  logic clamp;
  logic [6:0] addend_shift;
  logic [WINDOW_W-2+SHIFT_MAX:0] addend_wide;

  always_comb begin
    shift_raw = s1_x_exp + s1_y_exp - exp_t'(s1_z_exp) - exp_t'(100);
    clamp = s1_product_zero || shift_raw <= 0;
    if (clamp) begin
      addend_shift = '0;
    end else if (shift_raw > exp_t'(SHIFT_MAX)) begin
      addend_shift = 7'(SHIFT_MAX);
    end else begin
      addend_shift = 7'(shift_raw);
    end
    addend_wide = {s1_z_sig, (WINDOW_W - 1 - SIG_W + SHIFT_MAX)'(0)} >> addend_shift;
  end

  logic [PROD_W-1:0] s2_product;
  logic [WINDOW_W-2:0] s2_addend;
  logic s2_sticky;
  exp_t s2_top_exp;
  logic s2_product_sign;
  logic s2_z_sign;
  logic s2_special;
  word_t s2_special_value;
  logic s2_special_invalid;
  logic [2:0] s2_rm;

  always_ff @(posedge stage_clk[1]) begin
    s2_product <= s1_x_sig * s1_y_sig;
    s2_addend <= addend_wide[WINDOW_W-2+SHIFT_MAX:SHIFT_MAX];
    s2_sticky <= addend_wide[SHIFT_MAX-1:0] != '0;
    s2_top_exp <= clamp ? exp_t'(s1_z_exp) + exp_t'(1) : s1_x_exp + s1_y_exp - exp_t'(99);
    s2_product_sign <= s1_product_sign;
    s2_z_sign <= s1_z_sign;
    s2_special <= s1_special;
    s2_special_value <= s1_special_value;
    s2_special_invalid <= s1_special_invalid;
    s2_rm <= s1_rm;
  end

  // Stage 3: add or subtract magnitudes. Shifted-out addend bits only occur
  // when the product dominates, so a subtraction then borrows one from the
  // window and the sum stays positive.
  logic [WINDOW_W-1:0] product_window;
  logic [WINDOW_W-1:0] addend_window;
  logic [WINDOW_W:0] difference;
  logic effective_sub;
  logic [WINDOW_W-1:0] magnitude;
  logic sum_sign;

  always_comb begin
    product_window = WINDOW_W'({s2_product, 2'b00});
    addend_window = WINDOW_W'(s2_addend);
    effective_sub = s2_product_sign != s2_z_sign;
    difference = {1'b0, product_window} - {1'b0, addend_window} - (WINDOW_W + 1)'(s2_sticky);
    if (!effective_sub) begin
      magnitude = product_window + addend_window;
      sum_sign  = s2_product_sign;
    end else if (difference[WINDOW_W]) begin
      magnitude = addend_window - product_window;
      sum_sign  = s2_z_sign;
    end else begin
      magnitude = difference[WINDOW_W-1:0];
      sum_sign  = s2_product_sign;
    end
  end

  logic [WINDOW_W-1:0] s3_magnitude;
  logic s3_sticky;
  logic s3_sign;
  logic s3_zero_sign;
  exp_t s3_top_exp;
  logic s3_special;
  word_t s3_special_value;
  logic s3_special_invalid;
  logic [2:0] s3_rm;

  always_ff @(posedge stage_clk[2]) begin
    s3_magnitude <= magnitude;
    s3_sticky <= s2_sticky;
    s3_sign <= sum_sign;
    s3_zero_sign <= effective_sub ? (s2_rm == RM_RDN) : s2_product_sign;
    s3_top_exp <= s2_top_exp;
    s3_special <= s2_special;
    s3_special_value <= s2_special_value;
    s3_special_invalid <= s2_special_invalid;
    s3_rm <= s2_rm;
  end

  // Stage 4: normalize, round and pack. The shift stops at exponent 1, which
  // leaves a subnormal result in place.
  logic [6:0] lead;
  exp_t normal_limit;
  logic subnormal;
  logic [6:0] norm_shift;
  logic [WINDOW_W-1:0] normalized;
  exp_t biased_exp;
  logic guard;
  logic sticky;
  logic increment;
  logic [30:0] rounded;
  logic overflow;
  logic lower_sticky;
  logic lower_increment;
  logic tiny;
  logic inexact;
  word_t value;
  logic [4:0] value_flags;

  always_comb begin
    lead = lead_zeros_window(s3_magnitude);
    normal_limit = s3_top_exp - exp_t'(1);
    subnormal = exp_t'(lead) > normal_limit;
    norm_shift = subnormal ? 7'(normal_limit) : lead;
    normalized = s3_magnitude << norm_shift;
    biased_exp = subnormal ? exp_t'(0) : s3_top_exp - exp_t'(lead);

    guard = normalized[ADDEND_LSB];
    sticky = normalized[ADDEND_LSB-1:0] != '0 || s3_sticky;
    inexact = guard || sticky;
    increment = round_up(s3_rm, s3_sign, normalized[ADDEND_LSB+1], guard, sticky);
    rounded = {biased_exp[7:0], normalized[WINDOW_W-2:ADDEND_LSB+1]} + 31'(increment);
    overflow = biased_exp >= exp_t'(255) || rounded[30:23] == 8'hFF;

    // Tininess is judged after rounding, as if the exponent were unbounded
    lower_sticky = normalized[ADDEND_LSB-2:0] != '0 || s3_sticky;
    lower_increment =
        round_up(s3_rm, s3_sign, normalized[ADDEND_LSB], normalized[ADDEND_LSB-1], lower_sticky);
    tiny = subnormal && !(normalized[WINDOW_W-2:ADDEND_LSB] == '1 && lower_increment);

    if (s3_special) begin
      value = s3_special_value;
      value_flags = s3_special_invalid ? FLAG_NV : 5'd0;
    end else if (s3_magnitude == '0 && !s3_sticky) begin
      value = {s3_zero_sign, 31'd0};
      value_flags = 5'd0;
    end else if (overflow) begin
      if (s3_rm == RM_RTZ || (s3_rm == RM_RDN && !s3_sign) || (s3_rm == RM_RUP && s3_sign)) begin
        value = {s3_sign, 31'h7F7F_FFFF};
      end else begin
        value = {s3_sign, 8'hFF, 23'd0};
      end
      value_flags = FLAG_OF | FLAG_NX;
    end else begin
      value = {s3_sign, rounded[30:0]};
      value_flags = (tiny && inexact ? FLAG_UF : 5'd0) | (inexact ? FLAG_NX : 5'd0);
    end
  end

  assign result = value;
  assign flags  = value_flags;

endmodule
