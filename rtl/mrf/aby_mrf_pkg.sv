// Sizes, types and register placement shared by the parts of aby_mrf
package aby_mrf_pkg;
  import aby_pkg::*;

  localparam int unsigned MRF_SOURCES = 3;
  localparam int unsigned MRF_SOURCE_W = 2;
  localparam int unsigned MRF_UNITS = 4;
  localparam int unsigned MRF_WRITE_PORTS = 4;
  localparam int unsigned MRF_BANK_W = $clog2(MRF_BANKS);

  // Two dispatch registers per issue lane, so that an all-hit stream can be
  // taken every cycle while the ready toward R2 comes from flops
  localparam int unsigned MRF_DIRECT_PER_LANE = 2;
  localparam int unsigned MRF_DIRECTS = MRF_DIRECT_PER_LANE * ISSUE_W;
  localparam int unsigned MRF_HOLDERS = COLLECTORS + MRF_DIRECTS;
  localparam int unsigned MRF_HOLDER_W = $clog2(MRF_HOLDERS);
  localparam int unsigned MRF_COLLECTOR_CNT_W = $clog2(COLLECTORS + 1);

  typedef logic [MRF_BANK_W-1:0] mrf_bank_t;
  typedef logic [MRF_HOLDER_W-1:0] mrf_holder_t;
  typedef logic [MRF_ROW_W-1:0] mrf_row_t;
  typedef logic [REG_W-MRF_BANK_W-1:0] mrf_reg_row_t;

  // Dispatch register k of issue lane i
  function automatic mrf_holder_t direct_holder(int unsigned lane, int unsigned k);
    return mrf_holder_t'(COLLECTORS + k * ISSUE_W + lane);
  endfunction

  // Register placement
  function automatic mrf_row_t row_of(warp_t warp, mrf_reg_row_t reg_row, beat_t beat,
                                      logic [6:0] rows_per_warp);
    mrf_row_t base;
    mrf_row_t offset;
    base   = mrf_row_t'(warp) * mrf_row_t'(rows_per_warp);
    offset = mrf_row_t'(reg_row);
    if (BEATS > 1) begin
      offset = mrf_row_t'({offset, beat});
    end
    return base + offset;
  endfunction

  function automatic mrf_bank_t bank_of(mrf_bank_t warp_low, mrf_bank_t reg_low);
    return warp_low + reg_low;
  endfunction

  // Write-queue search by warp and register
  function automatic logic queued(warp_t warp, reg_t register,
                                  logic [MRF_WQ_DEPTH-1:0] valid,
                                  warp_t [MRF_WQ_DEPTH-1:0] warps,
                                  reg_t [MRF_WQ_DEPTH-1:0] regs);
    logic found;
    found = 1'b0;
    for (int e = 0; e < MRF_WQ_DEPTH; e++) begin
      if (valid[e] && warps[e] == warp && regs[e] == register) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

endpackage
