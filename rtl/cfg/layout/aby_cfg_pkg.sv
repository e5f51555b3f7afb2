// Layout configuration: the whole SM at 4 threads on 2 lanes
package aby_cfg_pkg;

  localparam int unsigned THREADS = 4;
  localparam int unsigned LANES = 2;
  localparam int unsigned WARPS = 4;
  localparam int unsigned ACTIVE_DEFAULT = 2;
  localparam int unsigned RFC_SLOTS = 2;
  localparam int unsigned MRF_PHYS_BANKS = 2;
  localparam int unsigned MRF_BANKS = 2;
  localparam int unsigned MRF_BANK_LANES = 2;

  // Every RAM is kept above 4,096 bits, because the ASAP7 wrapper builds a
  // smaller one from flops and multiplexers, which costs more cells than the
  // same RAM at full size. Each MRF lane is then one 256 x 32 macro.
  localparam int unsigned MRF_ROWS = 256;
  localparam int unsigned ISSUE_WIDTH = 1;

  // Two banks of 256 words, one macro each
  localparam int unsigned SMEM_BYTES = 2048;
  localparam int unsigned SMEM_BANKS = 2;

  // The small build's L1 geometry: 16 sets, so each word column is 256 rows
  localparam int unsigned L1_BYTES = 8192;
  localparam int unsigned L1_MSHRS = 4;
  localparam int unsigned L1_FILL_BUFFERS = 2;
  localparam int unsigned L1_READ_BYTES = 32;
  localparam int unsigned CTAS = 2;
  localparam int unsigned SFU_LANES = 1;
  localparam int unsigned DIV_LANES = 2;
  localparam int unsigned RFC_ENTRIES = 6;
  localparam int unsigned MRF_WQ_DEPTH = 8;
  localparam int unsigned MRF_WRITTEN_REGS = 64;

endpackage
