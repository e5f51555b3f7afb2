// Reference decoder for the fetch testbench, table-driven from the instruction
// set document and independent of the RTL decoder's structure
package tb_fetch_ref_pkg;
  import aby_pkg::*;

  // Operand layouts
  typedef enum int {
    FMT_U,
    FMT_J,
    FMT_I,
    FMT_SHIFT,
    FMT_B,
    FMT_S,
    FMT_R,
    FMT_NONE,
    FMT_CSR,
    FMT_CSRI,
    FMT_FLW,
    FMT_FSW,
    FMT_R4,
    FMT_FFF,
    FMT_FF,
    FMT_XFF,
    FMT_XF,
    FMT_FX,
    FMT_AMO,
    FMT_CAS,
    FMT_SSY,
    FMT_PRED,
    FMT_GETID,
    FMT_DEAD
  } fmt_e;

  // Reasons an encoding is illegal, for coverage
  typedef enum int {
    WHY_LEGAL,
    WHY_LR_SC,
    WHY_ECALL,
    WHY_EBREAK,
    WHY_FENCE_I,
    WHY_CSR,
    WHY_RM,
    WHY_SIMT_F3,
    WHY_GETID_SEL,
    WHY_X_LIMIT,
    WHY_F_LIMIT,
    WHY_FETCH_ERR,
    WHY_OTHER,
    WHY_COUNT
  } why_e;

  typedef struct {
    logic [31:0] mask;
    logic [31:0] match;
    unit_e unit;
    int op;
    fmt_e fmt;
    bit has_rm;
    bit ctrl;
    bit mem;
  } pattern_t;

  function automatic pattern_t p(logic [31:0] mask, logic [31:0] match, unit_e unit, int op,
                                 fmt_e fmt, bit has_rm = 0, bit ctrl = 0, bit mem = 0);
    pattern_t r;
    r.mask = mask;
    r.match = match;
    r.unit = unit;
    r.op = op;
    r.fmt = fmt;
    r.has_rm = has_rm;
    r.ctrl = ctrl;
    r.mem = mem;
    return r;
  endfunction

  function automatic void table_get(output pattern_t table_out[$]);
    table_out = {};
    // RV32I
    table_out.push_back(p(32'h0000007f, 32'h00000037, UNIT_ALU, ALU_LUI, FMT_U));
    table_out.push_back(p(32'h0000007f, 32'h00000017, UNIT_ALU, ALU_AUIPC, FMT_U));
    table_out.push_back(p(32'h0000007f, 32'h0000006f, UNIT_ALU, ALU_JAL, FMT_J, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00000067, UNIT_ALU, ALU_JALR, FMT_I, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00000063, UNIT_ALU, ALU_BEQ, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00001063, UNIT_ALU, ALU_BNE, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00004063, UNIT_ALU, ALU_BLT, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00005063, UNIT_ALU, ALU_BGE, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00006063, UNIT_ALU, ALU_BLTU, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00007063, UNIT_ALU, ALU_BGEU, FMT_B, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00000003, UNIT_LSU, LSU_LB, FMT_I, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00001003, UNIT_LSU, LSU_LH, FMT_I, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00002003, UNIT_LSU, LSU_LW, FMT_I, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00004003, UNIT_LSU, LSU_LBU, FMT_I, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00005003, UNIT_LSU, LSU_LHU, FMT_I, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00000023, UNIT_LSU, LSU_SB, FMT_S, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00001023, UNIT_LSU, LSU_SH, FMT_S, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00002023, UNIT_LSU, LSU_SW, FMT_S, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00000013, UNIT_ALU, ALU_ADD, FMT_I));
    table_out.push_back(p(32'h0000707f, 32'h00002013, UNIT_ALU, ALU_SLT, FMT_I));
    table_out.push_back(p(32'h0000707f, 32'h00003013, UNIT_ALU, ALU_SLTU, FMT_I));
    table_out.push_back(p(32'h0000707f, 32'h00004013, UNIT_ALU, ALU_XOR, FMT_I));
    table_out.push_back(p(32'h0000707f, 32'h00006013, UNIT_ALU, ALU_OR, FMT_I));
    table_out.push_back(p(32'h0000707f, 32'h00007013, UNIT_ALU, ALU_AND, FMT_I));
    table_out.push_back(p(32'hfe00707f, 32'h00001013, UNIT_ALU, ALU_SLL, FMT_SHIFT));
    table_out.push_back(p(32'hfe00707f, 32'h00005013, UNIT_ALU, ALU_SRL, FMT_SHIFT));
    table_out.push_back(p(32'hfe00707f, 32'h40005013, UNIT_ALU, ALU_SRA, FMT_SHIFT));
    table_out.push_back(p(32'hfe00707f, 32'h00000033, UNIT_ALU, ALU_ADD, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h40000033, UNIT_ALU, ALU_SUB, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00001033, UNIT_ALU, ALU_SLL, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00002033, UNIT_ALU, ALU_SLT, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00003033, UNIT_ALU, ALU_SLTU, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00004033, UNIT_ALU, ALU_XOR, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00005033, UNIT_ALU, ALU_SRL, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h40005033, UNIT_ALU, ALU_SRA, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00006033, UNIT_ALU, ALU_OR, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h00007033, UNIT_ALU, ALU_AND, FMT_R));
    table_out.push_back(p(32'h0000707f, 32'h0000000f, UNIT_LSU, LSU_FENCE, FMT_NONE, 0, 0, 1));
    // M
    table_out.push_back(p(32'hfe00707f, 32'h02000033, UNIT_ALU, ALU_MUL, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02001033, UNIT_ALU, ALU_MULH, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02002033, UNIT_ALU, ALU_MULHSU, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02003033, UNIT_ALU, ALU_MULHU, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02004033, UNIT_DIV, DIV_DIV, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02005033, UNIT_DIV, DIV_DIVU, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02006033, UNIT_DIV, DIV_REM, FMT_R));
    table_out.push_back(p(32'hfe00707f, 32'h02007033, UNIT_DIV, DIV_REMU, FMT_R));
    // Zicsr, fcsr only (checked separately)
    table_out.push_back(p(32'h0000707f, 32'h00001073, UNIT_FPU, FPU_CSRRW, FMT_CSR));
    table_out.push_back(p(32'h0000707f, 32'h00002073, UNIT_FPU, FPU_CSRRS, FMT_CSR));
    table_out.push_back(p(32'h0000707f, 32'h00003073, UNIT_FPU, FPU_CSRRC, FMT_CSR));
    table_out.push_back(p(32'h0000707f, 32'h00005073, UNIT_FPU, FPU_CSRRW, FMT_CSRI));
    table_out.push_back(p(32'h0000707f, 32'h00006073, UNIT_FPU, FPU_CSRRS, FMT_CSRI));
    table_out.push_back(p(32'h0000707f, 32'h00007073, UNIT_FPU, FPU_CSRRC, FMT_CSRI));
    // F
    table_out.push_back(p(32'h0000707f, 32'h00002007, UNIT_LSU, LSU_LW, FMT_FLW, 0, 0, 1));
    table_out.push_back(p(32'h0000707f, 32'h00002027, UNIT_LSU, LSU_SW, FMT_FSW, 0, 0, 1));
    table_out.push_back(p(32'h0600007f, 32'h00000043, UNIT_FPU, FPU_FMADD, FMT_R4, 1));
    table_out.push_back(p(32'h0600007f, 32'h00000047, UNIT_FPU, FPU_FMSUB, FMT_R4, 1));
    table_out.push_back(p(32'h0600007f, 32'h0000004b, UNIT_FPU, FPU_FNMSUB, FMT_R4, 1));
    table_out.push_back(p(32'h0600007f, 32'h0000004f, UNIT_FPU, FPU_FNMADD, FMT_R4, 1));
    table_out.push_back(p(32'hfe00007f, 32'h00000053, UNIT_FPU, FPU_FADD, FMT_FFF, 1));
    table_out.push_back(p(32'hfe00007f, 32'h08000053, UNIT_FPU, FPU_FSUB, FMT_FFF, 1));
    table_out.push_back(p(32'hfe00007f, 32'h10000053, UNIT_FPU, FPU_FMUL, FMT_FFF, 1));
    table_out.push_back(p(32'hfe00007f, 32'h18000053, UNIT_DIV, DIV_FDIV, FMT_FFF, 1));
    table_out.push_back(p(32'hfff0007f, 32'h58000053, UNIT_DIV, DIV_FSQRT, FMT_FF, 1));
    table_out.push_back(p(32'hfe00707f, 32'h20000053, UNIT_FPU, FPU_FSGNJ, FMT_FFF));
    table_out.push_back(p(32'hfe00707f, 32'h20001053, UNIT_FPU, FPU_FSGNJN, FMT_FFF));
    table_out.push_back(p(32'hfe00707f, 32'h20002053, UNIT_FPU, FPU_FSGNJX, FMT_FFF));
    table_out.push_back(p(32'hfe00707f, 32'h28000053, UNIT_FPU, FPU_FMIN, FMT_FFF));
    table_out.push_back(p(32'hfe00707f, 32'h28001053, UNIT_FPU, FPU_FMAX, FMT_FFF));
    table_out.push_back(p(32'hfff0007f, 32'hc0000053, UNIT_FPU, FPU_FCVT_W, FMT_XF, 1));
    table_out.push_back(p(32'hfff0007f, 32'hc0100053, UNIT_FPU, FPU_FCVT_WU, FMT_XF, 1));
    table_out.push_back(p(32'hfff0707f, 32'he0000053, UNIT_FPU, FPU_FMV_X_W, FMT_XF));
    table_out.push_back(p(32'hfff0707f, 32'he0001053, UNIT_FPU, FPU_FCLASS, FMT_XF));
    table_out.push_back(p(32'hfe00707f, 32'ha0002053, UNIT_FPU, FPU_FEQ, FMT_XFF));
    table_out.push_back(p(32'hfe00707f, 32'ha0001053, UNIT_FPU, FPU_FLT, FMT_XFF));
    table_out.push_back(p(32'hfe00707f, 32'ha0000053, UNIT_FPU, FPU_FLE, FMT_XFF));
    table_out.push_back(p(32'hfff0007f, 32'hd0000053, UNIT_FPU, FPU_FCVT_S_W, FMT_FX, 1));
    table_out.push_back(p(32'hfff0007f, 32'hd0100053, UNIT_FPU, FPU_FCVT_S_WU, FMT_FX, 1));
    table_out.push_back(p(32'hfff0707f, 32'hf0000053, UNIT_FPU, FPU_FMV_W_X, FMT_FX));
    // A, word width only, LR and SC excluded
    table_out.push_back(p(32'hf800707f, 32'h0000202f, UNIT_LSU, LSU_AMOADD, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h0800202f, UNIT_LSU, LSU_AMOSWAP, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h2000202f, UNIT_LSU, LSU_AMOXOR, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h4000202f, UNIT_LSU, LSU_AMOOR, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h6000202f, UNIT_LSU, LSU_AMOAND, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h8000202f, UNIT_LSU, LSU_AMOMIN, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'ha000202f, UNIT_LSU, LSU_AMOMAX, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'hc000202f, UNIT_LSU, LSU_AMOMINU, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'he000202f, UNIT_LSU, LSU_AMOMAXU, FMT_AMO, 0, 0, 1));
    table_out.push_back(p(32'hf800707f, 32'h2800202f, UNIT_LSU, LSU_AMOCAS, FMT_CAS, 0, 0, 1));
    // SIMT extension, custom-0
    table_out.push_back(p(32'h01fff07f, 32'h0000000b, UNIT_ALU, ALU_SSY, FMT_SSY, 0, 1));
    table_out.push_back(p(32'hffffffff, 32'h0000100b, UNIT_ALU, ALU_SYNC, FMT_NONE, 0, 1));
    table_out.push_back(p(32'hfff07fff, 32'h0000200b, UNIT_ALU, ALU_PRED, FMT_PRED, 0, 1));
    table_out.push_back(p(32'hffffffff, 32'h0000300b, UNIT_ALU, ALU_BAR, FMT_NONE, 0, 1));
    table_out.push_back(p(32'hffffffff, 32'h0000400b, UNIT_ALU, ALU_EXIT, FMT_NONE, 0, 1));
    table_out.push_back(p(32'hff0ff07f, 32'h0000500b, UNIT_ALU, ALU_GETID, FMT_GETID));
    table_out.push_back(p(32'hf000707f, 32'h0000600b, UNIT_ALU, ALU_NOP, FMT_DEAD));
    // Special functions, custom-1
    table_out.push_back(p(32'hfff0707f, 32'h0000002b, UNIT_FPU, FPU_FRCP, FMT_FF));
    table_out.push_back(p(32'hfff0707f, 32'h0200002b, UNIT_FPU, FPU_FRSQRT, FMT_FF));
    table_out.push_back(p(32'hfff0707f, 32'h0400002b, UNIT_FPU, FPU_FLOG2, FMT_FF));
    table_out.push_back(p(32'hfff0707f, 32'h0600002b, UNIT_FPU, FPU_FEXP2, FMT_FF));
  endfunction

  // Register field kinds
  typedef enum int {
    K_NONE,
    K_X,
    K_F
  } kind_e;

  function automatic logic [31:0] sext(logic [31:0] value, int bits);
    return 32'($signed(value << (32 - bits)) >>> (32 - bits));
  endfunction

  // Decode one instruction. Returns the expected uop and why it is illegal.
  function automatic uop_t ref_decode(input pattern_t table_in[$], input logic [31:0] ins,
                                      input logic [31:0] pc, input bit fetch_err, input int nx,
                                      input int nf, output why_e why);
    uop_t u;
    pattern_t hit;
    bit found;
    kind_e kd;
    kind_e k1;
    kind_e k2;
    kind_e k3;
    int f_rd;
    int f_rs1;
    int f_rs2;
    int f_rs3;
    int limit_x;
    int limit_f;
    bit over_x;
    bit over_f;
    logic [11:0] csr;
    logic [2:0] rm;

    why   = WHY_LEGAL;
    found = 0;
    foreach (table_in[i]) begin
      if (!found && ((ins & table_in[i].mask) == table_in[i].match)) begin
        hit   = table_in[i];
        found = 1;
      end
    end

    f_rd = int'(ins[11:7]);
    f_rs1 = int'(ins[19:15]);
    f_rs2 = int'(ins[24:20]);
    f_rs3 = int'(ins[31:27]);
    csr = ins[31:20];
    rm = ins[14:12];

    u = '0;
    u.pc = pc;
    u.unit = UNIT_ALU;
    u.op = 6'(ALU_NOP);

    // Classify the illegal encodings
    if (!found) begin
      if ((ins & 32'hf9f0707f) == 32'h1000202f || (ins & 32'hf800707f) == 32'h1800202f) begin
        why = WHY_LR_SC;
      end else if (ins == 32'h00000073) begin
        why = WHY_ECALL;
      end else if (ins == 32'h00100073) begin
        why = WHY_EBREAK;
      end else if ((ins & 32'h0000707f) == 32'h0000100f) begin
        why = WHY_FENCE_I;
      end else if ((ins & 32'h0000707f) == 32'h0000700b) begin
        why = WHY_SIMT_F3;
      end else if ((ins & 32'hfffff07f) == 32'h00f0500b) begin
        why = WHY_GETID_SEL;
      end else begin
        why = WHY_OTHER;
      end
    end else if ((hit.fmt == FMT_CSR || hit.fmt == FMT_CSRI) && (csr < 12'h001 || csr > 12'h003))
        begin
      why = WHY_CSR;
    end else if (hit.has_rm && (rm == 3'd5 || rm == 3'd6)) begin
      why = WHY_RM;
    end else if (hit.fmt == FMT_GETID && ins[23:20] == 4'hf) begin
      why = WHY_GETID_SEL;
    end

    // Register classes per format
    kd = K_NONE;
    k1 = K_NONE;
    k2 = K_NONE;
    k3 = K_NONE;
    if (found) begin
      case (hit.fmt)
        FMT_U, FMT_J, FMT_GETID: kd = K_X;
        FMT_I, FMT_SHIFT: begin
          kd = K_X;
          k1 = K_X;
        end
        FMT_B, FMT_S: begin
          k1 = K_X;
          k2 = K_X;
        end
        FMT_R, FMT_AMO: begin
          kd = K_X;
          k1 = K_X;
          k2 = K_X;
        end
        FMT_CAS: begin
          kd = K_X;
          k1 = K_X;
          k2 = K_X;
          k3 = K_X;
          f_rs3 = f_rd;
        end
        FMT_CSR: begin
          kd = K_X;
          k1 = K_X;
        end
        FMT_CSRI: kd = K_X;
        FMT_FLW: begin
          kd = K_F;
          k1 = K_X;
        end
        FMT_FSW: begin
          k1 = K_X;
          k2 = K_F;
        end
        FMT_R4: begin
          kd = K_F;
          k1 = K_F;
          k2 = K_F;
          k3 = K_F;
        end
        FMT_FFF: begin
          kd = K_F;
          k1 = K_F;
          k2 = K_F;
        end
        FMT_FF: begin
          kd = K_F;
          k1 = K_F;
        end
        FMT_XFF: begin
          kd = K_X;
          k1 = K_F;
          k2 = K_F;
        end
        FMT_XF: begin
          kd = K_X;
          k1 = K_F;
        end
        FMT_FX: begin
          kd = K_F;
          k1 = K_X;
        end
        FMT_PRED: k1 = K_X;
        FMT_DEAD: begin
          kd = ins[25] ? K_F : (f_rd != 0 ? K_X : K_NONE);
          k1 = ins[26] ? K_F : (f_rs1 != 0 ? K_X : K_NONE);
          k2 = ins[27] ? K_F : (f_rs2 != 0 ? K_X : K_NONE);
        end
        default: ;
      endcase
    end

    // Allocation limits
    over_x = (kd == K_X && f_rd >= nx) || (k1 == K_X && f_rs1 >= nx)
      || (k2 == K_X && f_rs2 >= nx) || (k3 == K_X && f_rs3 >= nx);
    over_f = (kd == K_F && f_rd >= nf) || (k1 == K_F && f_rs1 >= nf)
      || (k2 == K_F && f_rs2 >= nf) || (k3 == K_F && f_rs3 >= nf);
    if (why == WHY_LEGAL && over_x) begin
      why = WHY_X_LIMIT;
    end else if (why == WHY_LEGAL && over_f) begin
      why = WHY_F_LIMIT;
    end
    if (fetch_err) begin
      why = WHY_FETCH_ERR;
    end

    if (why != WHY_LEGAL) begin
      u.illegal = 1'b1;
      return u;
    end

    u.unit = hit.unit;
    u.op = 6'(hit.op);
    u.is_ctrl = hit.ctrl;
    u.is_mem = hit.mem;
    u.rm = hit.has_rm ? rm : 3'd0;

    // Register numbers: xi is i, fj is NX + j
    limit_x = nx;
    if (hit.fmt == FMT_DEAD) begin
      u.dead = 1'b1;
      u.rs1 = reg_t'(kd == K_F ? limit_x + f_rd : f_rd);
      u.rs2 = reg_t'(k1 == K_F ? limit_x + f_rs1 : f_rs1);
      u.rs3 = reg_t'(k2 == K_F ? limit_x + f_rs2 : f_rs2);
      u.dead_en = {k2 != K_NONE, k1 != K_NONE, kd != K_NONE};
      return u;
    end

    u.rd = reg_t'(kd == K_F ? limit_x + f_rd : (kd == K_X ? f_rd : 0));
    u.rs1 = reg_t'(k1 == K_F ? limit_x + f_rs1 : (k1 == K_X ? f_rs1 : 0));
    u.rs2 = reg_t'(k2 == K_F ? limit_x + f_rs2 : (k2 == K_X ? f_rs2 : 0));
    u.rs3 = reg_t'(k3 == K_F ? limit_x + f_rs3 : (k3 == K_X ? f_rs3 : 0));
    u.rd_en = (kd == K_F) || (kd == K_X && f_rd != 0);
    u.rd_fp = (kd == K_F);
    u.rs1_en = (k1 == K_F) || (k1 == K_X && f_rs1 != 0);
    u.rs2_en = (k2 == K_F) || (k2 == K_X && f_rs2 != 0);
    u.rs3_en = (k3 == K_F) || (k3 == K_X && f_rs3 != 0);

    // Immediates
    case (hit.fmt)
      FMT_U: u.imm = {ins[31:12], 12'h000};
      FMT_J: u.imm = sext({11'b0, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0}, 21);
      FMT_I, FMT_FLW: u.imm = sext({20'b0, ins[31:20]}, 12);
      FMT_SHIFT: u.imm = {27'b0, ins[24:20]};
      FMT_B, FMT_SSY: u.imm = sext({19'b0, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0}, 13);
      FMT_S, FMT_FSW: u.imm = sext({20'b0, ins[31:25], ins[11:7]}, 12);
      FMT_CSR: u.imm = {20'b0, csr};
      FMT_CSRI: u.imm = {15'b0, ins[19:15], csr};
      FMT_GETID: u.imm = {28'b0, ins[23:20]};
      default: u.imm = '0;
    endcase

    case (hit.fmt)
      FMT_U, FMT_J, FMT_I, FMT_SHIFT, FMT_S, FMT_FLW, FMT_FSW, FMT_AMO, FMT_CAS, FMT_CSRI,
          FMT_SSY, FMT_GETID:
      u.use_imm = 1'b1;
      default: u.use_imm = 1'b0;
    endcase

    if (hit.mem && hit.op != LSU_FENCE) begin
      u.size = ins[14:12];
    end
    u.is_csr  = (hit.fmt == FMT_CSR || hit.fmt == FMT_CSRI);
    u.fma_acc = (hit.fmt == FMT_R4) && (f_rd == f_rs3);

    // Thread-index reads take the hidden register
    if (hit.fmt == FMT_GETID && ins[23:20] <= 4'd2) begin
      u.rs1 = reg_t'(HIDDEN_REG);
      u.rs1_en = 1'b1;
    end
    return u;
  endfunction

endpackage
