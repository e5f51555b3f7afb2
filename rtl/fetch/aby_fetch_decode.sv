// Instruction decoder. One 32-bit instruction becomes a uop_t with warp
// register numbers (xi is i, fj is NX + j), the unit and operation, the
// immediate and the flags the scheduler needs. Every encoding that the
// instruction set leaves reserved, and every register field beyond the warp's
// allocation, gives an uop with only pc and illegal set.
module aby_fetch_decode
  import aby_pkg::*;
(
    input  logic [31:0] instr,
    input  logic [31:0] pc,
    input  logic        fetch_err,
    input  logic [ 5:0] nx,
    input  logic [ 5:0] nf,
    output uop_t        uop,
    output logic        guess_taken,
    output logic [31:0] guess_pc
);

  // Base opcodes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP and OP-FP function codes
  localparam logic [6:0] F7_BASE = 7'b0000000;
  localparam logic [6:0] F7_ALT = 7'b0100000;
  localparam logic [6:0] F7_MULDIV = 7'b0000001;
  localparam logic [6:0] F7_FADD = 7'b0000000;
  localparam logic [6:0] F7_FSUB = 7'b0000100;
  localparam logic [6:0] F7_FMUL = 7'b0001000;
  localparam logic [6:0] F7_FDIV = 7'b0001100;
  localparam logic [6:0] F7_FSQRT = 7'b0101100;
  localparam logic [6:0] F7_FSGNJ = 7'b0010000;
  localparam logic [6:0] F7_FMINMAX = 7'b0010100;
  localparam logic [6:0] F7_FCVT_W = 7'b1100000;
  localparam logic [6:0] F7_FMV_X = 7'b1110000;
  localparam logic [6:0] F7_FCMP = 7'b1010000;
  localparam logic [6:0] F7_FCVT_S = 7'b1101000;
  localparam logic [6:0] F7_FMV_W = 7'b1111000;

  // AMO funct5
  localparam logic [4:0] AMO_ADD = 5'b00000;
  localparam logic [4:0] AMO_SWAP = 5'b00001;
  localparam logic [4:0] AMO_XOR = 5'b00100;
  localparam logic [4:0] AMO_CAS = 5'b00101;
  localparam logic [4:0] AMO_OR = 5'b01000;
  localparam logic [4:0] AMO_AND = 5'b01100;
  localparam logic [4:0] AMO_MIN = 5'b10000;
  localparam logic [4:0] AMO_MAX = 5'b10100;
  localparam logic [4:0] AMO_MINU = 5'b11000;
  localparam logic [4:0] AMO_MAXU = 5'b11100;

  localparam logic [2:0] WIDTH_W = 3'b010;
  localparam logic [3:0] GETID_RESERVED = 4'd15;
  localparam int unsigned CSR_UIMM_LSB = 12;

  // Register classes of the four register fields
  typedef enum logic [1:0] {
    FIELD_NONE = 2'd0,
    FIELD_INT  = 2'd1,
    FIELD_FP   = 2'd2
  } field_e;

  // Instruction fields
  logic [6:0] opcode;
  logic [4:0] rd_field;
  logic [2:0] funct3;
  logic [4:0] rs1_field;
  logic [4:0] rs2_field;
  logic [4:0] rs3_field;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic rm_reserved;

  assign opcode = instr[6:0];
  assign rd_field = instr[11:7];
  assign funct3 = instr[14:12];
  assign rs1_field = instr[19:15];
  assign rs2_field = instr[24:20];
  assign rs3_field = instr[31:27];
  assign funct7 = instr[31:25];
  assign funct5 = instr[31:27];

  assign imm_i = {{20{instr[31]}}, instr[31:20]};
  assign imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
  assign imm_b = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
  assign imm_u = {instr[31:12], 12'b0};
  assign imm_j = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};

  assign rm_reserved = (funct3 == 3'd5) || (funct3 == 3'd6);

  // Static guess behind a control instruction: a JAL or a backward branch is
  // guessed taken. Fetch reads it only with is_ctrl, which carries legality.
  logic is_jal;

  assign is_jal = (opcode == OPC_JAL);
  assign guess_taken = is_jal || ((opcode == OPC_BRANCH) && instr[31]);
  assign guess_pc = pc + (is_jal ? imm_j : imm_b);

  // Decoded class of each field and the operation
  field_e rd_kind;
  field_e rs1_kind;
  field_e rs2_kind;
  field_e rs3_kind;
  logic [4:0] rs3_source;
  logic valid;
  uop_t base;

  always_comb begin
    valid = 1'b0;
    rd_kind = FIELD_NONE;
    rs1_kind = FIELD_NONE;
    rs2_kind = FIELD_NONE;
    rs3_kind = FIELD_NONE;
    rs3_source = rs3_field;
    base = '0;
    base.unit = UNIT_ALU;
    base.op = 6'(ALU_NOP);

    unique case (opcode)
      OPC_LUI: begin
        valid = 1'b1;
        rd_kind = FIELD_INT;
        base.op = 6'(ALU_LUI);
        base.imm = imm_u;
        base.use_imm = 1'b1;
      end

      OPC_AUIPC: begin
        valid = 1'b1;
        rd_kind = FIELD_INT;
        base.op = 6'(ALU_AUIPC);
        base.imm = imm_u;
        base.use_imm = 1'b1;
      end

      OPC_JAL: begin
        valid = 1'b1;
        rd_kind = FIELD_INT;
        base.op = 6'(ALU_JAL);
        base.imm = imm_j;
        base.use_imm = 1'b1;
        base.is_ctrl = 1'b1;
      end

      OPC_JALR: begin
        valid = (funct3 == 3'b000);
        rd_kind = FIELD_INT;
        rs1_kind = FIELD_INT;
        base.op = 6'(ALU_JALR);
        base.imm = imm_i;
        base.use_imm = 1'b1;
        base.is_ctrl = 1'b1;
      end

      OPC_BRANCH: begin
        valid = (funct3 != 3'b010) && (funct3 != 3'b011);
        rs1_kind = FIELD_INT;
        rs2_kind = FIELD_INT;
        base.imm = imm_b;
        base.is_ctrl = 1'b1;
        unique case (funct3)
          3'b000:  base.op = 6'(ALU_BEQ);
          3'b001:  base.op = 6'(ALU_BNE);
          3'b100:  base.op = 6'(ALU_BLT);
          3'b101:  base.op = 6'(ALU_BGE);
          3'b110:  base.op = 6'(ALU_BLTU);
          3'b111:  base.op = 6'(ALU_BGEU);
          default: base.op = 6'(ALU_NOP);
        endcase
      end

      OPC_OP_IMM: begin
        rd_kind = FIELD_INT;
        rs1_kind = FIELD_INT;
        base.imm = imm_i;
        base.use_imm = 1'b1;
        valid = 1'b1;
        unique case (funct3)
          3'b000: base.op = 6'(ALU_ADD);
          3'b010: base.op = 6'(ALU_SLT);
          3'b011: base.op = 6'(ALU_SLTU);
          3'b100: base.op = 6'(ALU_XOR);
          3'b110: base.op = 6'(ALU_OR);
          3'b111: base.op = 6'(ALU_AND);
          3'b001: begin
            valid = (funct7 == F7_BASE);
            base.op = 6'(ALU_SLL);
            base.imm = {27'b0, rs2_field};
          end
          default: begin
            valid = (funct7 == F7_BASE) || (funct7 == F7_ALT);
            base.op = (funct7 == F7_ALT) ? 6'(ALU_SRA) : 6'(ALU_SRL);
            base.imm = {27'b0, rs2_field};
          end
        endcase
      end

      OPC_OP: begin
        rd_kind  = FIELD_INT;
        rs1_kind = FIELD_INT;
        rs2_kind = FIELD_INT;
        if (funct7 == F7_MULDIV) begin
          valid = 1'b1;
          unique case (funct3)
            3'b000:  base.op = 6'(ALU_MUL);
            3'b001:  base.op = 6'(ALU_MULH);
            3'b010:  base.op = 6'(ALU_MULHSU);
            3'b011:  base.op = 6'(ALU_MULHU);
            3'b100:  base.op = 6'(DIV_DIV);
            3'b101:  base.op = 6'(DIV_DIVU);
            3'b110:  base.op = 6'(DIV_REM);
            default: base.op = 6'(DIV_REMU);
          endcase
          if (funct3[2]) begin
            base.unit = UNIT_DIV;
          end
        end else if (funct7 == F7_ALT) begin
          valid   = (funct3 == 3'b000) || (funct3 == 3'b101);
          base.op = (funct3 == 3'b000) ? 6'(ALU_SUB) : 6'(ALU_SRA);
        end else begin
          valid = (funct7 == F7_BASE);
          unique case (funct3)
            3'b000:  base.op = 6'(ALU_ADD);
            3'b001:  base.op = 6'(ALU_SLL);
            3'b010:  base.op = 6'(ALU_SLT);
            3'b011:  base.op = 6'(ALU_SLTU);
            3'b100:  base.op = 6'(ALU_XOR);
            3'b101:  base.op = 6'(ALU_SRL);
            3'b110:  base.op = 6'(ALU_OR);
            default: base.op = 6'(ALU_AND);
          endcase
        end
      end

      OPC_LOAD: begin
        valid = (funct3 != 3'b011) && (funct3 != 3'b110) && (funct3 != 3'b111);
        rd_kind = FIELD_INT;
        rs1_kind = FIELD_INT;
        base.unit = UNIT_LSU;
        base.size = funct3;
        base.imm = imm_i;
        base.use_imm = 1'b1;
        base.is_mem = 1'b1;
        unique case (funct3)
          3'b000:  base.op = 6'(LSU_LB);
          3'b001:  base.op = 6'(LSU_LH);
          3'b100:  base.op = 6'(LSU_LBU);
          3'b101:  base.op = 6'(LSU_LHU);
          default: base.op = 6'(LSU_LW);
        endcase
      end

      OPC_STORE: begin
        valid = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
        rs1_kind = FIELD_INT;
        rs2_kind = FIELD_INT;
        base.unit = UNIT_LSU;
        base.size = funct3;
        base.imm = imm_s;
        base.use_imm = 1'b1;
        base.is_mem = 1'b1;
        unique case (funct3)
          3'b000:  base.op = 6'(LSU_SB);
          3'b001:  base.op = 6'(LSU_SH);
          default: base.op = 6'(LSU_SW);
        endcase
      end

      OPC_LOAD_FP: begin
        valid = (funct3 == WIDTH_W);
        rd_kind = FIELD_FP;
        rs1_kind = FIELD_INT;
        base.unit = UNIT_LSU;
        base.op = 6'(LSU_LW);
        base.size = funct3;
        base.imm = imm_i;
        base.use_imm = 1'b1;
        base.is_mem = 1'b1;
      end

      OPC_STORE_FP: begin
        valid = (funct3 == WIDTH_W);
        rs1_kind = FIELD_INT;
        rs2_kind = FIELD_FP;
        base.unit = UNIT_LSU;
        base.op = 6'(LSU_SW);
        base.size = funct3;
        base.imm = imm_s;
        base.use_imm = 1'b1;
        base.is_mem = 1'b1;
      end

      // FENCE ignores its rd, rs1, fm, pred and succ fields
      OPC_MISC_MEM: begin
        valid = (funct3 == 3'b000);
        base.unit = UNIT_LSU;
        base.op = 6'(LSU_FENCE);
        base.is_mem = 1'b1;
      end

      OPC_AMO: begin
        valid = (funct3 == WIDTH_W);
        rd_kind = FIELD_INT;
        rs1_kind = FIELD_INT;
        rs2_kind = FIELD_INT;
        base.unit = UNIT_LSU;
        base.size = funct3;
        base.use_imm = 1'b1;
        base.is_mem = 1'b1;
        unique case (funct5)
          AMO_ADD:  base.op = 6'(LSU_AMOADD);
          AMO_SWAP: base.op = 6'(LSU_AMOSWAP);
          AMO_XOR:  base.op = 6'(LSU_AMOXOR);
          AMO_OR:   base.op = 6'(LSU_AMOOR);
          AMO_AND:  base.op = 6'(LSU_AMOAND);
          AMO_MIN:  base.op = 6'(LSU_AMOMIN);
          AMO_MAX:  base.op = 6'(LSU_AMOMAX);
          AMO_MINU: base.op = 6'(LSU_AMOMINU);
          AMO_MAXU: base.op = 6'(LSU_AMOMAXU);
          AMO_CAS: begin
            base.op = 6'(LSU_AMOCAS);
            rs3_kind = FIELD_INT;
            rs3_source = rd_field;
          end
          default:  valid = 1'b0;
        endcase
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        valid = (instr[26:25] == 2'b00) && !rm_reserved;
        rd_kind = FIELD_FP;
        rs1_kind = FIELD_FP;
        rs2_kind = FIELD_FP;
        rs3_kind = FIELD_FP;
        base.unit = UNIT_FPU;
        base.rm = funct3;
        base.fma_acc = (rd_field == rs3_field);
        unique case (opcode)
          OPC_MADD:  base.op = 6'(FPU_FMADD);
          OPC_MSUB:  base.op = 6'(FPU_FMSUB);
          OPC_NMSUB: base.op = 6'(FPU_FNMSUB);
          default:   base.op = 6'(FPU_FNMADD);
        endcase
      end

      OPC_OP_FP: begin
        rd_kind   = FIELD_FP;
        rs1_kind  = FIELD_FP;
        rs2_kind  = FIELD_FP;
        base.unit = UNIT_FPU;
        unique case (funct7)
          F7_FADD, F7_FSUB, F7_FMUL: begin
            valid   = !rm_reserved;
            base.rm = funct3;
            unique case (funct7)
              F7_FADD: base.op = 6'(FPU_FADD);
              F7_FSUB: base.op = 6'(FPU_FSUB);
              default: base.op = 6'(FPU_FMUL);
            endcase
          end
          F7_FDIV: begin
            valid = !rm_reserved;
            base.unit = UNIT_DIV;
            base.op = 6'(DIV_FDIV);
            base.rm = funct3;
          end
          F7_FSQRT: begin
            valid = !rm_reserved && (rs2_field == 5'd0);
            rs2_kind = FIELD_NONE;
            base.unit = UNIT_DIV;
            base.op = 6'(DIV_FSQRT);
            base.rm = funct3;
          end
          F7_FSGNJ: begin
            valid = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            unique case (funct3)
              3'b000:  base.op = 6'(FPU_FSGNJ);
              3'b001:  base.op = 6'(FPU_FSGNJN);
              default: base.op = 6'(FPU_FSGNJX);
            endcase
          end
          F7_FMINMAX: begin
            valid   = (funct3 == 3'b000) || (funct3 == 3'b001);
            base.op = funct3[0] ? 6'(FPU_FMAX) : 6'(FPU_FMIN);
          end
          F7_FCMP: begin
            valid   = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            rd_kind = FIELD_INT;
            unique case (funct3)
              3'b000:  base.op = 6'(FPU_FLE);
              3'b001:  base.op = 6'(FPU_FLT);
              default: base.op = 6'(FPU_FEQ);
            endcase
          end
          F7_FCVT_W: begin
            valid = !rm_reserved && (rs2_field[4:1] == 4'd0);
            rd_kind = FIELD_INT;
            rs2_kind = FIELD_NONE;
            base.rm = funct3;
            base.op = rs2_field[0] ? 6'(FPU_FCVT_WU) : 6'(FPU_FCVT_W);
          end
          F7_FCVT_S: begin
            valid = !rm_reserved && (rs2_field[4:1] == 4'd0);
            rs1_kind = FIELD_INT;
            rs2_kind = FIELD_NONE;
            base.rm = funct3;
            base.op = rs2_field[0] ? 6'(FPU_FCVT_S_WU) : 6'(FPU_FCVT_S_W);
          end
          F7_FMV_X: begin
            valid = (rs2_field == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
            rd_kind = FIELD_INT;
            rs2_kind = FIELD_NONE;
            base.op = funct3[0] ? 6'(FPU_FCLASS) : 6'(FPU_FMV_X_W);
          end
          F7_FMV_W: begin
            valid = (rs2_field == 5'd0) && (funct3 == 3'b000);
            rs1_kind = FIELD_INT;
            rs2_kind = FIELD_NONE;
            base.op = 6'(FPU_FMV_W_X);
          end
          default: valid = 1'b0;
        endcase
      end

      // CSR number in imm[11:0], and for the immediate forms the uimm from
      // the rs1 field in imm[16:12] with use_imm set
      OPC_SYSTEM: begin
        valid = (funct3 != 3'b000) && (funct3 != 3'b100)
          && ((instr[31:20] == CSR_FFLAGS) || (instr[31:20] == CSR_FRM)
            || (instr[31:20] == CSR_FCSR));
        rd_kind = FIELD_INT;
        rs1_kind = funct3[2] ? FIELD_NONE : FIELD_INT;
        base.unit = UNIT_FPU;
        base.is_csr = 1'b1;
        base.use_imm = funct3[2];
        base.imm[11:0] = instr[31:20];
        if (funct3[2]) begin
          base.imm[CSR_UIMM_LSB+:5] = rs1_field;
        end
        unique case (funct3[1:0])
          2'b01:   base.op = 6'(FPU_CSRRW);
          2'b10:   base.op = 6'(FPU_CSRRS);
          default: base.op = 6'(FPU_CSRRC);
        endcase
      end

      OPC_CUSTOM0: begin
        unique case (funct3)
          SIMT_F3_SSY: begin
            valid = (rs1_field == 5'd0) && (rs2_field == 5'd0);
            base.op = 6'(ALU_SSY);
            base.imm = imm_b;
            base.use_imm = 1'b1;
            base.is_ctrl = 1'b1;
          end
          SIMT_F3_SYNC, SIMT_F3_BAR, SIMT_F3_EXIT: begin
            valid = (instr[31:15] == '0) && (rd_field == 5'd0);
            base.is_ctrl = 1'b1;
            unique case (funct3)
              SIMT_F3_SYNC: base.op = 6'(ALU_SYNC);
              SIMT_F3_BAR: base.op = 6'(ALU_BAR);
              default: base.op = 6'(ALU_EXIT);
            endcase
          end
          SIMT_F3_PRED: begin
            valid = (instr[31:20] == '0) && (rd_field == 5'd0);
            rs1_kind = FIELD_INT;
            base.op = 6'(ALU_PRED);
            base.is_ctrl = 1'b1;
          end
          SIMT_F3_GETID: begin
            valid = (rs1_field == 5'd0) && (instr[31:24] == '0) && (instr[23:20] != GETID_RESERVED);
            rd_kind = FIELD_INT;
            base.op = 6'(ALU_GETID);
            base.imm = {28'b0, instr[23:20]};
            base.use_imm = 1'b1;
          end
          SIMT_F3_DEAD: begin
            valid = (funct7[6:3] == 4'd0);
            base.dead = 1'b1;
          end
          default: valid = 1'b0;
        endcase
      end

      OPC_CUSTOM1: begin
        valid = (funct3 == 3'b000) && (rs2_field == 5'd0) && (funct7[6:2] == 5'd0);
        rd_kind = FIELD_FP;
        rs1_kind = FIELD_FP;
        base.unit = UNIT_FPU;
        unique case (funct7[1:0])
          SFU_F7_RCP[1:0]: base.op = 6'(FPU_FRCP);
          SFU_F7_RSQRT[1:0]: base.op = 6'(FPU_FRSQRT);
          SFU_F7_LOG2[1:0]: base.op = 6'(FPU_FLOG2);
          default: base.op = 6'(FPU_FEXP2);
        endcase
      end

      default: valid = 1'b0;
    endcase
  end

  // Warp register numbers and allocation checks
  reg_t rd_num;
  reg_t rs1_num;
  reg_t rs2_num;
  reg_t rs3_num;
  logic rd_over;
  logic rs1_over;
  logic rs2_over;
  logic rs3_over;
  logic [2:0] dead_fp;
  reg_t [2:0] dead_num;
  logic [2:0] dead_use;
  logic [2:0] dead_over;
  logic [2:0][4:0] dead_field;

  // Fields the instruction does not use read as register 0
  function automatic reg_t map_reg(field_e kind, logic [4:0] field, logic [5:0] int_count);
    unique case (kind)
      FIELD_FP:  return reg_t'(int_count + 6'(field));
      FIELD_INT: return reg_t'(field);
      default:   return '0;
    endcase
  endfunction

  function automatic logic over_limit(field_e kind, logic [4:0] field, logic [5:0] int_count,
                                      logic [5:0] fp_count);
    unique case (kind)
      FIELD_INT: return 6'(field) >= int_count;
      FIELD_FP:  return 6'(field) >= fp_count;
      default:   return 1'b0;
    endcase
  endfunction

  assign rd_num = map_reg(rd_kind, rd_field, nx);
  assign rs1_num = map_reg(rs1_kind, rs1_field, nx);
  assign rs2_num = map_reg(rs2_kind, rs2_field, nx);
  assign rs3_num = map_reg(rs3_kind, rs3_source, nx);
  assign rd_over = over_limit(rd_kind, rd_field, nx, nf);
  assign rs1_over = over_limit(rs1_kind, rs1_field, nx, nf);
  assign rs2_over = over_limit(rs2_kind, rs2_field, nx, nf);
  assign rs3_over = over_limit(rs3_kind, rs3_source, nx, nf);

  // DEAD names its registers in rd, rs1 and rs2, with FP flags in funct7
  assign dead_field = {rs2_field, rs1_field, rd_field};
  assign dead_fp = funct7[2:0];

  for (genvar i = 0; i < 3; i++) begin : g_dead
    assign dead_use[i] = base.dead && (dead_fp[i] || (dead_field[i] != 5'd0));
    assign dead_num[i] = map_reg(dead_fp[i] ? FIELD_FP : FIELD_INT, dead_field[i], nx);
    assign dead_over[i] = dead_use[i] && over_limit(
        dead_fp[i] ? FIELD_FP : FIELD_INT, dead_field[i], nx, nf
    );
  end

  // Final uop
  logic legal;

  assign legal = valid && !fetch_err && !rd_over && !rs1_over && !rs2_over && !rs3_over
    && (dead_over == 3'b000);

  always_comb begin
    uop = '0;
    uop.unit = UNIT_ALU;
    uop.op = 6'(ALU_NOP);
    uop.pc = pc;
    uop.illegal = !legal;

    if (legal) begin
      uop = base;
      uop.pc = pc;
      uop.rd = rd_num;
      uop.rs1 = rs1_num;
      uop.rs2 = rs2_num;
      uop.rs3 = rs3_num;
      uop.rd_en = (rd_kind == FIELD_FP) || ((rd_kind == FIELD_INT) && (rd_field != 5'd0));
      uop.rd_fp = (rd_kind == FIELD_FP);
      uop.rs1_en = (rs1_kind == FIELD_FP) || ((rs1_kind == FIELD_INT) && (rs1_field != 5'd0));
      uop.rs2_en = (rs2_kind == FIELD_FP) || ((rs2_kind == FIELD_INT) && (rs2_field != 5'd0));
      uop.rs3_en = (rs3_kind == FIELD_FP) || ((rs3_kind == FIELD_INT) && (rs3_source != 5'd0));

      // Thread-index selectors read the packed indices in the hidden register
      if ((opcode == OPC_CUSTOM0) && (funct3 == SIMT_F3_GETID)
          && (instr[23:20] <= 4'(ID_TID_Z))) begin
        uop.rs1 = reg_t'(HIDDEN_REG);
        uop.rs1_en = 1'b1;
      end

      // DEAD reads nothing, its registers only feed the scoreboard
      if (base.dead) begin
        uop.rs1 = dead_num[0];
        uop.rs2 = dead_num[1];
        uop.rs3 = dead_num[2];
        uop.dead_en = dead_use;
      end
    end
  end

endmodule
