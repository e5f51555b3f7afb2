/* Runs a case on the reference model alone and checks it against plain C */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_case.h"

#define STEP_LIMIT 50000000ull

static uint32_t state = 12345;

/* First read of the failing line of the case by each warp slot: lowest lane on it and PC */
static const aby_case_t *run_case;
static int line_lane[ABY_MAX_WARPS];
static uint32_t line_pc[ABY_MAX_WARPS];

static uint32_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
}

static int run_kernel(aby_model_t *model, const aby_kdesc_t *desc, uint64_t *steps) {
  aby_model_start_kernel(model, desc);
  int warps = aby_model_warps_per_cta(desc);
  uint32_t threads = desc->cta[0] * desc->cta[1] * desc->cta[2];
  int slots = ABY_MAX_WARPS / warps;
  if (slots > 4) slots = 4;
  uint32_t ctas = desc->grid[0] * desc->grid[1] * desc->grid[2];
  uint32_t next_cta = 0;
  int resident[4] = {0, 0, 0, 0};
  for (;;) {
    for (int s = 0; s < slots; s++) {
      if (resident[s] || next_cta >= ctas) continue;
      uint32_t id[3] = {next_cta % desc->grid[0], (next_cta / desc->grid[0]) % desc->grid[1],
                        next_cta / (desc->grid[0] * desc->grid[1])};
      aby_model_start_cta(model, s, id);
      for (int i = 0; i < warps; i++) {
        uint32_t left = threads - 32u * (uint32_t)i;
        uint32_t mask = left >= 32 ? 0xFFFFFFFFu : (1u << left) - 1;
        aby_model_launch_warp(model, s * warps + i, s, i, desc->pc, mask);
      }
      resident[s] = 1;
      next_cta++;
    }
    int any_resident = 0;
    for (int s = 0; s < slots; s++) any_resident |= resident[s];
    if (!any_resident) return 0;

    /* one instruction for each runnable warp, in a shuffled order */
    int order[ABY_MAX_WARPS];
    int count = 0;
    for (int w = 0; w < slots * warps; w++) {
      aby_warp_t *wp = &model->warp[w];
      if (wp->valid && !wp->ended && !wp->at_barrier && !model->cta[wp->cta].killed)
        order[count++] = w;
    }
    for (int i = count - 1; i > 0; i--) {
      int j = (int)(next_random() % (uint32_t)(i + 1));
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    }
    for (int i = 0; i < count; i++) {
      aby_result_t r;
      aby_warp_t *wp = &model->warp[order[i]];
      if (!wp->valid || wp->ended || wp->at_barrier || model->cta[wp->cta].killed) continue;
      aby_model_step(model, order[i], &r);
      (*steps)++;
      if (run_case->read_error_line_set && r.status == ABY_STEP_OK && line_lane[order[i]] < 0) {
        line_lane[order[i]] = aby_line_lowest_lane(&r, run_case->read_error_line);
        line_pc[order[i]] = r.pc;
      }
      if (r.status == ABY_STEP_PROGRAM_ERROR) {
        printf("program error: warp %d pc 0x%08x: %s\n", order[i], r.pc, r.message);
        return -1;
      }
    }
    int progress = count > 0;
    for (int s = 0; s < slots; s++) {
      if (resident[s] && aby_model_cta_done(model, s)) {
        aby_model_end_cta(model, s);
        resident[s] = 0;
        progress = 1;
      }
    }
    if (!progress) {
      printf("deadlock: no warp can issue\n");
      return -1;
    }
    if (*steps > STEP_LIMIT) {
      printf("step limit reached\n");
      return -1;
    }
  }
}

int main(int argc, char **argv) {
  if (argc < 3) {
    printf("usage: %s case.cfg program.elf\n", argv[0]);
    return 2;
  }
  aby_case_t cs;
  aby_mem_t *mem = aby_mem_new();
  aby_mem_t *initial = aby_mem_new();
  const char *name = argv[1];
  if (aby_case_load(&cs, argv[1], argv[2], mem)) {
    printf("FAIL model %s: case does not load\n", name);
    return 1;
  }
  if (cs.name[0]) name = cs.name;
  run_case = &cs;
  for (int w = 0; w < ABY_MAX_WARPS; w++) line_lane[w] = -1;
  aby_mem_copy(initial, mem);
  static aby_model_t model;
  aby_model_init(&model, mem);
  uint64_t steps = 0;
  int status = 0;
  for (int i = 0; i < cs.launches && status == 0; i++) {
    if (cs.launch[i].expect_result) continue;
    status = run_kernel(&model, &cs.launch[i].desc, &steps);
  }
  /* bus errors are injected by the L2 model, so the model alone cannot raise them */
  int bus_case = cs.expect_fault == ABY_F_BUS;
  if (status == 0 && !bus_case && model.first_fault_cause != cs.expect_fault) {
    printf("first fault cause %d at pc 0x%08x lane %d, expected cause %d\n",
           model.first_fault_cause, model.first_fault_pc, model.first_fault_lane, cs.expect_fault);
    status = -1;
  }
  if (status == 0 && !bus_case && cs.expect_fault_lane >= 0 && model.first_fault_lane != cs.expect_fault_lane) {
    printf("first fault lane %d, expected %d\n", model.first_fault_lane, cs.expect_fault_lane);
    status = -1;
  }
  if (status == 0 && !bus_case && cs.expect_fault_pc_set && model.first_fault_pc != cs.expect_fault_pc) {
    printf("first fault pc 0x%08x, expected 0x%08x\n", model.first_fault_pc, cs.expect_fault_pc);
    status = -1;
  }
  /* With a failing line named, the case's lane and PC must be those of a warp's first read of
     that line, since the L2 fails every read of it */
  if (status == 0 && bus_case && cs.read_error_line_set) {
    int reads = 0;
    int agrees = 0;
    for (int w = 0; w < ABY_MAX_WARPS; w++) {
      if (line_lane[w] < 0) continue;
      reads++;
      printf("warp %d first reads line 0x%08x at pc 0x%08x, lowest lane %d\n", w,
             cs.read_error_line, line_pc[w], line_lane[w]);
      agrees |= (cs.expect_fault_lane < 0 || line_lane[w] == cs.expect_fault_lane) &&
                (!cs.expect_fault_pc_set || line_pc[w] == cs.expect_fault_pc);
    }
    if (!reads) {
      printf("no load or atomic reads line 0x%08x\n", cs.read_error_line);
      status = -1;
    } else if (!agrees) {
      printf("no warp's first read of line 0x%08x has the expected lane %d and pc 0x%08x\n",
             cs.read_error_line, cs.expect_fault_lane, cs.expect_fault_pc);
      status = -1;
    }
  }
  if (status == 0 && steps == 0) {
    printf("no instruction ran\n");
    status = -1;
  }
  if (status == 0) {
    int wrong = aby_golden_check(&cs, initial, mem);
    if (wrong) status = -1;
  }
  if (status) {
    printf("FAIL model %s\n", name);
    return 1;
  }
  if (model.undefined_loads)
    printf("note: %llu lanes loaded shared memory their CTA had not written\n",
           (unsigned long long)model.undefined_loads);
  printf("PASS model %s: %llu warp instructions\n", name, (unsigned long long)steps);
  return 0;
}
