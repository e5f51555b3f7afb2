/* Control-flow and memory fault rules and undefined shared memory, one warp at a time */
#include <stdio.h>
#include <string.h>

#include "aby_model.h"

#define BASE 0x10000000u
#define ALL 0xFFFFFFFFu

static aby_model_t model;
static aby_mem_t *mem;
static int errors;
static int checks;

static void expect(int ok, const char *what) {
  checks++;
  if (ok) return;
  errors++;
  printf("rules: %s\n", what);
}

static uint32_t b_type(int imm, int rs2, int rs1, int f3) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 12) & 1) << 31 | ((u >> 5) & 0x3F) << 25 | (uint32_t)rs2 << 20 |
         (uint32_t)rs1 << 15 | (uint32_t)f3 << 12 | ((u >> 1) & 0xF) << 8 | ((u >> 11) & 1) << 7 |
         0x63;
}

static uint32_t j_type(int imm, int rd) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 20) & 1) << 31 | ((u >> 1) & 0x3FF) << 21 | ((u >> 11) & 1) << 20 |
         ((u >> 12) & 0xFF) << 12 | (uint32_t)rd << 7 | 0x6F;
}

static uint32_t i_type(int imm, int rs1, int f3, int rd, int opcode) {
  return (uint32_t)(imm & 0xFFF) << 20 | (uint32_t)rs1 << 15 | (uint32_t)f3 << 12 |
         (uint32_t)rd << 7 | (uint32_t)opcode;
}

static uint32_t s_type(int imm, int rs2, int rs1, int f3) {
  uint32_t u = (uint32_t)imm;
  return ((u >> 5) & 0x7F) << 25 | (uint32_t)rs2 << 20 | (uint32_t)rs1 << 15 |
         (uint32_t)f3 << 12 | (u & 0x1F) << 7 | 0x23;
}

#define SYNC i_type(0, 0, 1, 0, 0x0B)

/* A fresh kernel with one CTA and one warp at BASE running the given program */
static aby_warp_t *start(const uint32_t *program, int words, uint32_t mask) {
  if (mem) aby_mem_free(mem);
  mem = aby_mem_new();
  aby_model_init(&model, mem);
  for (int i = 0; i < words; i++) aby_mem_write32(mem, BASE + 4u * (uint32_t)i, program[i]);
  aby_kdesc_t desc = {.pc = BASE, .grid = {1, 1, 1}, .cta = {32, 1, 1}, .nx = 16, .nf = 8,
                      .smem = 256, .glob_base = BASE, .glob_limit = BASE + 0x10000u};
  aby_model_start_kernel(&model, &desc);
  uint32_t id[3] = {0, 0, 0};
  aby_model_start_cta(&model, 0, id);
  aby_model_launch_warp(&model, 0, 0, 0, BASE, mask);
  return &model.warp[0];
}

static void set_x(int reg, uint32_t (*value)(int lane)) {
  uint32_t v[32];
  for (int lane = 0; lane < 32; lane++) v[lane] = value(lane);
  aby_model_set_reg(&model, 0, reg, ALL, v);
}

static uint32_t one_from_lane5(int lane) { return lane >= 5; }
static uint32_t jump_split(int lane) { return BASE + 0x40u + (lane >= 16 ? 2u : 0u); }
static uint32_t odd_target(int lane) { (void)lane; return BASE + 0x41u; }
static uint32_t old_link(int lane) { return 0x100u + (uint32_t)lane; }
static uint32_t lane_word(int lane) { return 4u * (uint32_t)lane; }

static int is_fault(const aby_result_t *r, int cause, int lane) {
  return r->status == ABY_STEP_FAULT && r->fault_cause == cause && r->fault_lane == lane;
}

static void branches(void) {
  aby_result_t r;

  /* taken by lanes 5 and up, target PC + 6 */
  uint32_t branch[] = {b_type(6, 0, 1, 1)};
  aby_warp_t *w = start(branch, 1, ALL);
  set_x(1, one_from_lane5);
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 5), "divergent branch to PC + 6 faults in lane 5");
  expect(w->pc == BASE && w->active == ALL && w->depth == 0,
         "faulting branch leaves PC, mask and stack alone");
  expect(model.first_fault_pc == BASE, "fault record holds the branch PC");

  /* the same branch taken by no lane */
  w = start(branch, 1, ALL);
  aby_model_step(&model, 0, &r);
  expect(r.status == ABY_STEP_OK && w->pc == BASE + 4, "untaken branch to PC + 6 falls through");

  /* a full stack and a misaligned target */
  w = start(branch, 1, ALL);
  set_x(1, one_from_lane5);
  w->depth = ABY_STACK_DEPTH;
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 5), "misaligned target reported ahead of stack overflow");

  /* JAL to PC + 6 with x1 as link */
  uint32_t jal[] = {j_type(6, 1)};
  w = start(jal, 1, 0xFFFFFFF0u);
  set_x(1, old_link);
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 4), "JAL to PC + 6 faults in the lowest active lane");
  expect(w->xreg[1][4] == old_link(4) && w->pc == BASE, "faulting JAL writes no link");
}

static void jalr(void) {
  aby_result_t r;

  /* lanes 16 and up jump to target + 2; the SYNC at the target sends them back to the JALR */
  uint32_t program[17] = {i_type(0, 2, 0, 1, 0x67)};
  program[16] = SYNC;
  aby_warp_t *w = start(program, 17, ALL);
  set_x(1, old_link);
  set_x(2, jump_split);
  aby_model_step(&model, 0, &r);
  expect(r.status == ABY_STEP_OK && w->active == 0x0000FFFFu && w->pc == BASE + 0x40u,
         "aligned group of a divergent JALR jumps");
  expect(r.wr_mask == 0x0000FFFFu && w->xreg[1][0] == BASE + 4 && w->xreg[1][16] == old_link(16),
         "divergent JALR links only the jumping group");
  aby_model_step(&model, 0, &r);
  expect(w->pc == BASE && w->active == 0xFFFF0000u, "SYNC returns the other group to the JALR");
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 16), "second group faults on its misaligned target");
  expect(w->xreg[1][16] == old_link(16), "faulting JALR writes no link");

  /* bit 0 of a JALR target is dropped, so an odd target is aligned */
  w = start(program, 17, ALL);
  set_x(2, odd_target);
  aby_model_step(&model, 0, &r);
  expect(r.status == ABY_STEP_OK && w->pc == BASE + 0x40u, "JALR to target + 1 jumps");
}

static void memory(void) {
  aby_result_t r;

  /* lw from x1 + 254: lane 0 is misaligned inside the window, lane 1 is also beyond the
     256-byte shared size */
  uint32_t load[] = {i_type(254, 1, 2, 3, 0x03)};
  aby_warp_t *w = start(load, 1, 0x2u);
  set_x(1, lane_word);
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 1), "misaligned and out-of-window lane is misaligned");

  /* a global address below the window and misaligned */
  uint32_t global[] = {i_type(0, 1, 2, 3, 0x03)};
  w = start(global, 1, 0x1u);
  uint32_t below[32] = {0x0FFFFFF2u};
  aby_model_set_reg(&model, 0, 1, 0x1u, below);
  aby_model_step(&model, 0, &r);
  expect(is_fault(&r, ABY_F_MISALIGNED, 0), "global lane below the window and misaligned");
  (void)w;
}

static void shared(void) {
  aby_result_t r;

  /* lw, sw, lw, sb, lw on lane * 4 */
  uint32_t program[] = {i_type(0, 1, 2, 3, 0x03), s_type(0, 1, 1, 2), i_type(0, 1, 2, 4, 0x03),
                        s_type(128, 1, 1, 0), i_type(128, 1, 2, 5, 0x03)};
  aby_warp_t *w = start(program, 5, ALL);
  set_x(1, lane_word);
  aby_model_step(&model, 0, &r);
  expect(r.undefined == ALL, "shared load before any store is undefined");
  aby_model_step(&model, 0, &r);
  aby_model_step(&model, 0, &r);
  expect(r.undefined == 0 && w->xreg[4][7] == 28, "shared load after the CTA's store is defined");
  aby_model_step(&model, 0, &r);
  aby_model_step(&model, 0, &r);
  expect(r.undefined == ALL, "word with one stored byte is undefined");

  /* a new CTA in the same slot starts undefined again */
  uint32_t id[3] = {1, 0, 0};
  aby_model_end_cta(&model, 0);
  aby_model_start_cta(&model, 0, id);
  aby_model_launch_warp(&model, 0, 0, 0, BASE + 8, ALL);
  set_x(1, lane_word);
  aby_model_step(&model, 0, &r);
  expect(r.undefined == ALL, "shared memory of the previous CTA is undefined");
}

int main(void) {
  branches();
  jalr();
  memory();
  shared();
  aby_mem_free(mem);
  if (errors) {
    printf("FAIL model rules: %d of %d\n", errors, checks);
    return 1;
  }
  printf("PASS model rules: %d checks\n", checks);
  return 0;
}
