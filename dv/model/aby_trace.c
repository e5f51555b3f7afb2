/* One thread of a single-thread kernel on the reference model, with its registers before every instruction */
#include <stdio.h>
#include <stdlib.h>

#include "aby_case.h"

#define STEP_LIMIT 1000000

static void print_state(const aby_warp_t *w) {
  printf("pc=%08x", w->pc);
  for (int r = 1; r < 32; r++) printf(" x%d=%08x", r, w->xreg[r][0]);
  for (int r = 0; r < 32; r++) printf(" f%d=%08x", r, w->freg[r][0]);
  printf(" fcsr=%08x\n", (uint32_t)(w->frm[0] << 5 | w->fflags[0]));
}

int main(int argc, char **argv) {
  if (argc < 5) {
    printf("usage: %s case.cfg program.elf START END\n", argv[0]);
    return 2;
  }
  uint32_t start = (uint32_t)strtoul(argv[3], NULL, 0);
  uint32_t end = (uint32_t)strtoul(argv[4], NULL, 0);
  aby_case_t cs;
  aby_mem_t *mem = aby_mem_new();
  if (aby_case_load(&cs, argv[1], argv[2], mem) || cs.launches < 1) {
    printf("FAIL trace: %s does not load\n", argv[2]);
    return 1;
  }
  static aby_model_t model;
  aby_model_init(&model, mem);
  aby_kdesc_t desc = cs.launch[0].desc;
  desc.pc = cs.entry;
  aby_model_start_kernel(&model, &desc);
  uint32_t id[3] = {0, 0, 0};
  aby_model_start_cta(&model, 0, id);
  aby_model_launch_warp(&model, 0, 0, 0, desc.pc, 1);

  /* registers are compared from START on, after the program has cleared them */
  aby_warp_t *w = &model.warp[0];
  int tracing = 0;
  for (int step = 0; step < STEP_LIMIT; step++) {
    if (w->pc == start) tracing = 1;
    if (tracing) print_state(w);
    if (w->pc == end) return 0;
    aby_result_t r;
    aby_model_step(&model, 0, &r);
    if (r.status != ABY_STEP_OK) {
      printf("FAIL trace: pc 0x%08x insn 0x%08x status %d cause %d %s\n", r.pc, r.insn, r.status,
             r.fault_cause, r.message);
      return 1;
    }
  }
  printf("FAIL trace: no end after %d instructions\n", STEP_LIMIT);
  return 1;
}
