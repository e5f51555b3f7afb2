/* Illegal-encoding decisions of the model against the instruction set tables */
#include <stdio.h>

#include "aby_model.h"

typedef struct {
  uint32_t insn;
  int illegal;
  const char *what;
} case_t;

static uint32_t r_type(int f7, int rs2, int rs1, int f3, int rd, int opcode) {
  return (uint32_t)f7 << 25 | (uint32_t)rs2 << 20 | (uint32_t)rs1 << 15 | (uint32_t)f3 << 12 |
         (uint32_t)rd << 7 | (uint32_t)opcode;
}

static uint32_t i_type(int imm, int rs1, int f3, int rd, int opcode) {
  return (uint32_t)(imm & 0xFFF) << 20 | (uint32_t)rs1 << 15 | (uint32_t)f3 << 12 |
         (uint32_t)rd << 7 | (uint32_t)opcode;
}

int main(void) {
  /* the kernel gives 16 integer and 8 FP registers */
  const case_t cases[] = {
      {i_type(0, 0, 0, 0, 0x73), 1, "ECALL"},
      {i_type(1, 0, 0, 0, 0x73), 1, "EBREAK"},
      {i_type(0x105, 0, 0, 0, 0x73), 1, "WFI"},
      {i_type(0, 0, 1, 0, 0x0F), 1, "FENCE.I"},
      {i_type(0x0FF, 0, 0, 0, 0x0F), 0, "FENCE"},
      {i_type(0x001, 5, 1, 6, 0x73), 0, "CSRRW fflags"},
      {i_type(0x002, 0, 6, 6, 0x73), 0, "CSRRSI frm"},
      {i_type(0x003, 5, 3, 6, 0x73), 0, "CSRRC fcsr"},
      {i_type(0x300, 5, 1, 6, 0x73), 1, "CSRRW mstatus"},
      {i_type(0xC00, 0, 2, 6, 0x73), 1, "CSRRS cycle"},
      {r_type(0x00, 2, 1, 5, 3, 0x53), 1, "FADD.S rm 5"},
      {r_type(0x00, 2, 1, 6, 3, 0x53), 1, "FADD.S rm 6"},
      {r_type(0x00, 2, 1, 7, 3, 0x53), 0, "FADD.S dynamic"},
      {r_type(0x00, 2, 1, 4, 3, 0x53), 0, "FADD.S rmm"},
      {r_type(0x01, 2, 1, 0, 3, 0x53), 1, "FADD.D"},
      {r_type(0x10, 2, 1, 3, 3, 0x53), 1, "FSGNJ funct3 3"},
      {r_type(0x2C, 1, 1, 0, 3, 0x53), 1, "FSQRT rs2 1"},
      {r_type(0x02 << 2, 0, 6, 2, 5, 0x2F), 1, "LR.W"},
      {r_type(0x03 << 2, 7, 6, 2, 5, 0x2F), 1, "SC.W"},
      {r_type(0x00 << 2, 7, 6, 3, 5, 0x2F), 1, "AMOADD.D"},
      {r_type(0x00 << 2 | 3, 7, 6, 2, 5, 0x2F), 0, "AMOADD.W aq rl"},
      {r_type(0x05 << 2, 7, 6, 2, 5, 0x2F), 0, "AMOCAS.W"},
      {r_type(0x06 << 2, 7, 6, 2, 5, 0x2F), 1, "AMO funct5 00110"},
      {i_type(0, 0, 7, 0, 0x0B), 1, "custom-0 funct3 7"},
      {i_type(0, 0, 1, 0, 0x0B), 0, "SYNC"},
      {i_type(4, 0, 1, 0, 0x0B), 1, "SYNC with an immediate"},
      {i_type(0, 3, 1, 0, 0x0B), 1, "SYNC with rs1"},
      {i_type(0, 5, 2, 0, 0x0B), 0, "PRED x5"},
      {i_type(0, 5, 2, 1, 0x0B), 1, "PRED with rd"},
      {i_type(0, 20, 2, 0, 0x0B), 1, "PRED x20 beyond NX"},
      {i_type(0, 0, 3, 0, 0x0B), 0, "BAR"},
      {i_type(0, 0, 4, 0, 0x0B), 0, "EXIT"},
      {i_type(0, 0, 4, 2, 0x0B), 1, "EXIT with rd"},
      {i_type(14, 0, 5, 5, 0x0B), 0, "GETID arg"},
      {i_type(15, 0, 5, 5, 0x0B), 1, "GETID 15"},
      {i_type(0x13, 0, 5, 5, 0x0B), 1, "GETID imm[11:4]"},
      {i_type(3, 2, 5, 5, 0x0B), 1, "GETID rs1"},
      {r_type(0x00, 6, 5, 6, 0, 0x0B), 0, "DEAD x0 x5 x6"},
      {r_type(0x07, 7, 6, 6, 5, 0x0B), 0, "DEAD f5 f6 f7"},
      {r_type(0x07, 9, 6, 6, 5, 0x0B), 1, "DEAD f9 beyond NF"},
      {r_type(0x01, 0, 0, 6, 0, 0x0B), 0, "DEAD f0"},
      {r_type(0x08, 6, 5, 6, 0, 0x0B), 1, "DEAD funct7 bit 3"},
      {r_type(0x00, 0, 1, 0, 2, 0x2B), 0, "FRCP.S"},
      {r_type(0x03, 0, 1, 0, 2, 0x2B), 0, "FEXP2.S"},
      {r_type(0x04, 0, 1, 0, 2, 0x2B), 1, "SFU funct7 4"},
      {r_type(0x00, 1, 1, 0, 2, 0x2B), 1, "SFU rs2 1"},
      {r_type(0x00, 0, 1, 1, 2, 0x2B), 1, "SFU funct3 1"},
      {r_type(0x00, 0, 1, 0, 9, 0x2B), 1, "SFU rd f9 beyond NF"},
      {r_type(0x00, 2, 1, 0, 16, 0x33), 1, "ADD x16 beyond NX"},
      {r_type(0x00, 17, 1, 0, 3, 0x33), 1, "ADD rs2 x17 beyond NX"},
      {r_type(0x00, 2, 1, 0, 15, 0x33), 0, "ADD x15"},
      {r_type(0x20, 2, 1, 1, 3, 0x33), 1, "SLL funct7 0100000"},
      {r_type(0x01, 2, 1, 4, 3, 0x33), 0, "DIV"},
      {i_type(0x400, 1, 5, 3, 0x13), 0, "SRAI"},
      {i_type(0x401, 1, 1, 3, 0x13), 1, "SLLI shamt bit 5"},
      {i_type(0, 1, 3, 3, 0x03), 1, "LD"},
      {i_type(0, 1, 6, 3, 0x03), 1, "LWU"},
      {i_type(0, 1, 3, 3, 0x07), 1, "FLD"},
      {i_type(0, 1, 2, 9, 0x07), 1, "FLW f9 beyond NF"},
      {i_type(0, 1, 2, 3, 0x67), 1, "JALR funct3 2"},
      {0x0000006F | 16u << 7, 1, "JAL x16 beyond NX"},
      {0x00000000, 1, "all zero"},
      {0xFFFFFFFF, 1, "all one"},
      {0x0000007B, 1, "custom-3"},
  };
  int errors = 0;
  int total = 0;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    aby_mem_t *mem = aby_mem_new();
    static aby_model_t model;
    aby_model_init(&model, mem);
    aby_kdesc_t desc = {.pc = 0x10000000u, .grid = {1, 1, 1}, .cta = {32, 1, 1}, .nx = 16,
                        .nf = 8, .smem = 1024, .glob_base = 0x10000000u,
                        .glob_limit = 0x10100000u};
    uint32_t insn = cases[i].insn;
    int expect = cases[i].illegal;
    aby_mem_write32(mem, desc.pc, insn);
    aby_model_start_kernel(&model, &desc);
    uint32_t id[3] = {0, 0, 0};
    aby_model_start_cta(&model, 0, id);
    aby_model_launch_warp(&model, 0, 0, 0, desc.pc, 0xFFFFFFFFu);
    aby_result_t r;
    aby_model_step(&model, 0, &r);
    int seen = r.status == ABY_STEP_FAULT && r.fault_cause == ABY_F_ILLEGAL;
    total++;
    if (seen != expect) {
      errors++;
      printf("decode %s (0x%08x): expected %s, model %s\n", cases[i].what, insn,
             expect ? "illegal" : "legal", seen ? "illegal" : "legal");
    }
    aby_model_end_cta(&model, 0);
    aby_mem_free(mem);
  }
  if (errors) {
    printf("FAIL model decode: %d of %d\n", errors, total);
    return 1;
  }
  printf("PASS model decode: %d encodings\n", total);
  return 0;
}
