// Operand unpacking shared by the FMA and SFU datapaths
package aby_fpu_pkg;
  import aby_pkg::*;

  localparam int unsigned FP_SIG_W = 24;
  localparam int unsigned FP_LEAD_W = $clog2(FP_SIG_W + 1);

  // A subnormal gets exponent 1 and no hidden bit, so it has the same scale
  // as the smallest normal number
  typedef struct packed {
    logic sign;
    logic zero;
    logic infinity;
    logic nan;
    logic snan;
    logic [7:0] exp;
    logic [FP_SIG_W-1:0] sig;
  } fp_unpacked_t;

  function automatic fp_unpacked_t fp_unpack(word_t value);
    fp_unpacked_t op;
    op.sign = value[31];
    op.zero = value[30:0] == '0;
    op.infinity = value[30:23] == 8'hFF && value[22:0] == '0;
    op.nan = value[30:23] == 8'hFF && value[22:0] != '0;
    op.snan = op.nan && !value[22];
    op.exp = (value[30:23] == '0) ? 8'd1 : value[30:23];
    op.sig = {value[30:23] != '0, value[22:0]};
    return op;
  endfunction

  // Shift that brings the top set bit of a significand to the hidden-bit place
  function automatic logic [FP_LEAD_W-1:0] fp_lead_zeros(logic [FP_SIG_W-1:0] sig);
    logic [FP_LEAD_W-1:0] count;
    count = FP_LEAD_W'(FP_SIG_W);
    for (int i = 0; i < FP_SIG_W; i++) begin
      if (sig[i]) begin
        count = FP_LEAD_W'(FP_SIG_W - 1 - i);
      end
    end
    return count;
  endfunction

endpackage
