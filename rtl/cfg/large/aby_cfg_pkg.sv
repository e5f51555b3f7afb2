// Large build configuration
package aby_cfg_pkg;

  localparam int unsigned THREADS = 32;
  localparam int unsigned LANES = 32;
  localparam int unsigned WARPS = 48;
  localparam int unsigned ACTIVE_DEFAULT = 8;
  localparam int unsigned RFC_SLOTS = 8;
  localparam int unsigned MRF_PHYS_BANKS = 32;
  localparam int unsigned MRF_BANKS = 4;
  localparam int unsigned MRF_BANK_LANES = 4;
  localparam int unsigned MRF_ROWS = 256;
  localparam int unsigned ISSUE_WIDTH = 2;
  localparam int unsigned SMEM_BYTES = 65536;
  localparam int unsigned SMEM_BANKS = 32;
  localparam int unsigned L1_BYTES = 32768;
  localparam int unsigned L1_MSHRS = 64;
  localparam int unsigned L1_FILL_BUFFERS = 8;
  localparam int unsigned L1_READ_BYTES = 128;
  localparam int unsigned CTAS = 16;
  localparam int unsigned SFU_LANES = 8;
  localparam int unsigned DIV_LANES = 8;
  localparam int unsigned RFC_ENTRIES = 6;
  localparam int unsigned MRF_WQ_DEPTH = 8;
  localparam int unsigned MRF_WRITTEN_REGS = 64;

endpackage
