/* Test case description shared by the standalone model and the testbench */
#ifndef ABY_CASE_H
#define ABY_CASE_H

#include "aby_model.h"

#define ABY_CASE_MAX_LAUNCHES 32
#define ABY_CASE_MAX_ARGS 32

typedef struct {
  aby_kdesc_t desc;
  int expect_result; /* launch status the SM must return, 0 for accepted */
} aby_launch_t;

typedef struct {
  char name[64];
  char check[64];
  uint32_t seed;
  uint32_t window[2];
  uint32_t entry;
  int launches;
  aby_launch_t launch[ABY_CASE_MAX_LAUNCHES];
  uint32_t arg_addr;
  int args;
  uint32_t arg[ABY_CASE_MAX_ARGS];
  int expect_fault;        /* fault cause the first fault must have, 0 for none */
  int expect_fault_lane;   /* -1 when any lane is fine */
  int expect_fault_pc_set;
  uint32_t expect_fault_pc;
  uint32_t active_limit;   /* 0 keeps the reset value */
  int rfc_bypass;
  uint64_t max_cycles;
  int memory_check; /* final memory compared with the model */
  int read_error_line_set; /* the L2 answers every read of this line with an error */
  uint32_t read_error_line;
} aby_case_t;

/* Loads the program and the input data into mem; returns 0 or prints why not */
int aby_case_load(aby_case_t *cs, const char *cfg_path, const char *elf_path, aby_mem_t *mem);
/* Plain C recomputation of the kernel outputs; returns the number of wrong words */
int aby_golden_check(const aby_case_t *cs, const aby_mem_t *initial, const aby_mem_t *final);

#endif
