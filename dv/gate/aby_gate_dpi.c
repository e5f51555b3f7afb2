/* Plain C reference for the gate-level saxpy check */
#include <math.h>
#include <stdint.h>
#include <string.h>

/* Verilator builds this file as C++, so the symbol needs C linkage */
#ifdef __cplusplus
extern "C" int aby_gate_fmaf(int a, int b, int c);
#endif

int aby_gate_fmaf(int a, int b, int c) {
  float fa, fb, fc, result;
  uint32_t bits;
  memcpy(&fa, &a, sizeof fa);
  memcpy(&fb, &b, sizeof fb);
  memcpy(&fc, &c, sizeof fc);
  result = fmaf(fa, fb, fc);
  memcpy(&bits, &result, sizeof bits);
  return (int)bits;
}
