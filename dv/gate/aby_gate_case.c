/* Input files and final check of a gate-level case run in Icarus */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_case.h"

#define BEAT_BYTES 32u
#define WINDOW_BEATS 131072u

int aby_gate_model_check(const char *cfg, const char *elf);

static aby_mem_t *final_memory;

const aby_mem_t *tb_l2_memory(void) { return final_memory; }

/* The Icarus testbench holds the global window as one array of bus beats and
   has no settings registers, so it takes one accepted launch and nothing else */
static int load(aby_case_t *cs, const char *cfg, const char *elf, aby_mem_t *mem) {
  if (aby_case_load(cs, cfg, elf, mem)) {
    printf("FAIL gate: case %s does not load\n", cfg);
    return 1;
  }
  if (cs->launches != 1 || cs->launch[0].expect_result != 0 || cs->expect_fault != 0 ||
      cs->active_limit != 0 || cs->rfc_bypass != 0) {
    printf("FAIL gate: case %s needs more than one accepted launch without settings\n", cfg);
    return 1;
  }
  uint32_t base = cs->window[0];
  uint32_t limit = cs->window[1];
  if (base % BEAT_BYTES || limit <= base || limit - base > WINDOW_BEATS * BEAT_BYTES) {
    printf("FAIL gate: window 0x%08x to 0x%08x does not fit the testbench\n", base, limit);
    return 1;
  }
  return 0;
}

/* One beat a line, most significant word first, as $readmemh reads it */
static int write_memory(const char *path, const aby_case_t *cs, const aby_mem_t *mem) {
  FILE *f = fopen(path, "w");
  if (!f) {
    perror(path);
    return 1;
  }
  for (uint32_t addr = cs->window[0]; addr < cs->window[1]; addr += BEAT_BYTES) {
    for (int word = BEAT_BYTES / 4 - 1; word >= 0; word--)
      fprintf(f, "%08x", aby_mem_read32(mem, addr + 4u * (uint32_t)word));
    fputc('\n', f);
  }
  return fclose(f) != 0;
}

static int write_launch(const char *path, const aby_case_t *cs) {
  const aby_kdesc_t *d = &cs->launch[0].desc;
  uint32_t words[] = {d->pc,      d->arg,    d->grid[0],    d->grid[1],     d->grid[2],
                      d->cta[0],  d->cta[1], d->cta[2],     d->nx | d->nf << 8, d->smem,
                      d->glob_base, d->glob_limit, (uint32_t)cs->max_cycles};
  FILE *f = fopen(path, "w");
  if (!f) {
    perror(path);
    return 1;
  }
  for (size_t i = 0; i < sizeof words / sizeof words[0]; i++) fprintf(f, "%08x\n", words[i]);
  return fclose(f) != 0;
}

static int read_memory(const char *path, const aby_case_t *cs, aby_mem_t *mem) {
  FILE *f = fopen(path, "r");
  if (!f) {
    perror(path);
    return 1;
  }
  char line[256];
  uint32_t addr = cs->window[0];
  while (fgets(line, sizeof line, f)) {
    if (line[0] == '/' || line[0] == '\n') continue;
    if (strspn(line, "0123456789abcdefABCDEF") != 2 * BEAT_BYTES || addr >= cs->window[1]) {
      printf("FAIL gate: %s: unreadable beat for 0x%08x\n", path, addr);
      fclose(f);
      return 1;
    }
    for (uint32_t word = 0; word < BEAT_BYTES / 4; word++) {
      char digits[9];
      memcpy(digits, line + 8 * (BEAT_BYTES / 4 - 1 - word), 8);
      digits[8] = 0;
      aby_mem_write32(mem, addr + 4 * word, (uint32_t)strtoul(digits, NULL, 16));
    }
    addr += BEAT_BYTES;
  }
  fclose(f);
  if (addr != cs->window[1]) {
    printf("FAIL gate: %s ends at 0x%08x, short of 0x%08x\n", path, addr, cs->window[1]);
    return 1;
  }
  return 0;
}

int main(int argc, char **argv) {
  static aby_case_t cs;
  if (argc != 5 || (strcmp(argv[1], "prepare") && strcmp(argv[1], "check"))) {
    fprintf(stderr, "usage: %s prepare CFG ELF DIR | check CFG ELF FINAL_MEMORY\n", argv[0]);
    return 2;
  }
  const char *cfg = argv[2];
  const char *elf = argv[3];
  aby_mem_t *mem = aby_mem_new();
  if (load(&cs, cfg, elf, mem)) return 1;

  if (!strcmp(argv[1], "prepare")) {
    char path[4096];
    snprintf(path, sizeof path, "%s/memory.hex", argv[4]);
    if (write_memory(path, &cs, mem)) return 1;
    snprintf(path, sizeof path, "%s/launch.hex", argv[4]);
    if (write_launch(path, &cs)) return 1;
    return 0;
  }

  /* Only the window is held, so memory outside it keeps its initial contents */
  final_memory = aby_mem_new();
  aby_mem_copy(final_memory, mem);
  if (read_memory(argv[4], &cs, final_memory)) return 1;
  int problems = aby_gate_model_check(cfg, elf);
  if (problems) {
    printf("FAIL gate %s: %d differences from the model\n", cfg, problems);
    return 1;
  }
  printf("PASS gate %s: final memory matches the model\n", cfg);
  return 0;
}
