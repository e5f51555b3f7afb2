// Narrow layout configuration: the layout configuration on one lane and two
// warps, for units whose routing outgrows a run at two lanes and four warps
package aby_cfg_pkg;

  localparam int unsigned THREADS = 4;

  // aby_mrf needs two lanes and aby_div two divider lanes to elaborate, so
  // both are laid out in the layout configuration instead
  localparam int unsigned LANES = 1;
  localparam int unsigned WARPS = 2;
  localparam int unsigned ACTIVE_DEFAULT = 2;
  localparam int unsigned RFC_SLOTS = 2;
  localparam int unsigned MRF_PHYS_BANKS = 2;
  localparam int unsigned MRF_BANKS = 2;
  localparam int unsigned MRF_BANK_LANES = 1;

  // RAMs stay at macro size as in the layout configuration
  localparam int unsigned MRF_ROWS = 256;
  localparam int unsigned ISSUE_WIDTH = 1;
  localparam int unsigned SMEM_BYTES = 2048;
  localparam int unsigned SMEM_BANKS = 2;
  localparam int unsigned L1_BYTES = 8192;
  localparam int unsigned L1_MSHRS = 4;
  localparam int unsigned L1_FILL_BUFFERS = 2;
  localparam int unsigned L1_READ_BYTES = 32;
  localparam int unsigned CTAS = 2;
  localparam int unsigned SFU_LANES = 1;
  localparam int unsigned DIV_LANES = 1;
  localparam int unsigned RFC_ENTRIES = 6;
  localparam int unsigned MRF_WQ_DEPTH = 8;
  localparam int unsigned MRF_WRITTEN_REGS = 64;

endpackage
