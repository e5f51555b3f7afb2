// Formal configuration: 4 warps of 4 threads on 2 lanes, so every warp
// instruction still takes two beats as in the small build
package aby_cfg_pkg;

  localparam int unsigned THREADS = 4;
  localparam int unsigned LANES = 2;
  localparam int unsigned WARPS = 4;
  localparam int unsigned ACTIVE_DEFAULT = 2;
  localparam int unsigned RFC_SLOTS = 2;
  localparam int unsigned MRF_PHYS_BANKS = 2;
  localparam int unsigned MRF_BANKS = 2;
  localparam int unsigned MRF_BANK_LANES = 2;
  localparam int unsigned MRF_ROWS = 32;
  localparam int unsigned ISSUE_WIDTH = 1;
  localparam int unsigned SMEM_BYTES = 1024;
  localparam int unsigned SMEM_BANKS = 2;
  localparam int unsigned L1_BYTES = 2048;
  localparam int unsigned L1_MSHRS = 4;
  localparam int unsigned L1_FILL_BUFFERS = 4;
  localparam int unsigned L1_READ_BYTES = 32;
  localparam int unsigned CTAS = 2;
  localparam int unsigned SFU_LANES = 2;
  localparam int unsigned DIV_LANES = 2;
  localparam int unsigned RFC_ENTRIES = 3;
  localparam int unsigned MRF_WQ_DEPTH = 4;
  localparam int unsigned MRF_WRITTEN_REGS = 8;

endpackage
