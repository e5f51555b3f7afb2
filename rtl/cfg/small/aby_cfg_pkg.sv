// Small build configuration
package aby_cfg_pkg;

  localparam int unsigned THREADS = 32;
  localparam int unsigned LANES = 16;
  localparam int unsigned WARPS = 16;
  localparam int unsigned ACTIVE_DEFAULT = 4;
  localparam int unsigned RFC_SLOTS = 4;
  localparam int unsigned MRF_PHYS_BANKS = 8;
  localparam int unsigned MRF_BANKS = 2;
  localparam int unsigned MRF_BANK_LANES = 4;
  localparam int unsigned MRF_ROWS = 256;
  localparam int unsigned ISSUE_WIDTH = 1;
  localparam int unsigned SMEM_BYTES = 16384;
  localparam int unsigned SMEM_BANKS = 16;
  localparam int unsigned L1_BYTES = 8192;
  localparam int unsigned L1_MSHRS = 16;
  localparam int unsigned L1_FILL_BUFFERS = 4;
  localparam int unsigned L1_READ_BYTES = 32;
  localparam int unsigned CTAS = 8;
  localparam int unsigned SFU_LANES = 4;
  localparam int unsigned DIV_LANES = 4;
  localparam int unsigned RFC_ENTRIES = 6;
  localparam int unsigned MRF_WQ_DEPTH = 8;
  localparam int unsigned MRF_WRITTEN_REGS = 64;

endpackage
