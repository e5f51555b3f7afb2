/* Expected memory of a gate-level run, from the reference model run on its own */
#include <stdio.h>
#include <stdlib.h>

#include "aby_case.h"

const aby_mem_t *tb_l2_memory(void);
int aby_gate_model_check(const char *cfg, const char *elf);

#define STEP_LIMIT 50000000ull

/* A netlist has no retire monitor, so only the final memory can be compared.
   We run the CTAs one after another, which gives the same memory as any
   interleaving for kernels whose CTAs do not share data. */
static int run_kernel(aby_model_t *model, const aby_kdesc_t *desc, unsigned long long *steps) {
  aby_model_start_kernel(model, desc);
  int warps = aby_model_warps_per_cta(desc);
  uint32_t threads = desc->cta[0] * desc->cta[1] * desc->cta[2];
  uint32_t ctas = desc->grid[0] * desc->grid[1] * desc->grid[2];

  for (uint32_t cta = 0; cta < ctas; cta++) {
    uint32_t id[3] = {cta % desc->grid[0], (cta / desc->grid[0]) % desc->grid[1],
                      cta / (desc->grid[0] * desc->grid[1])};
    aby_model_start_cta(model, 0, id);
    for (int i = 0; i < warps; i++) {
      uint32_t left = threads - 32u * (uint32_t)i;
      uint32_t mask = left >= 32 ? 0xFFFFFFFFu : (1u << left) - 1;
      aby_model_launch_warp(model, i, 0, i, desc->pc, mask);
    }

    while (!aby_model_cta_done(model, 0)) {
      int stepped = 0;
      for (int w = 0; w < warps; w++) {
        aby_warp_t *wp = &model->warp[w];
        if (!wp->valid || wp->ended || wp->at_barrier || model->cta[0].killed) continue;
        aby_result_t result;
        aby_model_step(model, w, &result);
        stepped++;
        (*steps)++;
        if (result.status == ABY_STEP_PROGRAM_ERROR) {
          printf("model: program error in warp %d at pc 0x%08x: %s\n", w, result.pc,
                 result.message);
          return -1;
        }
      }
      if (!stepped) {
        printf("model: no warp of CTA %u can step\n", cta);
        return -1;
      }
      if (*steps > STEP_LIMIT) {
        printf("model: step limit reached\n");
        return -1;
      }
    }
    aby_model_end_cta(model, 0);
  }
  return 0;
}

/* Returns the number of problems found: model errors, words that differ from
   the model, and kernel outputs that differ from plain C */
int aby_gate_model_check(const char *cfg, const char *elf) {
  static aby_case_t cs;
  static aby_model_t model;
  aby_mem_t *initial = aby_mem_new();
  aby_mem_t *expect = aby_mem_new();
  unsigned long long steps = 0;
  int problems = 0;

  if (aby_case_load(&cs, cfg, elf, initial)) {
    printf("model: case %s does not load\n", cfg);
    problems = 1;
  }
  aby_mem_copy(expect, initial);
  aby_model_init(&model, expect);
  for (int i = 0; i < cs.launches && !problems; i++) {
    if (cs.launch[i].expect_result) continue;
    if (run_kernel(&model, &cs.launch[i].desc, &steps)) problems = 1;
  }
  if (!problems && steps == 0) {
    printf("model: no instruction ran\n");
    problems = 1;
  }
  if (!problems && model.first_fault_cause != 0) {
    printf("model: fault cause %d at pc 0x%08x\n", model.first_fault_cause, model.first_fault_pc);
    problems = 1;
  }

  if (!problems) {
    int differences = aby_mem_compare(expect, tb_l2_memory(), 10);
    if (differences) printf("final memory: %d words differ from the model\n", differences);
    problems += differences;
    problems += aby_golden_check(&cs, initial, tb_l2_memory());
    printf("model: %llu warp instructions\n", steps);
  }

  aby_mem_free(initial);
  aby_mem_free(expect);
  return problems;
}
