/* Kernel outputs recomputed in plain C from the initial memory */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_case.h"

static int wrong;
static int reported;

static float as_float(uint32_t bits) {
  float f;
  memcpy(&f, &bits, 4);
  return f;
}

static uint32_t as_bits(float f) {
  uint32_t bits;
  memcpy(&bits, &f, 4);
  return bits;
}

static void expect_word(const aby_mem_t *final, uint32_t addr, uint32_t expect, const char *what) {
  uint32_t seen = aby_mem_read32(final, addr);
  if (seen == expect) return;
  wrong++;
  if (reported++ < 10)
    printf("golden %s at 0x%08x: expected 0x%08x, seen 0x%08x\n", what, addr, expect, seen);
}

static uint32_t arg(const aby_case_t *cs, int i) { return cs->arg[i]; }

static void check_saxpy(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t n = arg(cs, 0);
  float a = as_float(arg(cs, 4));
  for (uint32_t i = 0; i < n; i++) {
    float x = as_float(aby_mem_read32(in, arg(cs, 1) + 4 * i));
    float y = as_float(aby_mem_read32(in, arg(cs, 2) + 4 * i));
    expect_word(out, arg(cs, 3) + 4 * i, as_bits(fmaf(a, x, y)), "saxpy");
  }
  expect_word(out, arg(cs, 3) + 4 * n, 0, "saxpy tail");
}

static void check_stencil(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t width = arg(cs, 0);
  uint32_t height = arg(cs, 1);
  float c0 = as_float(arg(cs, 4));
  float c1 = as_float(arg(cs, 5));
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      uint32_t at = arg(cs, 2) + 4 * (y * width + x);
      float center = as_float(aby_mem_read32(in, at));
      float result = center;
      if (x >= 1 && x < width - 1 && y >= 1 && y < height - 1) {
        volatile float sum = as_float(aby_mem_read32(in, at - 4 * width));
        sum = sum + as_float(aby_mem_read32(in, at + 4 * width));
        sum = sum + as_float(aby_mem_read32(in, at - 4));
        sum = sum + as_float(aby_mem_read32(in, at + 4));
        volatile float scaled = sum * c1;
        result = fmaf(c0, center, scaled);
      }
      expect_word(out, arg(cs, 3) + 4 * (y * width + x), as_bits(result), "stencil");
    }
  }
}

static void check_reduction(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  const aby_kdesc_t *d = &cs->launch[0].desc;
  for (uint32_t c = 0; c < d->grid[0]; c++) {
    uint32_t sum = 0;
    for (uint32_t t = 0; t < d->cta[0]; t++)
      sum += aby_mem_read32(in, arg(cs, 0) + 4 * (c * d->cta[0] + t));
    expect_word(out, arg(cs, 1) + 4 * c, sum, "reduction");
  }
}

static void check_histogram(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t n = arg(cs, 0);
  uint32_t count[64] = {0};
  uint64_t seen_old[64] = {0};
  for (uint32_t i = 0; i < n; i++) {
    uint32_t bin = aby_mem_read32(in, arg(cs, 1) + 4 * i) & 63;
    uint32_t old = aby_mem_read32(out, arg(cs, 3) + 4 * i);
    /* the old values of one bin must be exactly 0 .. count-1 in some order */
    if (old >= 64 || (seen_old[bin] >> old & 1)) {
      wrong++;
      if (reported++ < 10) printf("golden histogram: value %u returned twice for bin %u\n", old, bin);
    }
    if (old < 64) seen_old[bin] |= 1ull << old;
    count[bin]++;
  }
  for (uint32_t b = 0; b < 64; b++) {
    expect_word(out, arg(cs, 2) + 4 * b, count[b], "histogram bin");
    if (count[b] < 64 && seen_old[b] != ((1ull << count[b]) - 1)) {
      wrong++;
      if (reported++ < 10) printf("golden histogram: bin %u returned values are not a sequence\n", b);
    }
  }
}

/* Final bins only, for kernels that do not keep the values their atomics return */
static void check_histogram_bins(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t n = arg(cs, 0);
  uint32_t count[64] = {0};
  for (uint32_t i = 0; i < n; i++) count[aby_mem_read32(in, arg(cs, 1) + 4 * i) & 63]++;
  for (uint32_t b = 0; b < 64; b++) expect_word(out, arg(cs, 2) + 4 * b, count[b], "histogram bin");
}

static void check_amo_x0(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  const aby_kdesc_t *d = &cs->launch[0].desc;
  uint32_t threads = d->grid[0] * d->cta[0];
  for (uint32_t b = 0; b < 64; b++) expect_word(out, arg(cs, 0) + 4 * b, threads / 64, "amo_x0 bin");
  for (uint32_t t = 0; t < threads; t++) expect_word(out, arg(cs, 1) + 4 * t, t, "amo_x0 index");
}

static int compare_int(const void *a, const void *b) {
  int32_t x = *(const int32_t *)a;
  int32_t y = *(const int32_t *)b;
  return (x > y) - (x < y);
}

static void check_bitonic(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t base = arg(cs, 0);
  const aby_kdesc_t *d = &cs->launch[0].desc;
  uint32_t n = d->grid[0] * d->cta[0];
  int32_t *data = malloc(n * sizeof(int32_t));
  for (uint32_t i = 0; i < n; i++) data[i] = (int32_t)aby_mem_read32(in, base + 4 * i);
  qsort(data, n, sizeof(int32_t), compare_int);
  for (uint32_t i = 0; i < n; i++) expect_word(out, base + 4 * i, (uint32_t)data[i], "bitonic");
  free(data);
}

static void check_sgemm(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t k_size = arg(cs, 3);
  uint32_t n = arg(cs, 4);
  uint32_t m = arg(cs, 5);
  for (uint32_t i = 0; i < m; i++) {
    for (uint32_t j = 0; j < n; j++) {
      float acc = 0.0f;
      for (uint32_t k = 0; k < k_size; k++) {
        float a = as_float(aby_mem_read32(in, arg(cs, 0) + 4 * (i * k_size + k)));
        float b = as_float(aby_mem_read32(in, arg(cs, 1) + 4 * (k * n + j)));
        acc = fmaf(a, b, acc);
      }
      expect_word(out, arg(cs, 2) + 4 * (i * n + j), as_bits(acc), "sgemm");
    }
  }
}

/* A is stored column-major (K x M, element (i, k) at k * M + i) */
static void check_sgemm_cm(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  uint32_t k_size = arg(cs, 3);
  uint32_t n = arg(cs, 4);
  uint32_t m = arg(cs, 5);
  for (uint32_t i = 0; i < m; i++) {
    for (uint32_t j = 0; j < n; j++) {
      float acc = 0.0f;
      for (uint32_t k = 0; k < k_size; k++) {
        float a = as_float(aby_mem_read32(in, arg(cs, 0) + 4 * (k * m + i)));
        float b = as_float(aby_mem_read32(in, arg(cs, 1) + 4 * (k * n + j)));
        acc = fmaf(a, b, acc);
      }
      expect_word(out, arg(cs, 2) + 4 * (i * n + j), as_bits(acc), "sgemm_cm");
    }
  }
}

static void check_loop_trips(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  for (uint32_t lane = 0; lane < 32; lane++) {
    uint32_t sum = (lane + 1) * (lane + 2) / 2 + ((lane & 1) ? 5 : 101);
    expect_word(out, arg(cs, 0) + 4 * lane, sum, "loop_trips");
  }
}

static void check_spin_wait(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  expect_word(out, arg(cs, 0), 1, "spin_wait flag");
  for (uint32_t t = 0; t < 288; t++) expect_word(out, arg(cs, 1) + 4 * t, t / 32 + 1, "spin_wait");
}

static void check_same_line(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  for (uint32_t lane = 0; lane < 32; lane++) {
    uint32_t old = aby_mem_read32(in, arg(cs, 0) + 4 * lane);
    expect_word(out, arg(cs, 1) + 4 * lane, old, "same_line first load");
    expect_word(out, arg(cs, 1) + 128 + 4 * lane, old ^ 0x5a5a0000u, "same_line reload");
    expect_word(out, arg(cs, 0) + 4 * lane, old ^ 0x5a5a0000u, "same_line store");
  }
}

static void check_fault_barrier(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  for (uint32_t t = 0; t < 128; t++) {
    expect_word(out, arg(cs, 0) + 4 * t, aby_mem_read32(in, arg(cs, 0) + 4 * t), "killed CTA");
    expect_word(out, arg(cs, 1) + 4 * t, t * 3, "kernel after fault");
  }
}

static void check_regs_max(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  const aby_kdesc_t *d = &cs->launch[0].desc;
  uint32_t threads = d->grid[0] * d->cta[0];
  for (uint32_t t = 0; t < threads; t++) {
    uint32_t base = arg(cs, 0) + 256 * t;
    for (uint32_t n = 2; n <= 30; n++) expect_word(out, base + 4 * n, t + n, "regs_max x");
    for (uint32_t n = 0; n < 32; n++)
      expect_word(out, base + 128 + 4 * n, as_bits(2.0f * (float)t), "regs_max f");
  }
}

static void check_simt_rules(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  for (uint32_t lane = 0; lane < 32; lane++) {
    uint32_t value = 2 + ((lane & 1) ? 10 : 0) + ((lane & 2) ? 1000 : 100);
    uint32_t base = arg(cs, 0) + 8 * lane;
    expect_word(out, base, lane < 28 ? value : 0, "simt_rules value");
    expect_word(out, base + 4, lane < 28 ? 4 : 0, "simt_rules link");
  }
}

static void check_warps48(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  for (uint32_t t = 0; t < 1536; t++) {
    expect_word(out, arg(cs, 0) + 4 * t, 3 * t + 1, "warps48 integer");
    expect_word(out, arg(cs, 1) + 4 * t, t + 1, "warps48 float");
  }
}

static void check_bank_conflict(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  for (uint32_t t = 0; t < 32; t++) {
    uint32_t word = 2 * t;
    uint32_t half = t & 0xFFFF;
    uint32_t byte = t & 0xFF;
    uint32_t after_amo = word + t;
    uint32_t x4 = (t + 3) + after_amo + word;
    uint32_t x2 = t + half + t + byte;
    expect_word(out, arg(cs, 0) + 4 * t, x4 + word + x2, "bank_conflict");
  }
}

static void check_demote_inflight(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  for (uint32_t t = 0; t < 512; t++) {
    uint32_t lane = t % 32;
    uint32_t x10 = (lane & 1) ? aby_mem_read32(in, arg(cs, 0) + 4 * t) : 7 * t;
    uint32_t x11 = aby_mem_read32(in, arg(cs, 1) + 4 * t);
    uint32_t sum = x10 + x11 + (t + 1) + 3 * t + (t ^ 0x55) + 100 + lane;
    expect_word(out, arg(cs, 2) + 4 * t, sum, "demote_inflight");
  }
}

static void check_stack_overflow(const aby_case_t *cs, const aby_mem_t *in, const aby_mem_t *out) {
  (void)in;
  expect_word(out, cs->launch[0].desc.arg, 1, "stack_overflow");
}

int aby_golden_check(const aby_case_t *cs, const aby_mem_t *initial, const aby_mem_t *final) {
  static const struct {
    const char *name;
    void (*check)(const aby_case_t *, const aby_mem_t *, const aby_mem_t *);
  } table[] = {
      {"saxpy", check_saxpy},         {"stencil", check_stencil},
      {"reduction", check_reduction}, {"histogram", check_histogram},
      {"bitonic", check_bitonic},     {"sgemm", check_sgemm},
      {"sgemm_cm", check_sgemm_cm},   {"histogram_bins", check_histogram_bins},
      {"amo_x0", check_amo_x0},
      {"loop_trips", check_loop_trips}, {"spin_wait", check_spin_wait},
      {"same_line", check_same_line}, {"fault_barrier", check_fault_barrier},
      {"stack_overflow", check_stack_overflow}, {"regs_max", check_regs_max},
      {"simt_rules", check_simt_rules}, {"warps48", check_warps48},
      {"bank_conflict", check_bank_conflict}, {"demote_inflight", check_demote_inflight},
  };
  wrong = 0;
  reported = 0;
  if (!strcmp(cs->check, "none")) return 0;
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(cs->check, table[i].name)) continue;
    table[i].check(cs, initial, final);
    if (wrong) printf("golden %s: %d wrong words\n", cs->check, wrong);
    return wrong;
  }
  printf("golden: no check named %s\n", cs->check);
  return 1;
}
