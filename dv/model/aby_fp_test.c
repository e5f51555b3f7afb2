/* Checks the model's binary32 operations against softfloat vectors */
#include <stdio.h>
#include <string.h>

#include "aby_model.h"

static int is_nan(uint32_t a) { return (a & 0x7F800000u) == 0x7F800000u && (a & 0x7FFFFFu); }

int main(int argc, char **argv) {
  FILE *file = argc > 1 ? fopen(argv[1], "r") : stdin;
  if (!file) {
    printf("FAIL fp vectors: cannot open input\n");
    return 1;
  }
  char op[8];
  unsigned rm;
  unsigned a;
  unsigned b;
  unsigned c;
  unsigned expect;
  unsigned expect_flags;
  int total = 0;
  int errors = 0;
  while (fscanf(file, "%7s %u %x %x %x %x %x", op, &rm, &a, &b, &c, &expect, &expect_flags) == 7) {
    int flags = 0;
    uint32_t seen;
    int integer_result = 0;
    if (!strcmp(op, "add")) seen = aby_f_add(a, b, (int)rm, &flags);
    else if (!strcmp(op, "sub")) seen = aby_f_sub(a, b, (int)rm, &flags);
    else if (!strcmp(op, "mul")) seen = aby_f_mul(a, b, (int)rm, &flags);
    else if (!strcmp(op, "div")) seen = aby_f_div(a, b, (int)rm, &flags);
    else if (!strcmp(op, "sqrt")) seen = aby_f_sqrt(a, (int)rm, &flags);
    else if (!strcmp(op, "fma")) seen = aby_f_fma(a, b, c, 0, 0, (int)rm, &flags);
    else if (!strcmp(op, "f2i")) { seen = aby_f_to_int(a, 0, (int)rm, &flags); integer_result = 1; }
    else if (!strcmp(op, "f2u")) { seen = aby_f_to_int(a, 1, (int)rm, &flags); integer_result = 1; }
    else if (!strcmp(op, "i2f")) seen = aby_f_from_int(a, 0, (int)rm, &flags);
    else seen = aby_f_from_int(a, 1, (int)rm, &flags);
    total++;
    int ok;
    if (integer_result && (expect_flags & FF_NV)) {
      /* saturation values differ between softfloat builds, so only the flags are compared */
      ok = (unsigned)flags == expect_flags;
    } else if (!integer_result && is_nan(expect)) {
      ok = seen == 0x7FC00000u && (unsigned)flags == expect_flags;
    } else {
      ok = seen == expect && (unsigned)flags == expect_flags;
    }
    if (!ok) {
      errors++;
      if (errors <= 20)
        printf("mismatch %s rm %u a %08x b %08x c %08x: expected %08x/%02x, model %08x/%02x\n", op,
               rm, a, b, c, expect, expect_flags, seen, flags);
    }
  }
  /* RISC-V saturation of invalid conversions */
  int flags = 0;
  uint32_t sat[6] = {
      aby_f_to_int(0x7FC00000u, 0, 0, &flags), aby_f_to_int(0xFF800000u, 0, 0, &flags),
      aby_f_to_int(0x7F800000u, 0, 0, &flags), aby_f_to_int(0x7FC00000u, 1, 0, &flags),
      aby_f_to_int(0xFF800000u, 1, 0, &flags), aby_f_to_int(0x7F800000u, 1, 0, &flags)};
  uint32_t sat_expect[6] = {0x7FFFFFFFu, 0x80000000u, 0x7FFFFFFFu, 0xFFFFFFFFu, 0, 0xFFFFFFFFu};
  for (int i = 0; i < 6; i++) {
    total++;
    if (sat[i] != sat_expect[i]) {
      errors++;
      printf("mismatch saturation case %d: expected %08x, model %08x\n", i, sat_expect[i], sat[i]);
    }
  }
  if (total < 100 || errors) {
    printf("FAIL fp vectors: %d of %d mismatched\n", errors, total);
    return 1;
  }
  printf("PASS fp vectors: %d checked\n", total);
  return 0;
}
