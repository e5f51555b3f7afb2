// Rounding and packing of a binary32 result. The significand holds the 23
// fraction bits and the round bit, already shifted into the subnormal range
// when the exponent is zero.
module aby_div_round
  import aby_pkg::*;
(
    input  logic               sign,
    input  logic        [ 2:0] rm,
    input  logic signed [10:0] exponent,
    input  logic        [23:0] significand,
    input  logic               sticky,
    input  logic               tiny,
    output logic        [31:0] result,
    output logic        [ 4:0] flags
);

  localparam logic signed [10:0] EXP_MAX = 11'sd255;
  localparam logic [30:0] LARGEST = 31'h7f7f_ffff;
  localparam logic [30:0] INFINITY = 31'h7f80_0000;

  logic        round_bit;
  logic        inexact;
  logic        increment;
  logic [30:0] packed_value;
  logic [30:0] rounded;
  logic        overflow;
  logic        to_infinity;

  assign round_bit = significand[0];
  assign inexact   = round_bit || sticky;

  // Increment per rounding mode
  always_comb begin
    case (rm)
      RM_RTZ:  increment = 1'b0;
      RM_RDN:  increment = sign && inexact;
      RM_RUP:  increment = !sign && inexact;
      RM_RMM:  increment = round_bit;
      default: increment = round_bit && (sticky || significand[1]);
    endcase
  end

  // A carry out of the fraction moves into the exponent field
  assign packed_value = {exponent[7:0], significand[23:1]};
  assign rounded = packed_value + 31'(increment);
  assign overflow = (exponent >= EXP_MAX) || (rounded[30:23] == '1);

  always_comb begin
    case (rm)
      RM_RTZ:  to_infinity = 1'b0;
      RM_RDN:  to_infinity = sign;
      RM_RUP:  to_infinity = !sign;
      default: to_infinity = 1'b1;
    endcase
  end

  // Result and flags (NV, DZ, OF, UF, NX)
  always_comb begin
    if (overflow) begin
      result = {sign, to_infinity ? INFINITY : LARGEST};
      flags  = 5'b00101;
    end else begin
      result = {sign, rounded};
      flags  = {2'b00, 1'b0, tiny && inexact, inexact};
    end
  end

endmodule
