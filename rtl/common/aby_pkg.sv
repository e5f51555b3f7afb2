// Shared parameters and types of both builds
package aby_pkg;

  // Build shape
  localparam int unsigned THREADS = aby_cfg_pkg::THREADS;
  localparam int unsigned LANES = aby_cfg_pkg::LANES;
  localparam int unsigned BEATS = THREADS / LANES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned WARPS = aby_cfg_pkg::WARPS;
  localparam int unsigned WARP_W = $clog2(WARPS);
  localparam int unsigned CTAS = aby_cfg_pkg::CTAS;
  localparam int unsigned CTA_W = $clog2(CTAS);
  localparam int unsigned RFC_SLOTS = aby_cfg_pkg::RFC_SLOTS;
  localparam int unsigned RFC_SLOT_W = $clog2(RFC_SLOTS);
  localparam int unsigned RFC_ENTRIES = aby_cfg_pkg::RFC_ENTRIES;
  localparam int unsigned ISSUE_W = aby_cfg_pkg::ISSUE_WIDTH;
  localparam int unsigned ACTIVE_LIMIT_MIN = 2;
  localparam int unsigned ACTIVE_LIMIT_W = $clog2(WARPS + 1);

  // Register file
  localparam int unsigned REGS = 64;
  localparam int unsigned REG_W = 6;
  localparam int unsigned HIDDEN_REG = 0;
  localparam int unsigned MRF_BANKS = aby_cfg_pkg::MRF_BANKS;
  localparam int unsigned MRF_PHYS_BANKS = aby_cfg_pkg::MRF_PHYS_BANKS;
  localparam int unsigned MRF_BANK_LANES = aby_cfg_pkg::MRF_BANK_LANES;
  localparam int unsigned MRF_ROWS = aby_cfg_pkg::MRF_ROWS;
  localparam int unsigned MRF_ROW_W = $clog2(MRF_ROWS);
  localparam int unsigned COLLECTORS = 4;
  localparam int unsigned MRF_WQ_DEPTH = aby_cfg_pkg::MRF_WQ_DEPTH;
  localparam int unsigned MRF_WRITTEN_REGS = aby_cfg_pkg::MRF_WRITTEN_REGS;

  // Memory system
  localparam int unsigned SMEM_BYTES = aby_cfg_pkg::SMEM_BYTES;
  localparam int unsigned SMEM_BANKS = aby_cfg_pkg::SMEM_BANKS;
  localparam int unsigned SMEM_ADDR_W = $clog2(SMEM_BYTES) + 1;
  localparam logic [31:0] SHARED_WINDOW = 32'h0001_0000;
  localparam int unsigned L1_BYTES = aby_cfg_pkg::L1_BYTES;
  localparam int unsigned L1_WAYS = 4;
  localparam int unsigned L1_MSHRS = aby_cfg_pkg::L1_MSHRS;
  localparam int unsigned L1_READ_BYTES = aby_cfg_pkg::L1_READ_BYTES;
  localparam int unsigned L1_FILL_BUFFERS = aby_cfg_pkg::L1_FILL_BUFFERS;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned LINE_WORDS = LINE_BYTES / 4;
  localparam int unsigned LINE_OFF_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = 32 - LINE_OFF_W;
  localparam int unsigned ICACHE_BYTES = 16384;
  localparam int unsigned SFU_LANES = aby_cfg_pkg::SFU_LANES;
  localparam int unsigned DIV_LANES = aby_cfg_pkg::DIV_LANES;

  // AXI4 master
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_BEATS_PER_LINE = LINE_BYTES * 8 / AXI_DATA_W;
  localparam logic [AXI_ID_W-1:0] AXI_STORE_ID = '0;

  // AXI4-Lite slave
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // Basic types
  typedef logic [31:0] word_t;
  typedef logic [THREADS-1:0] mask_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [LANES-1:0][31:0] lane_data_t;
  typedef logic [THREADS-1:0][31:0] warp_data_t;
  typedef logic [LANES-1:0][4:0] lane_flags_t;
  typedef logic [WARP_W-1:0] warp_t;
  typedef logic [CTA_W-1:0] cta_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [RFC_SLOT_W-1:0] rfc_slot_t;
  typedef logic [7:0] seq_t;

  // Lanes of one beat out of a warp-wide mask or value
  function automatic lane_mask_t beat_mask_slice(mask_t mask, beat_t beat);
    return mask[int'(beat)*LANES+:LANES];
  endfunction

  function automatic lane_data_t beat_data_slice(warp_data_t data, beat_t beat);
    return data[int'(beat)*LANES+:LANES];
  endfunction

  // Index of a one-hot warp vector. Each bit is an OR reduction, which maps
  // as a balanced tree, where an OR accumulated in a loop stays a chain.
  function automatic warp_t warp_onehot_index(logic [WARPS-1:0] bits);
    warp_t index;
    for (int b = 0; b < WARP_W; b++) begin
      logic [WARPS-1:0] with_bit;
      for (int w = 0; w < WARPS; w++) begin
        with_bit[w] = bits[w] && ((w >> b) & 1) != 0;
      end
      index[b] = |with_bit;
    end
    return index;
  endfunction

  // Lowest set bit of a warp vector, by a prefix OR of logarithmic depth
  function automatic logic [WARPS-1:0] warp_lowest(logic [WARPS-1:0] bits);
    logic [WARPS-1:0] below;
    below = bits << 1;
    for (int d = 1; d < WARPS; d = d * 2) begin
      below = below | (below << d);
    end
    return bits & ~below;
  endfunction

  // Functional units
  typedef enum logic [2:0] {
    UNIT_ALU = 3'd0,
    UNIT_FPU = 3'd1,
    UNIT_DIV = 3'd2,
    UNIT_LSU = 3'd3
  } unit_e;

  // Integer lane operations, control instructions included
  typedef enum logic [5:0] {
    ALU_ADD    = 6'd0,
    ALU_SUB    = 6'd1,
    ALU_SLL    = 6'd2,
    ALU_SLT    = 6'd3,
    ALU_SLTU   = 6'd4,
    ALU_XOR    = 6'd5,
    ALU_SRL    = 6'd6,
    ALU_SRA    = 6'd7,
    ALU_OR     = 6'd8,
    ALU_AND    = 6'd9,
    ALU_LUI    = 6'd10,
    ALU_AUIPC  = 6'd11,
    ALU_MUL    = 6'd12,
    ALU_MULH   = 6'd13,
    ALU_MULHSU = 6'd14,
    ALU_MULHU  = 6'd15,
    ALU_BEQ    = 6'd16,
    ALU_BNE    = 6'd17,
    ALU_BLT    = 6'd18,
    ALU_BGE    = 6'd19,
    ALU_BLTU   = 6'd20,
    ALU_BGEU   = 6'd21,
    ALU_JAL    = 6'd22,
    ALU_JALR   = 6'd23,
    ALU_SSY    = 6'd24,
    ALU_SYNC   = 6'd25,
    ALU_PRED   = 6'd26,
    ALU_BAR    = 6'd27,
    ALU_EXIT   = 6'd28,
    ALU_GETID  = 6'd29,
    ALU_NOP    = 6'd30
  } alu_op_e;

  // FP lane operations, SFU and fcsr access included
  typedef enum logic [5:0] {
    FPU_FADD     = 6'd0,
    FPU_FSUB     = 6'd1,
    FPU_FMUL     = 6'd2,
    FPU_FMADD    = 6'd3,
    FPU_FMSUB    = 6'd4,
    FPU_FNMSUB   = 6'd5,
    FPU_FNMADD   = 6'd6,
    FPU_FMIN     = 6'd7,
    FPU_FMAX     = 6'd8,
    FPU_FSGNJ    = 6'd9,
    FPU_FSGNJN   = 6'd10,
    FPU_FSGNJX   = 6'd11,
    FPU_FEQ      = 6'd12,
    FPU_FLT      = 6'd13,
    FPU_FLE      = 6'd14,
    FPU_FCLASS   = 6'd15,
    FPU_FCVT_W   = 6'd16,
    FPU_FCVT_WU  = 6'd17,
    FPU_FCVT_S_W = 6'd18,
    FPU_FCVT_S_WU = 6'd19,
    FPU_FMV_X_W  = 6'd20,
    FPU_FMV_W_X  = 6'd21,
    FPU_FRCP     = 6'd22,
    FPU_FRSQRT   = 6'd23,
    FPU_FLOG2    = 6'd24,
    FPU_FEXP2    = 6'd25,
    FPU_CSRRW    = 6'd26,
    FPU_CSRRS    = 6'd27,
    FPU_CSRRC    = 6'd28
  } fpu_op_e;

  // Divider operations
  typedef enum logic [5:0] {
    DIV_DIV   = 6'd0,
    DIV_DIVU  = 6'd1,
    DIV_REM   = 6'd2,
    DIV_REMU  = 6'd3,
    DIV_FDIV  = 6'd4,
    DIV_FSQRT = 6'd5
  } div_op_e;

  // Load-store operations
  typedef enum logic [5:0] {
    LSU_LB      = 6'd0,
    LSU_LH      = 6'd1,
    LSU_LW      = 6'd2,
    LSU_LBU     = 6'd3,
    LSU_LHU     = 6'd4,
    LSU_SB      = 6'd5,
    LSU_SH      = 6'd6,
    LSU_SW      = 6'd7,
    LSU_AMOSWAP = 6'd8,
    LSU_AMOADD  = 6'd9,
    LSU_AMOXOR  = 6'd10,
    LSU_AMOAND  = 6'd11,
    LSU_AMOOR   = 6'd12,
    LSU_AMOMIN  = 6'd13,
    LSU_AMOMAX  = 6'd14,
    LSU_AMOMINU = 6'd15,
    LSU_AMOMAXU = 6'd16,
    LSU_AMOCAS  = 6'd17,
    LSU_FENCE   = 6'd18
  } lsu_op_e;

  // Why a warp register write goes to the MRF. Only the testbench reads it,
  // for the breakdown of MRF traffic, so synthesis drops it.
  typedef enum logic [2:0] {
    MRFWR_LOAD     = 3'd0,
    MRFWR_LAUNCH   = 3'd1,
    MRFWR_EVICT    = 3'd2,
    MRFWR_FLUSH    = 3'd3,
    MRFWR_PARTIAL  = 3'd4,
    MRFWR_ACCUM    = 3'd5,
    MRFWR_UNCACHED = 3'd6,
    MRFWR_SPILL    = 3'd7
  } mrfwr_cause_e;

  // Coalesced global access kinds
  typedef enum logic [1:0] {
    DMEM_LOAD = 2'd0,
    DMEM_STORE = 2'd1,
    DMEM_ATOMIC = 2'd2,
    DMEM_FENCE = 2'd3
  } dmem_kind_e;
  localparam int unsigned DMEM_TAG_W = 6;

  // Cycles from the load-store unit's acceptance of an instruction's last beat to its check_valid
  localparam int unsigned LSU_CHECK_LATENCY = 2;

  // fcsr addresses
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;

  // Rounding modes
  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;
  localparam logic [2:0] RM_DYN = 3'd7;

  // GETID selectors
  typedef enum logic [3:0] {
    ID_TID_X    = 4'd0,
    ID_TID_Y    = 4'd1,
    ID_TID_Z    = 4'd2,
    ID_CTAID_X  = 4'd3,
    ID_CTAID_Y  = 4'd4,
    ID_CTAID_Z  = 4'd5,
    ID_NTID_X   = 4'd6,
    ID_NTID_Y   = 4'd7,
    ID_NTID_Z   = 4'd8,
    ID_NCTAID_X = 4'd9,
    ID_NCTAID_Y = 4'd10,
    ID_NCTAID_Z = 4'd11,
    ID_WARP     = 4'd12,
    ID_LANE     = 4'd13,
    ID_ARG      = 4'd14
  } id_sel_e;

  // Packed thread index in the hidden register
  localparam int unsigned TID_X_LSB = 0;
  localparam int unsigned TID_X_W = 10;
  localparam int unsigned TID_Y_LSB = 10;
  localparam int unsigned TID_Y_W = 10;
  localparam int unsigned TID_Z_LSB = 20;
  localparam int unsigned TID_Z_W = 6;

  // Opcodes of the SIMT extension
  localparam logic [6:0] OPC_CUSTOM0 = 7'b0001011;
  localparam logic [6:0] OPC_CUSTOM1 = 7'b0101011;
  localparam logic [2:0] SIMT_F3_SSY = 3'd0;
  localparam logic [2:0] SIMT_F3_SYNC = 3'd1;
  localparam logic [2:0] SIMT_F3_PRED = 3'd2;
  localparam logic [2:0] SIMT_F3_BAR = 3'd3;
  localparam logic [2:0] SIMT_F3_EXIT = 3'd4;
  localparam logic [2:0] SIMT_F3_GETID = 3'd5;
  localparam logic [2:0] SIMT_F3_DEAD = 3'd6;
  localparam logic [6:0] SFU_F7_RCP = 7'd0;
  localparam logic [6:0] SFU_F7_RSQRT = 7'd1;
  localparam logic [6:0] SFU_F7_LOG2 = 7'd2;
  localparam logic [6:0] SFU_F7_EXP2 = 7'd3;

  // Decoded instruction
  typedef struct packed {
    logic [31:0] pc;
    unit_e       unit;
    logic [5:0]  op;
    logic [2:0]  rm;
    logic [2:0]  size;
    reg_t        rs1;
    reg_t        rs2;
    reg_t        rs3;
    reg_t        rd;
    logic        rs1_en;
    logic        rs2_en;
    logic        rs3_en;
    logic        rd_en;
    logic        rd_fp;
    logic [31:0] imm;
    logic        use_imm;
    logic        is_ctrl;
    logic        is_csr;
    logic        is_mem;
    logic        is_global_wr;
    logic        fma_acc;
    logic        dead;
    logic [2:0]  dead_en;
    logic        illegal;
  } uop_t;

  // Instruction at issue and later
  typedef struct packed {
    uop_t      uop;
    warp_t     warp;
    seq_t      seq;
    mask_t     mask;
    logic      has_slot;
    rfc_slot_t slot;
  } issue_t;

  // Kernel parameters held while the kernel runs
  typedef struct packed {
    logic [31:0] entry_pc;
    logic [31:0] arg_ptr;
    logic [15:0] grid_x;
    logic [15:0] grid_y;
    logic [15:0] grid_z;
    logic [10:0] cta_x;
    logic [10:0] cta_y;
    logic [6:0]  cta_z;
    logic [5:0]  nx;
    logic [5:0]  nf;
    logic [6:0]  regs;
    logic [6:0]  rows_per_warp;
    logic [5:0]  warps_per_cta;
    logic [16:0] smem_bytes;
    logic [31:0] glob_base;
    logic [31:0] glob_limit;
  } kparam_t;

  // CTA identity
  typedef struct packed {
    logic [15:0] x;
    logic [15:0] y;
    logic [15:0] z;
  } ctaid_t;

  // Fault causes
  typedef enum logic [3:0] {
    FAULT_NONE       = 4'd0,
    FAULT_ILLEGAL    = 4'd1,
    FAULT_MISALIGNED = 4'd2,
    FAULT_WINDOW     = 4'd3,
    FAULT_STACK      = 4'd4,
    FAULT_BUS        = 4'd5
  } fault_e;

  // Launch refusal reasons
  typedef enum logic [3:0] {
    LAUNCH_OK          = 4'd0,
    LAUNCH_QUEUE_FULL  = 4'd1,
    LAUNCH_ZERO_DIM    = 4'd2,
    LAUNCH_REGS        = 4'd3,
    LAUNCH_THREADS     = 4'd4,
    LAUNCH_SMEM        = 4'd5,
    LAUNCH_WINDOW      = 4'd6
  } launch_e;

  // AXI4-Lite register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_ACTIVE_LIMIT = 12'h018;
  localparam logic [11:0] REG_CONFIG = 12'h01C;
  localparam logic [11:0] REG_K_PC = 12'h040;
  localparam logic [11:0] REG_K_ARG = 12'h044;
  localparam logic [11:0] REG_K_GRID_X = 12'h048;
  localparam logic [11:0] REG_K_GRID_Y = 12'h04C;
  localparam logic [11:0] REG_K_GRID_Z = 12'h050;
  localparam logic [11:0] REG_K_CTA_X = 12'h054;
  localparam logic [11:0] REG_K_CTA_Y = 12'h058;
  localparam logic [11:0] REG_K_CTA_Z = 12'h05C;
  localparam logic [11:0] REG_K_REGS = 12'h060;
  localparam logic [11:0] REG_K_SMEM = 12'h064;
  localparam logic [11:0] REG_K_GLOB_BASE = 12'h068;
  localparam logic [11:0] REG_K_GLOB_LIMIT = 12'h06C;
  localparam logic [11:0] REG_K_LAUNCH = 12'h070;
  localparam logic [11:0] REG_K_LAUNCH_STATUS = 12'h074;
  localparam logic [11:0] REG_K_DONE = 12'h078;
  localparam logic [11:0] REG_FAULT_CAUSE = 12'h080;
  localparam logic [11:0] REG_FAULT_PC = 12'h084;
  localparam logic [11:0] REG_FAULT_WHERE = 12'h088;
  localparam logic [11:0] REG_FAULT_COUNT = 12'h08C;
  localparam logic [11:0] REG_DBG_SEL = 12'h0C0;
  localparam logic [11:0] REG_DBG_DATA = 12'h0C4;
  localparam logic [11:0] REG_DBG_PC = 12'h0C8;
  localparam logic [11:0] REG_DBG_ACTIVE = 12'h0CC;
  localparam logic [11:0] REG_DBG_LIVE = 12'h0D0;
  localparam logic [11:0] REG_CNT_BASE = 12'h100;

  // Counter indices, two words each from REG_CNT_BASE
  typedef enum logic [3:0] {
    CNT_MRF_READS    = 4'd0,
    CNT_MRF_WRITES   = 4'd1,
    CNT_RFC_HITS     = 4'd2,
    CNT_RFC_MISSES   = 4'd3,
    CNT_ELIDED       = 4'd4,
    CNT_BANK_CONFL   = 4'd5,
    CNT_ISSUE_USED   = 4'd6,
    CNT_ISSUE_IDLE   = 4'd7,
    CNT_DEMOTIONS    = 4'd8,
    CNT_L1_HITS      = 4'd9,
    CNT_L1_MISSES    = 4'd10,
    CNT_CYCLES       = 4'd11,
    CNT_SMEM_REPLAYS = 4'd12,
    CNT_FMA_ISSUE    = 4'd13
  } counter_e;
  localparam int unsigned COUNTERS = 14;

endpackage
