/* Testbench side of the reference model: L2 memory, warp stepping at issue, retirement checks */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_case.h"
#include "svdpi.h"

#define SEQS 256
#define MAX_REPORTED 30

typedef struct {
  int valid;
  int killed;
  uint64_t number;
  int seq;
  uint32_t pc;
  uint32_t insn;
  uint32_t mask;
  int unit;
  int rd_en;
  int rd;
  int rd_fp;
  aby_result_t expect;
  uint32_t seen_mask;
  uint32_t seen[ABY_THREADS];
  uint64_t issue_cycle;
  int retired;
  uint64_t retired_cycle;
  uint64_t next_same;
  int smem_replays[2];
} entry_t;

static aby_case_t cs;
static aby_mem_t *l2_mem;
static aby_mem_t *model_mem;
static aby_mem_t *initial_mem;
static aby_model_t model;

/* Outstanding instructions of each warp in issue order. Each has a full issue number that never
   wraps, and an entry sits at that number modulo the ring size. The 8-bit sequence number wraps
   while an instruction can still wait for the L2 or the divider, so it only picks the chain of
   same-seq instructions that a completion is matched in. Chain links are issue numbers plus
   one, so that zero ends a chain and a ring can grow without relinking. */
typedef struct {
  entry_t *ring;
  uint64_t size;
  uint64_t next;
  uint64_t oldest;
  int outstanding;
  uint64_t head[SEQS];
  uint64_t tail[SEQS];
} flight_t;
static flight_t flight[ABY_MAX_WARPS];
static uint64_t ambiguous_matches;
static uint64_t ambiguous_min;
static uint64_t widest_span;

/* Retirements of the current cycle. A probe that runs after the monitor in the same clock edge
   still finds the instruction it completed. */
#define RECENT 16
static struct {
  int warp;
  uint64_t number;
} recent[RECENT];
static int recent_count;
static uint64_t recent_cycle;
static uint64_t cycle;
static int errors;
static uint64_t issued;
static uint64_t retired;
static uint64_t compared_lanes;
static int accepted[ABY_CASE_MAX_LAUNCHES];
static int accepted_count;
static int kernels_started;
static int kernel_index = -1;
static uint8_t *cta_seen;
static uint32_t cta_seen_size;
static int kernel_cta_count[ABY_CASE_MAX_LAUNCHES];
static int fault_checked;
static uint64_t fma_issued;
static uint64_t first_start_cycle;
static uint64_t last_done_cycle;

/* Counter cross-checks: shared-memory replays of issued and of retired accesses, for 16 and
   32 banks, registers that became dead in every lane, and the registers named by issued DEAD
   hints. An RFC entry can hold only some threads of a register, and a DEAD that leaves none of
   those threads live removes it as an elided write, so each register of an issued DEAD allows
   at most one. */
static uint64_t smem_issued[2];
static uint64_t smem_retired[2];
static uint64_t dead_registers;
static uint64_t behind_fault;
static uint64_t dead_hints;

/* What the model ran, against which counters 2, 3, 6 and 13 are checked. Instructions issued
   past a faulting memory instruction are not stepped, and the interface document allows up to
   two of them per fault, with up to six source operands. */
#define FAULT_EXTRA_ISSUES 2
#define FAULT_EXTRA_SOURCES 6
/* Instructions a warp of a killed CTA may still issue after kill_valid, as the interface
   document's Counters section states */
#define KILL_EXTRA_ISSUES 2
static uint64_t stepped;
static uint64_t stepped_fma;
static uint64_t stepped_sources;
static uint64_t memory_faults;
static uint64_t after_kill;
static uint64_t killed_warps;
static int warp_after_kill[ABY_MAX_WARPS];

/* Global accesses of each warp in issue order, so that every line request on the data-memory
   interface can be matched to its instruction. A warp leaves the match at its CTA's kill,
   because an access that reaches the address check after the kill sends nothing. */
#define GLOBAL_QUEUE 64
enum { DMEM_LOAD = 0, DMEM_STORE = 1, DMEM_ATOMIC = 2, DMEM_FENCE = 3 };
typedef struct {
  uint64_t number;
  int seq;
  int kind;
  int lines;
} global_access_t;
static global_access_t global_queue[ABY_MAX_WARPS][GLOBAL_QUEUE];
static int global_head[ABY_MAX_WARPS];
static int global_count[ABY_MAX_WARPS];
static int global_untracked[ABY_MAX_WARPS];
static uint64_t global_matched;

static int distinct_lines(const aby_result_t *x, uint32_t lanes) {
  uint32_t line[ABY_THREADS];
  int lines = 0;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(lanes >> lane & 1)) continue;
    uint32_t l = x->mem_addr[lane] >> 7;
    int seen = 0;
    for (int i = 0; i < lines; i++) seen |= line[i] == l;
    if (!seen) line[lines++] = l;
  }
  return lines;
}

static void error(const char *format, ...) __attribute__((format(printf, 1, 2)));

static void global_clear(int warp, int untracked) {
  global_head[warp] = global_count[warp] = 0;
  global_untracked[warp] = untracked;
}

static void global_push(int warp, uint64_t number, int seq, const aby_result_t *x) {
  int kind = -1;
  int lines = 0;
  if ((x->insn & 0x7F) == 0x0F) {
    kind = DMEM_FENCE;
    lines = 1;
  } else if (x->is_amo) {
    kind = DMEM_ATOMIC;
    lines = distinct_lines(x, x->global_stores);
  } else if (x->global_stores) {
    kind = DMEM_STORE;
    lines = distinct_lines(x, x->global_stores);
  } else if (x->global_lanes) {
    kind = DMEM_LOAD;
    lines = distinct_lines(x, x->global_lanes);
  }
  if (lines == 0 || global_untracked[warp]) return;
  if (global_count[warp] == GLOBAL_QUEUE) {
    error("warp %d has more than %d global accesses that the L1 has not taken", warp, GLOBAL_QUEUE);
    global_clear(warp, 1);
    return;
  }
  global_access_t *a = &global_queue[warp][(global_head[warp] + global_count[warp]) % GLOBAL_QUEUE];
  a->number = number;
  a->seq = seq;
  a->kind = kind;
  a->lines = lines;
  global_count[warp]++;
}

/* Distinct registers named by a DEAD; a field naming x0 without its FP bit is unused */
static int dead_hint_registers(uint32_t insn) {
  if ((insn & 0x7F) != 0x0B || ((insn >> 12) & 7) != 6) return 0;
  int field[3] = {(int)(insn >> 7) & 31, (int)(insn >> 15) & 31, (int)(insn >> 20) & 31};
  int named[3];
  int count = 0;
  for (int i = 0; i < 3; i++) {
    int fp = (int)(insn >> (25 + i)) & 1;
    if (field[i] == 0 && !fp) continue;
    int reg = fp << 5 | field[i];
    int seen = 0;
    for (int j = 0; j < count; j++) seen |= named[j] == reg;
    if (!seen) named[count++] = reg;
  }
  return count;
}

/* Faults the model met at issue, and the model as it stood at the first CTA kill. A fault
   found before issue (decode, SIMT control) is checked by stepping the copy, because the
   warp slot may hold a warp of a later kernel by the time the host reads the record. */
#define MODEL_FAULTS 16
typedef struct {
  int cause;
  int lane;
  int warp;
  uint32_t pc;
} fault_t;
static fault_t model_fault[MODEL_FAULTS];
static int model_faults;
static aby_model_t kill_view;
static aby_mem_t *kill_view_mem;
static int kill_view_valid;
static int kills;
static uint64_t debug_reads;

/* A fault the model meets at issue does not stop the other warps of the CTA, because the SM
   goes on issuing them until its kill. They are stepped until then, and each store or atomic
   of the CTA that is still in flight at the kill may or may not reach memory. A byte of such a
   store must end with the model's value or with a value it held before one of those stores,
   and an atomic's word is left out, since other CTAs' atomics may have updated it since. The
   stores of the warp in the fault record are exact, because they are older than its fault. */
static int warp_faulted[ABY_MAX_WARPS];
static int warp_behind_fault[ABY_MAX_WARPS];
static int cta_killed[ABY_MAX_CTAS];
static uint64_t cta_kill_cycle[ABY_MAX_CTAS];
typedef struct {
  int warp;
  int is_amo;
  uint32_t addr;
  int size;
  uint32_t old;
} racy_store_t;
static racy_store_t *racy;
static int racy_count;
static int racy_size;
static int record_warp = -1;


#include <stdarg.h>
static void error(const char *format, ...) {
  errors++;
  if (errors > MAX_REPORTED) return;
  va_list args;
  va_start(args, format);
  printf("ERROR cycle %llu: ", (unsigned long long)cycle);
  vprintf(format, args);
  printf("\n");
  fflush(stdout);
  va_end(args);
}

static void drop_kill_view(void) {
  if (!kill_view_valid) return;
  for (int i = 0; i < ABY_MAX_CTAS; i++) {
    free(kill_view.cta[i].smem);
    free(kill_view.cta[i].smem_written);
  }
  aby_mem_free(kill_view_mem);
  kill_view_mem = NULL;
  kill_view_valid = 0;
}

static void take_kill_view(void) {
  memcpy(&kill_view, &model, sizeof(model));
  size_t bytes = model.kernel.smem ? model.kernel.smem : 4;
  for (int i = 0; i < ABY_MAX_CTAS; i++) {
    aby_cta_t *cta = &kill_view.cta[i];
    if (!cta->smem) continue;
    cta->smem = malloc(bytes);
    cta->smem_written = malloc(bytes);
    memcpy(cta->smem, model.cta[i].smem, bytes);
    memcpy(cta->smem_written, model.cta[i].smem_written, bytes);
  }
  kill_view_mem = aby_mem_new();
  aby_mem_copy(kill_view_mem, model_mem);
  kill_view.mem = kill_view_mem;
  kill_view_valid = 1;
}

/* Write-back ports are numbered like the units */
enum { UNIT_ALU = 0, UNIT_FPU = 1, UNIT_DIV = 2, UNIT_LSU = 3 };
#define NO_NUMBER UINT64_MAX

static entry_t *slot_of(const flight_t *f, uint64_t number) {
  return &f->ring[number & (f->size - 1)];
}

static entry_t *by_number(int warp, uint64_t number) {
  const flight_t *f = &flight[warp];
  if (!f->ring || number >= f->next) return NULL;
  entry_t *e = slot_of(f, number);
  return e->number == number ? e : NULL;
}

static int retired_at(const entry_t *e, uint64_t now) { return e->retired && e->retired_cycle == now; }

static void flight_clear(void) {
  for (int w = 0; w < ABY_MAX_WARPS; w++) free(flight[w].ring);
  memset(flight, 0, sizeof(flight));
  recent_count = 0;
  ambiguous_matches = 0;
  widest_span = 0;
}

static void ring_grow(flight_t *f) {
  uint64_t size = f->size ? 2 * f->size : SEQS;
  while (f->next - f->oldest >= size) size *= 2;
  entry_t *ring = calloc(size, sizeof(*ring));
  if (!ring) {
    fprintf(stderr, "out of memory for %llu outstanding instructions\n", (unsigned long long)size);
    exit(2);
  }
  for (uint64_t i = 0; i < size; i++) ring[i].number = NO_NUMBER;
  for (uint64_t n = f->oldest; n < f->next; n++) ring[n & (size - 1)] = *slot_of(f, n);
  free(f->ring);
  f->ring = ring;
  f->size = size;
}

/* A new outstanding instruction, at the young end of its warp and of its seq chain. Entries
   retired in this cycle stay in the ring until the next one. */
static entry_t *flight_push(int warp, int seq) {
  flight_t *f = &flight[warp];
  while (f->oldest < f->next) {
    const entry_t *o = slot_of(f, f->oldest);
    if (o->valid || retired_at(o, cycle)) break;
    f->oldest++;
  }
  if (!f->ring || f->next - f->oldest >= f->size) ring_grow(f);
  uint64_t number = f->next++;
  if (number - f->oldest + 1 > widest_span) widest_span = number - f->oldest + 1;
  entry_t *e = slot_of(f, number);
  memset(e, 0, sizeof(*e));
  e->valid = 1;
  e->number = number;
  e->seq = seq & (SEQS - 1);
  if (f->tail[e->seq]) slot_of(f, f->tail[e->seq] - 1)->next_same = number + 1;
  else f->head[e->seq] = number + 1;
  f->tail[e->seq] = number + 1;
  f->outstanding++;
  return e;
}

static void retire(int warp, entry_t *e) {
  flight_t *f = &flight[warp];
  uint64_t link = e->number + 1;
  uint64_t previous = 0;
  uint64_t n = f->head[e->seq];
  while (n && n != link) {
    previous = n;
    n = slot_of(f, n - 1)->next_same;
  }
  if (n) {
    if (previous) slot_of(f, previous - 1)->next_same = e->next_same;
    else f->head[e->seq] = e->next_same;
    if (f->tail[e->seq] == link) f->tail[e->seq] = previous;
  }
  e->valid = 0;
  e->retired = 1;
  e->retired_cycle = cycle;
  f->outstanding--;
  if (recent_cycle != cycle) {
    recent_cycle = cycle;
    recent_count = 0;
  }
  if (recent_count < RECENT) {
    recent[recent_count].warp = warp;
    recent[recent_count].number = e->number;
    recent_count++;
  }
}

/* What a completion carries of the instruction's decoded fields */
typedef struct {
  int unit;
  int pc_known;
  uint32_t pc;
  int rd_en;
  int rd;
  int rd_fp_known;
  int rd_fp;
} header_t;

static int header_agrees(const entry_t *e, const header_t *h) {
  if (e->unit != h->unit || e->rd_en != h->rd_en) return 0;
  if (h->pc_known && e->pc != h->pc) return 0;
  if (h->rd_en && (e->rd != h->rd || (h->rd_fp_known && e->rd_fp != h->rd_fp))) return 0;
  return 1;
}

static uint32_t beat_lanes(uint32_t mask, int beat, int lanes) {
  return lanes >= 32 ? mask : (mask >> (beat * lanes)) & ((1u << lanes) - 1);
}

/* A write-back (beat < 0) carries the issued mask, or a divergent JALR's jumping lanes. An LSU
   register write stays within its beat of the issued mask. */
static int mask_agrees(const entry_t *e, uint32_t mask, int beat, int lanes) {
  if (beat < 0) {
    int jalr = (e->insn & 0x7F) == 0x67;
    return jalr ? (mask & ~e->mask) == 0 : mask == e->mask;
  }
  return (mask & ~beat_lanes(e->mask, beat, lanes)) == 0;
}

typedef struct {
  entry_t *oldest;
  entry_t *agree;
  entry_t *agree_mask;
  int agreeing;
} candidates_t;

static void consider(candidates_t *c, entry_t *e, const header_t *h, uint32_t mask, int beat,
                     int lanes) {
  if (!c->oldest || e->number < c->oldest->number) c->oldest = e;
  if (!header_agrees(e, h)) return;
  c->agreeing++;
  if (!c->agree || e->number < c->agree->number) c->agree = e;
  if (mask_agrees(e, mask, beat, lanes) && (!c->agree_mask || e->number < c->agree_mask->number))
    c->agree_mask = e;
}

/* The instruction a completion belongs to: the oldest outstanding one of its warp with its seq
   whose header agrees. Register writers are never ambiguous, because the scheduler keeps two
   writers of one register from being in flight together. Instances of one instruction without
   a destination can be, and then the oldest with a matching mask is taken. With no agreeing
   header the oldest with the seq is returned, so that the caller reports what differs. Entries
   issued at now are left out, and with recent those retired at now are taken in. */
static entry_t *match(int warp, int seq, const header_t *h, uint32_t mask, int beat, int lanes,
                      uint64_t now, int recent_too, int *ambiguous) {
  const flight_t *f = &flight[warp];
  candidates_t c = {NULL, NULL, NULL, 0};
  seq &= SEQS - 1;
  for (uint64_t n = f->head[seq]; n; n = slot_of(f, n - 1)->next_same) {
    entry_t *e = slot_of(f, n - 1);
    if (e->issue_cycle < now) consider(&c, e, h, mask, beat, lanes);
  }
  if (recent_too && recent_cycle == now) {
    for (int i = 0; i < recent_count; i++) {
      if (recent[i].warp != warp) continue;
      entry_t *e = by_number(warp, recent[i].number);
      if (e && e->seq == seq && retired_at(e, now)) consider(&c, e, h, mask, beat, lanes);
    }
  }
  *ambiguous = c.agreeing > 1;
  if (!c.agree) return c.oldest;
  if (c.agreeing > 1 && c.agree_mask) return c.agree_mask;
  return c.agree;
}

/* Lines that the L2 answered with a bus error, and when */
#define BUS_ERRORS 64
static uint32_t bus_error_line[BUS_ERRORS];
static uint64_t bus_error_cycle[BUS_ERRORS];
static int bus_errors;

void tb_l2_bus_error(int addr) {
  bus_error_line[bus_errors % BUS_ERRORS] = (uint32_t)addr & ~127u;
  bus_error_cycle[bus_errors % BUS_ERRORS] = cycle;
  bus_errors++;
}

/* Lanes whose global line got a bus error while the instruction was outstanding. Their
   values are undefined, and the CTA is killed, so they are taken from the DUT. */
static uint32_t bus_error_lanes(const entry_t *e) {
  const aby_result_t *x = &e->expect;
  uint32_t lanes = 0;
  int first = bus_errors > BUS_ERRORS ? bus_errors - BUS_ERRORS : 0;
  for (int i = first; i < bus_errors; i++) {
    if (bus_error_cycle[i % BUS_ERRORS] < e->issue_cycle) continue;
    for (int lane = 0; lane < ABY_THREADS; lane++)
      if ((x->global_lanes >> lane & 1) &&
          (x->mem_addr[lane] & ~127u) == bus_error_line[i % BUS_ERRORS])
        lanes |= 1u << lane;
  }
  return lanes;
}

/* The first instruction of each warp slot that reads the line the case makes the L2 fail,
   with its lowest lane on that line. A slot keeps its first record through later launches,
   because the fault record holds the first fault of the run. */
static int line_fault_lane[ABY_MAX_WARPS];
static uint32_t line_fault_pc[ABY_MAX_WARPS];

static uint64_t first_error_cycle(uint32_t line) {
  int first = bus_errors > BUS_ERRORS ? bus_errors - BUS_ERRORS : 0;
  for (int i = first; i < bus_errors; i++)
    if (bus_error_line[i % BUS_ERRORS] == line) return bus_error_cycle[i % BUS_ERRORS];
  return 0;
}

/* Case and memories */
int tb_case_load(const char *cfg, const char *elf) {
  /* a second load follows a reset of the SM, so every record starts again */
  aby_mem_free(l2_mem);
  aby_mem_free(model_mem);
  aby_mem_free(initial_mem);
  flight_clear();
  memset(kernel_cta_count, 0, sizeof(kernel_cta_count));
  issued = retired = compared_lanes = 0;
  accepted_count = kernels_started = 0;
  kernel_index = -1;
  fault_checked = 0;
  model_faults = 0;
  bus_errors = 0;
  for (int w = 0; w < ABY_MAX_WARPS; w++) line_fault_lane[w] = -1;
  kills = 0;
  behind_fault = 0;
  debug_reads = 0;
  memset(warp_faulted, 0, sizeof(warp_faulted));
  memset(warp_behind_fault, 0, sizeof(warp_behind_fault));
  memset(cta_killed, 0, sizeof(cta_killed));
  racy_count = 0;
  record_warp = -1;
  drop_kill_view();
  fma_issued = first_start_cycle = last_done_cycle = 0;
  memset(smem_issued, 0, sizeof(smem_issued));
  memset(smem_retired, 0, sizeof(smem_retired));
  dead_registers = dead_hints = 0;
  stepped = stepped_fma = stepped_sources = memory_faults = after_kill = killed_warps = 0;
  memset(warp_after_kill, 0, sizeof(warp_after_kill));
  for (int w = 0; w < ABY_MAX_WARPS; w++) global_clear(w, 0);
  global_matched = 0;
  l2_mem = aby_mem_new();
  model_mem = aby_mem_new();
  initial_mem = aby_mem_new();
  if (aby_case_load(&cs, cfg, elf, initial_mem)) return -1;
  aby_mem_copy(l2_mem, initial_mem);
  aby_mem_copy(model_mem, initial_mem);
  aby_model_init(&model, model_mem);
  return cs.launches;
}

void tb_case_launch(int index, int *pc, int *arg, int *grid_x, int *grid_y, int *grid_z,
                    int *cta_x, int *cta_y, int *cta_z, int *regs, int *smem, int *glob_base,
                    int *glob_limit, int *expect_result) {
  const aby_kdesc_t *d = &cs.launch[index].desc;
  *pc = (int)d->pc;
  *arg = (int)d->arg;
  *grid_x = (int)d->grid[0];
  *grid_y = (int)d->grid[1];
  *grid_z = (int)d->grid[2];
  *cta_x = (int)d->cta[0];
  *cta_y = (int)d->cta[1];
  *cta_z = (int)d->cta[2];
  *regs = (int)(d->nx | d->nf << 8);
  *smem = (int)d->smem;
  *glob_base = (int)d->glob_base;
  *glob_limit = (int)d->glob_limit;
  *expect_result = cs.launch[index].expect_result;
}

void tb_case_config(int *active_limit, int *rfc_bypass, long long *max_cycles, int *expect_fault,
                    int *expect_fault_lane) {
  *active_limit = (int)cs.active_limit;
  *rfc_bypass = cs.rfc_bypass;
  *max_cycles = (long long)cs.max_cycles;
  *expect_fault = cs.expect_fault;
  *expect_fault_lane = cs.expect_fault_lane;
}

int tb_l2_read32(int addr) { return (int)aby_mem_read32(l2_mem, (uint32_t)addr); }

void tb_l2_write8(int addr, int data) { aby_mem_write8(l2_mem, (uint32_t)addr, (uint8_t)data); }

/* The whole L2 memory, for the gate-level check against a model run of its own */
const aby_mem_t *tb_l2_memory(void) { return l2_mem; }

void tb_set_cycle(long long now) { cycle = (uint64_t)now; }

int tb_errors(void) { return errors; }

void tb_progress(void) {
  int outstanding = 0;
  for (int w = 0; w < ABY_MAX_WARPS; w++) outstanding += flight[w].outstanding;
  printf("cycle %llu: %llu issued, %llu retired, %d outstanding\n", (unsigned long long)cycle,
         (unsigned long long)issued, (unsigned long long)retired, outstanding);
  fflush(stdout);
}

void tb_error(const char *message) { error("%s", message); }

/* Bytes of the stores in flight at a kill, except those of warp keep */
static aby_mem_t *racy_bytes(int keep) {
  aby_mem_t *skip = aby_mem_new();
  for (int i = 0; i < racy_count; i++) {
    if (racy[i].warp == keep) continue;
    for (int b = 0; b < racy[i].size; b++) aby_mem_write8(skip, racy[i].addr + (uint32_t)b, 1);
  }
  return skip;
}

static void add_racy(int warp, int is_amo, uint32_t addr, int size, uint32_t old) {
  if (racy_count == racy_size) {
    racy_size = racy_size ? 2 * racy_size : 256;
    racy = realloc(racy, (size_t)racy_size * sizeof(*racy));
  }
  racy[racy_count++] = (racy_store_t){warp, is_amo, addr, size, old};
}

/* A byte of a store in flight at a kill must hold the model's value or an older one */
static int racy_byte_ok(uint32_t addr, uint8_t seen, int keep) {
  if (seen == aby_mem_read8(model_mem, addr)) return 1;
  for (int i = 0; i < racy_count; i++) {
    const racy_store_t *r = &racy[i];
    if (r->warp == keep || addr < r->addr || addr >= r->addr + (uint32_t)r->size) continue;
    if (r->is_amo || (uint8_t)(r->old >> (8 * (addr - r->addr))) == seen) return 1;
  }
  return 0;
}

/* Kernels and warps */
/* A launch is queued for the model before its K_LAUNCH write, because the kernel can start
   before the host has read the launch status back; a refused launch is then withdrawn. */
void tb_launch_pending(int index) { accepted[accepted_count++] = index; }

void tb_launch_result(int index, int ok) {
  if (ok) return;
  if (accepted_count > 0 && accepted[accepted_count - 1] == index &&
      kernels_started < accepted_count) {
    accepted_count--;
    return;
  }
  error("launch %d was refused but its kernel has started", index);
}

void tb_kernel_start(void) {
  if (kernels_started >= accepted_count) {
    error("kernel_start with no accepted launch left");
    return;
  }
  if (kernels_started == 0) first_start_cycle = cycle;
  /* the previous kernel is done with every write acknowledged, and nothing of this one has
     issued, so the L2 must hold exactly what the model wrote */
  if (kernels_started > 0 && cs.memory_check) {
    aby_mem_t *skip = racy_bytes(-1);
    int differences = aby_mem_compare_except(model_mem, l2_mem, skip, 5);
    aby_mem_free(skip);
    if (differences)
      error("memory at the start of kernel %d: %d words differ from the model", kernels_started,
            differences);
  }
  kernel_index = accepted[kernels_started++];
  const aby_kdesc_t *d = &cs.launch[kernel_index].desc;
  aby_model_start_kernel(&model, d);
  for (int i = 0; i < ABY_MAX_CTAS; i++)
    if (model.cta[i].valid) aby_model_end_cta(&model, i);
  free(cta_seen);
  cta_seen_size = d->grid[0] * d->grid[1] * d->grid[2];
  cta_seen = calloc(cta_seen_size ? cta_seen_size : 1, 1);
}

void tb_warp_launch(int warp, int cta, int pc, int mask, int index, int id_x, int id_y,
                    int id_z) {
  if (kernel_index < 0) {
    error("warp %d launched before any kernel_start", warp);
    return;
  }
  const aby_kdesc_t *d = &model.kernel;
  aby_cta_t *slot = &model.cta[cta];
  if (!slot->valid || aby_model_cta_done(&model, cta)) {
    uint32_t id[3] = {(uint32_t)id_x, (uint32_t)id_y, (uint32_t)id_z};
    if (id[0] >= d->grid[0] || id[1] >= d->grid[1] || id[2] >= d->grid[2]) {
      error("CTA slot %d started with index (%u,%u,%u) outside the grid", cta, id[0], id[1], id[2]);
      return;
    }
    uint32_t linear = id[0] + d->grid[0] * (id[1] + d->grid[1] * id[2]);
    if (cta_seen[linear]) error("CTA (%u,%u,%u) started twice", id[0], id[1], id[2]);
    cta_seen[linear] = 1;
    kernel_cta_count[kernel_index]++;
    aby_model_start_cta(&model, cta, id);
    cta_killed[cta] = 0;
  }
  uint32_t threads = d->cta[0] * d->cta[1] * d->cta[2];
  uint32_t left = threads - 32u * (uint32_t)index;
  uint32_t expect_mask = left >= 32 ? 0xFFFFFFFFu : (1u << left) - 1;
  if ((uint32_t)index >= (uint32_t)slot->warps)
    error("warp %d launched with index %d, CTA has %d warps", warp, index, slot->warps);
  if ((uint32_t)pc != d->pc) error("warp %d launched at pc 0x%08x, kernel entry 0x%08x", warp, pc, d->pc);
  if ((uint32_t)mask != expect_mask)
    error("warp %d launched with mask 0x%08x, expected 0x%08x", warp, mask, expect_mask);
  const flight_t *f = &flight[warp];
  for (uint64_t n = f->oldest; n < f->next; n++) {
    const entry_t *e = slot_of(f, n);
    if (e->valid)
      error("warp %d relaunched with issue %llu (seq %d) outstanding", warp,
            (unsigned long long)n, e->seq);
  }
  aby_model_launch_warp(&model, warp, cta, index, (uint32_t)pc, (uint32_t)mask);
  global_clear(warp, 0);
  warp_after_kill[warp] = 0;
  warp_faulted[warp] = 0;
  warp_behind_fault[warp] = 0;
}

/* Passes beyond the first of a shared access. A pass serves one word per bank and every lane
   on that word, except that an atomic serves one lane per bank, because lanes on one word
   apply in lane order. */
static int smem_replays(const aby_result_t *x, int banks) {
  int passes = 0;
  for (int bank = 0; bank < banks; bank++) {
    uint32_t word[ABY_THREADS];
    int words = 0;
    for (int lane = 0; lane < ABY_THREADS; lane++) {
      if (!(x->shared_lanes >> lane & 1)) continue;
      uint32_t w = x->mem_addr[lane] >> 2;
      if ((int)(w % (uint32_t)banks) != bank) continue;
      int seen = 0;
      for (int i = 0; i < words && !x->is_amo; i++) seen |= word[i] == w;
      if (!seen) word[words++] = w;
    }
    if (words > passes) passes = words;
  }
  return passes > 0 ? passes - 1 : 0;
}

void tb_smem_replays(int banks, long long *issued_replays, long long *retired_replays) {
  int i = banks == 32;
  *issued_replays = (long long)smem_issued[i];
  *retired_replays = (long long)smem_retired[i];
}

long long tb_dead_registers(void) { return (long long)dead_registers; }
long long tb_dead_hints(void) { return (long long)dead_hints; }

/* Behind a memory instruction whose address checks have not returned, its warp may issue
   integer, FP, SFU and divide instructions. When the checks fault, those are discarded and the
   monitor stops comparing the warp at the faulting instruction. Memory and control
   instructions (SSY, SYNC, PRED, BAR, EXIT) must never issue there, and at most
   BEHIND_FAULT_MAX instructions may issue past the fault. */

#define BEHIND_FAULT_MAX 2

static int may_issue_behind_fault(uint32_t insn) {
  switch (insn & 0x7F) {
    case 0x03: case 0x07: case 0x23: case 0x27: case 0x2F: case 0x0F:
    case 0x63: case 0x67: case 0x6F:
      return 0;
    case 0x73:
      return ((insn >> 12) & 7) != 0;
    case 0x0B:
      return ((insn >> 12) & 7) >= 5;
    default:
      return 1;
  }
}

void tb_issue(int warp, int seq, int pc, int mask, int unit, int rd_en, int rd, int rd_fp) {
  if (warp < 0 || warp >= ABY_MAX_WARPS) {
    error("issue names warp %d", warp);
    return;
  }
  uint32_t insn = aby_mem_read32(model_mem, (uint32_t)pc);
  issued++;
  dead_hints += (uint64_t)dead_hint_registers(insn);
  entry_t *e = flight_push(warp, seq);
  e->pc = (uint32_t)pc;
  e->insn = insn;
  e->mask = (uint32_t)mask;
  e->unit = unit;
  e->rd_en = rd_en;
  e->rd = rd;
  e->rd_fp = rd_fp;
  e->issue_cycle = cycle;
  aby_warp_t *w = &model.warp[warp];
  if (!w->valid) {
    error("warp %d issued pc 0x%08x but was never launched", warp, pc);
    e->killed = 1;
    return;
  }
  if (cta_killed[w->cta]) {
    after_kill++;
    if (++warp_after_kill[warp] > KILL_EXTRA_ISSUES)
      error("warp %d seq %d pc 0x%08x issued %llu cycles after the kill of its CTA, as "
            "instruction %d after the kill (at most %d)", warp, seq, pc,
            (unsigned long long)(cycle - cta_kill_cycle[w->cta]), warp_after_kill[warp],
            KILL_EXTRA_ISSUES);
    e->killed = 1;
    return;
  }
  if (warp_faulted[warp]) {
    uint32_t insn = aby_mem_read32(model_mem, (uint32_t)pc);
    if (!may_issue_behind_fault(insn)) {
      error("warp %d seq %d issued pc 0x%08x after its own fault", warp, seq, pc);
    } else {
      behind_fault++;
      if (++warp_behind_fault[warp] > BEHIND_FAULT_MAX)
        error("warp %d seq %d issued pc 0x%08x as instruction %d past its own fault", warp, seq,
              pc, warp_behind_fault[warp]);
      /* A discarded FMA still counts as issued, as in the SM's counter */
      uint32_t opcode = insn & 0x7F;
      if (opcode == 0x43 || opcode == 0x47 || opcode == 0x4B || opcode == 0x4F) fma_issued++;
    }
    e->killed = 1;
    return;
  }
  if (w->pc != (uint32_t)pc || w->active != (uint32_t)mask) {
    error("warp %d seq %d issued pc 0x%08x mask 0x%08x, model pc 0x%08x mask 0x%08x", warp, seq,
          pc, mask, w->pc, w->active);
    e->killed = 1;
    return;
  }
  uint32_t dead_before[ABY_CORE_REGS];
  memcpy(dead_before, w->dead, sizeof(dead_before));
  aby_model_step(&model, warp, &e->expect);
  for (int r = 0; r < ABY_CORE_REGS; r++)
    if (dead_before[r] != 0xFFFFFFFFu && w->dead[r] == 0xFFFFFFFFu) dead_registers++;
  if (e->expect.status == ABY_STEP_OK) {
    global_push(warp, e->number, e->seq, &e->expect);
    if (cs.read_error_line_set && line_fault_lane[warp] < 0) {
      line_fault_lane[warp] = aby_line_lowest_lane(&e->expect, cs.read_error_line);
      line_fault_pc[warp] = (uint32_t)pc;
    }
    e->smem_replays[0] = smem_replays(&e->expect, 16);
    e->smem_replays[1] = smem_replays(&e->expect, 32);
    smem_issued[0] += (uint64_t)e->smem_replays[0];
    smem_issued[1] += (uint64_t)e->smem_replays[1];
  }
  uint32_t opcode = e->expect.insn & 0x7F;
  int is_fma = opcode == 0x43 || opcode == 0x47 || opcode == 0x4B || opcode == 0x4F;
  if (is_fma) fma_issued++;
  if (e->expect.status != ABY_STEP_NOT_RUNNABLE) {
    stepped++;
    stepped_fma += (uint64_t)is_fma;
    stepped_sources += (uint64_t)e->expect.sources;
    if (e->expect.status == ABY_STEP_FAULT && e->expect.is_mem) memory_faults++;
  }
  switch (e->expect.status) {
    case ABY_STEP_NOT_RUNNABLE:
      error("warp %d pc 0x%08x issued: %s", warp, pc, e->expect.message);
      e->killed = 1;
      break;
    case ABY_STEP_PROGRAM_ERROR:
      error("program error in warp %d at pc 0x%08x: %s", warp, pc, e->expect.message);
      break;
    case ABY_STEP_FAULT:
      e->killed = 1;
      if (model_faults < MODEL_FAULTS)
        model_fault[model_faults++] = (fault_t){e->expect.fault_cause, e->expect.fault_lane, warp,
                                                (uint32_t)pc};
      warp_faulted[warp] = 1;
      warp_behind_fault[warp] = 0;
      model.cta[w->cta].killed = 0;
      break;
    default: break;
  }
}

static entry_t *find(int warp, int seq, const header_t *h, uint32_t mask, int beat, int lanes,
                     const char *what) {
  if (warp < 0 || warp >= ABY_MAX_WARPS) {
    error("%s names warp %d", what, warp);
    return NULL;
  }
  int ambiguous;
  entry_t *e = match(warp, seq, h, mask, beat, lanes, cycle, 0, &ambiguous);
  if (!e) {
    error("%s for warp %d seq %d, which is not outstanding (lost or duplicated)", what, warp, seq);
    return NULL;
  }
  ambiguous_matches += (uint64_t)ambiguous;
  return e;
}

static void collect(entry_t *e, int warp, int seq, int beat, uint32_t lane_mask, int lanes,
                    const svBitVecVal *data, const char *what) {
  for (int i = 0; i < lanes; i++) {
    if (!(lane_mask >> i & 1)) continue;
    int lane = beat * lanes + i;
    if (lane >= ABY_THREADS) continue;
    if (e->seen_mask >> lane & 1)
      error("%s: warp %d seq %d lane %d written twice", what, warp, seq, lane);
    e->seen_mask |= 1u << lane;
    e->seen[lane] = data[i];
  }
}

void tb_mrfwr(int warp, int seq, int rd, int beat, int lane_mask, int lanes,
              const svBitVecVal *data) {
  header_t h = {UNIT_LSU, 0, 0, 1, rd, 0, 0};
  entry_t *e = find(warp, seq, &h, (uint32_t)lane_mask, beat, lanes, "MRF write from the LSU");
  if (!e || e->killed) return;
  if (!e->expect.has_rd || e->expect.rd != rd) {
    error("warp %d seq %d pc 0x%08x: LSU wrote register %d, model destination %d", warp, seq,
          e->pc, rd, e->expect.has_rd ? e->expect.rd : -1);
    return;
  }
  uint32_t beat_mask = beat_lanes(e->mask, beat, lanes);
  if ((uint32_t)lane_mask & ~beat_mask)
    error("warp %d seq %d pc 0x%08x: LSU wrote beat %d lanes 0x%x outside the issued mask 0x%08x",
          warp, seq, e->pc, beat, lane_mask, e->mask);
  collect(e, warp, seq, beat, (uint32_t)lane_mask & beat_mask, lanes, data, "LSU write");
}

/* Lanes of one AMO on one address must see each other's updates in lane order */
static void check_amo_order(entry_t *e, int warp, int seq, uint32_t lanes) {
  const aby_result_t *x = &e->expect;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(lanes >> lane & 1)) continue;
    for (int next = lane + 1; next < ABY_THREADS; next++) {
      if (!(lanes >> next & 1)) continue;
      if (x->amo_addr[next] != x->amo_addr[lane] ||
          ((x->amo_shared >> next) & 1) != ((x->amo_shared >> lane) & 1))
        continue;
      uint32_t after = aby_amo_apply(x->amo_op, e->seen[lane], x->amo_operand[lane],
                                     x->amo_compare[lane]);
      if (e->seen[next] != after)
        error("warp %d seq %d pc 0x%08x: AMO lane %d returned 0x%08x, lane %d left 0x%08x", warp,
              seq, e->pc, next, e->seen[next], lane, after);
      break;
    }
  }
}

static void finish(entry_t *e, int warp, int seq) {
  const aby_result_t *x = &e->expect;
  retired++;
  smem_retired[0] += (uint64_t)e->smem_replays[0];
  smem_retired[1] += (uint64_t)e->smem_replays[1];
  if (x->has_rd) {
    uint32_t missing = x->wr_mask & ~e->seen_mask;
    uint32_t extra = e->seen_mask & ~x->wr_mask;
    if (missing)
      error("warp %d seq %d pc 0x%08x: no result for lanes 0x%08x of register %d", warp, seq,
            e->pc, missing, x->rd);
    if (extra)
      error("warp %d seq %d pc 0x%08x: result for lanes 0x%08x that the model leaves unwritten",
            warp, seq, e->pc, extra);
    uint32_t bus_lanes = bus_error_lanes(e);
    int mismatches = 0;
    for (int lane = 0; lane < ABY_THREADS; lane++) {
      if (!((x->wr_mask & e->seen_mask) >> lane & 1)) continue;
      if ((x->undefined | bus_lanes) >> lane & 1) continue;
      compared_lanes++;
      int ok;
      if (x->is_amo) ok = 1;
      else if (x->approx) ok = aby_f_within_ulp(x->value[lane], e->seen[lane], 2);
      else ok = x->value[lane] == e->seen[lane];
      if (!ok && mismatches++ < 4)
        error("warp %d seq %d pc 0x%08x insn 0x%08x lane %d reg %d: expected 0x%08x, seen 0x%08x",
              warp, seq, e->pc, x->insn, lane, x->rd, x->value[lane], e->seen[lane]);
    }
    /* order-free results (AMO return values, special functions, shared memory the CTA has
       not written) are taken from the DUT */
    if (x->is_amo) check_amo_order(e, warp, seq, x->wr_mask & ~bus_lanes);
    uint32_t free_lanes = (x->is_amo || x->approx ? x->wr_mask : x->undefined) | bus_lanes;
    if (free_lanes)
      aby_model_set_reg(&model, warp, x->rd, free_lanes & e->seen_mask, e->seen);
  } else if (e->seen_mask) {
    error("warp %d seq %d pc 0x%08x insn 0x%08x: register data written, model has no destination",
          warp, seq, e->pc, x->insn);
  }
  retire(warp, e);
}

void tb_wb(int port, int warp, int seq, int pc, int mask, int rd, int rd_en, int rd_fp,
           int wr_en, int beat, int last, int lanes, const svBitVecVal *data, int killed) {
  header_t h = {port, 1, (uint32_t)pc, rd_en, rd, 1, rd_fp};
  entry_t *e = find(warp, seq, &h, (uint32_t)mask, -1, lanes, "write-back");
  if (!e) return;
  if (killed) e->killed = 1;
  if (!e->killed) {
    /* a divergent JALR writes back only its jumping lanes; finish() checks them against the
       model's write mask */
    int jalr = (e->expect.insn & 0x7F) == 0x67;
    int mask_ok = jalr ? ((uint32_t)mask & ~e->mask) == 0 : (uint32_t)mask == e->mask;
    if ((uint32_t)pc != e->pc || !mask_ok)
      error("write-back port %d warp %d seq %d: pc 0x%08x mask 0x%08x, issued pc 0x%08x mask 0x%08x",
            port, warp, seq, pc, mask, e->pc, e->mask);
    if (wr_en) {
      if (!e->expect.has_rd || e->expect.rd != rd || e->expect.rd_fp != rd_fp)
        error("warp %d seq %d pc 0x%08x: writes register %d (fp %d), model destination %d (fp %d)",
              warp, seq, pc, rd, rd_fp, e->expect.has_rd ? e->expect.rd : -1, e->expect.rd_fp);
      else
        collect(e, warp, seq, beat, (uint32_t)mask >> (beat * lanes), lanes, data, "write-back");
    }
  }
  if (!last) return;
  if (e->killed) {
    retire(warp, e);
    return;
  }
  finish(e, warp, seq);
}

/* The issue number of the instruction that a write-back or an LSU register write of cycle now
   belongs to, for probes that also see the monitor's ports, or -1. It matches as the monitor
   does, and also finds an instruction that the monitor retired earlier in the same cycle. */
long long tb_wb_number(int port, int warp, int seq, int pc, int mask, int rd, int rd_en,
                       int rd_fp, long long now) {
  if (warp < 0 || warp >= ABY_MAX_WARPS) return -1;
  header_t h = {port, 1, (uint32_t)pc, rd_en, rd, 1, rd_fp};
  int ambiguous;
  entry_t *e = match(warp, seq, &h, (uint32_t)mask, -1, 0, (uint64_t)now, 1, &ambiguous);
  return e ? (long long)e->number : -1;
}

long long tb_mrfwr_number(int warp, int seq, int rd, int beat, int lane_mask, int lanes,
                          long long now) {
  if (warp < 0 || warp >= ABY_MAX_WARPS) return -1;
  header_t h = {UNIT_LSU, 0, 0, 1, rd, 0, 0};
  int ambiguous;
  entry_t *e = match(warp, seq, &h, (uint32_t)lane_mask, beat, lanes, (uint64_t)now, 1,
                     &ambiguous);
  return e ? (long long)e->number : -1;
}

/* A line request taken by the L1: the issue number of its instruction when it was that
   instruction's last line, otherwise -1 */
long long tb_dmem_request(int warp, int kind) {
  if (warp < 0 || warp >= ABY_MAX_WARPS || global_untracked[warp]) return -1;
  if (global_count[warp] == 0) {
    error("line request of warp %d (kind %d), which has no global access left in the model", warp,
          kind);
    global_clear(warp, 1);
    return -1;
  }
  global_access_t *a = &global_queue[warp][global_head[warp]];
  if (a->kind != kind) {
    error("line request of warp %d has kind %d, its next global access (issue %llu, seq %d) has "
          "kind %d", warp, kind, (unsigned long long)a->number, a->seq, a->kind);
    global_clear(warp, 1);
    return -1;
  }
  if (--a->lines > 0) return -1;
  global_head[warp] = (global_head[warp] + 1) % GLOBAL_QUEUE;
  global_count[warp]--;
  global_matched++;
  return (long long)a->number;
}

/* Counters 6, 13 and 2 plus 3 as the SM read them, against the model's own run */
static void counter_range(const char *name, long long seen, uint64_t low, uint64_t allowed) {
  uint64_t high = low + allowed;
  printf("monitor: counter %s %lld, model %llu, allowed %llu to %llu\n", name, seen,
         (unsigned long long)low, (unsigned long long)low, (unsigned long long)high);
  if (seen < 0 || (uint64_t)seen < low || (uint64_t)seen > high)
    error("counter %s reads %lld, the model ran %llu and %llu faulting memory instructions "
          "allow %llu to %llu", name, seen, (unsigned long long)low,
          (unsigned long long)memory_faults, (unsigned long long)low,
          (unsigned long long)high);
}

int tb_counter_model_check(long long issue_used, long long fma_issues, long long sources) {
  int before = errors;
  printf("monitor: %llu instructions stepped, %llu faulting memory instructions, %llu issued "
         "past a fault, %llu issued by %llu warps of killed CTAs after the kill\n",
         (unsigned long long)stepped, (unsigned long long)memory_faults,
         (unsigned long long)behind_fault, (unsigned long long)after_kill,
         (unsigned long long)killed_warps);
  uint64_t kill_issues = (uint64_t)KILL_EXTRA_ISSUES * killed_warps;
  counter_range("issue slots used", issue_used, stepped,
                FAULT_EXTRA_ISSUES * memory_faults + kill_issues);
  counter_range("FMA issues", fma_issues, stepped_fma,
                FAULT_EXTRA_ISSUES * memory_faults + kill_issues);
  counter_range("RFC read hits and misses", sources, stepped_sources,
                FAULT_EXTRA_SOURCES * memory_faults + 3 * kill_issues);
  return errors - before;
}

/* Register writes that the load-store unit's response stage makes for an instruction: one per
   global line of a load or atomic with a destination, and one for the shared part of a mixed
   one. Zero when the instruction writes nothing there or its warp was killed. */
int tb_result_lines(int warp, long long number) {
  if (warp < 0 || warp >= ABY_MAX_WARPS || number < 0) return 0;
  const entry_t *e = by_number(warp, (uint64_t)number);
  if (!e) return 0;
  const aby_result_t *x = &e->expect;
  if (!e->valid || e->killed || x->status != ABY_STEP_OK || !x->has_rd || !x->global_lanes)
    return 0;
  uint32_t line[ABY_THREADS];
  int lines = 0;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(x->global_lanes >> lane & 1)) continue;
    uint32_t l = x->mem_addr[lane] >> 7;
    int seen = 0;
    for (int i = 0; i < lines; i++) seen |= line[i] == l;
    if (!seen) line[lines++] = l;
  }
  return lines + (x->shared_lanes != 0);
}

void tb_cta_kill(int cta) {
  if (cta < 0 || cta >= ABY_MAX_CTAS) return;
  if (!kill_view_valid) take_kill_view();
  model.cta[cta].killed = 1;
  cta_killed[cta] = 1;
  cta_kill_cycle[cta] = cycle;
  for (int w = 0; w < ABY_MAX_WARPS; w++) {
    if (!model.warp[w].valid || model.warp[w].cta != cta) continue;
    global_clear(w, 1);
    if (!model.warp[w].ended) killed_warps++;
  }
  kills++;
  for (int w = 0; w < ABY_MAX_WARPS; w++) {
    if (!model.warp[w].valid || model.warp[w].cta != cta) continue;
    const flight_t *f = &flight[w];
    for (uint64_t n = f->oldest; n < f->next; n++) {
      const entry_t *e = slot_of(f, n);
      if (!e->valid || e->killed || e->expect.status != ABY_STEP_OK) continue;
      for (int lane = 0; lane < ABY_THREADS; lane++)
        if (e->expect.global_stores >> lane & 1)
          add_racy(w, e->expect.is_amo, e->expect.mem_addr[lane], e->expect.mem_size,
                   e->expect.mem_old[lane]);
    }
  }
}

int tb_kills(void) { return kills; }

/* Debug reads while halted. Every issued instruction has written back by then, so the model's
   state is the architectural state of each warp that is still running. */
int tb_debug_warp(int warp) {
  if (warp < 0 || warp >= ABY_MAX_WARPS) return 0;
  const aby_warp_t *w = &model.warp[warp];
  return w->valid && !w->ended && !model.cta[w->cta].killed;
}

int tb_debug_regs(void) { return (int)(model.kernel.nx + model.kernel.nf); }

void tb_debug_check_warp(int warp, int pc, int active, int live) {
  const aby_warp_t *w = &model.warp[warp];
  if ((uint32_t)pc != w->pc || (uint32_t)active != w->active || (uint32_t)live != w->live)
    error("debug: warp %d reads pc 0x%08x active 0x%08x live 0x%08x, model pc 0x%08x active "
          "0x%08x live 0x%08x", warp, pc, active, live, w->pc, w->active, w->live);
}

void tb_debug_check_reg(int warp, int reg, int lane, int value) {
  const aby_warp_t *w = &model.warp[warp];
  const aby_kdesc_t *d = &model.kernel;
  uint32_t expect;
  if (reg == 0) {
    /* the hidden register holds the thread's packed index */
    uint32_t t = 32u * (uint32_t)w->index + (uint32_t)lane;
    if (t >= d->cta[0] * d->cta[1] * d->cta[2]) return;
    expect = t % d->cta[0] | (t / d->cta[0]) % d->cta[1] << 10 | t / (d->cta[0] * d->cta[1]) << 20;
  } else if (w->dead[reg] >> lane & 1) {
    return;
  } else {
    expect = (uint32_t)reg < d->nx ? w->xreg[reg][lane] : w->freg[reg - d->nx][lane];
  }
  debug_reads++;
  if ((uint32_t)value != expect)
    error("debug: warp %d register %d lane %d reads 0x%08x, model 0x%08x", warp, reg, lane, value,
          expect);
}

void tb_warp_done(int warp, int killed) {
  int outstanding = 0;
  last_done_cycle = cycle;
  const flight_t *f = &flight[warp];
  for (uint64_t n = f->oldest; n < f->next; n++) {
    entry_t *e = slot_of(f, n);
    if (!e->valid) continue;
    if (killed || e->killed) retire(warp, e);
    else outstanding++;
  }
  if (outstanding) error("warp %d ended with %d instructions outstanding", warp, outstanding);
  aby_warp_t *w = &model.warp[warp];
  if (!killed && w->valid && !w->ended && !model.cta[w->cta].killed)
    error("warp %d ended, model has it live at pc 0x%08x", warp, w->pc);
}

/* The fault record read by the host: where is lane | warp << 8 | cta << 16 | valid << 31 */
int tb_check_fault(int cause, int pc, int where) {
  fault_checked = 1;
  int lane = where & 0x1F;
  int warp = (where >> 8) & 0x3F;
  int warp_valid = (where >> 31) & 1;
  int before = errors;
  if (cause && warp_valid) record_warp = warp;
  if (cs.expect_fault && cause != cs.expect_fault)
    error("fault cause %d, the case expects %d", cause, cs.expect_fault);
  if (!cs.expect_fault && cause)
    error("fault cause %d at pc 0x%08x lane %d warp %d in a case without faults", cause, pc, lane,
          warp);
  if (cs.expect_fault_lane >= 0 && cause && lane != cs.expect_fault_lane)
    error("fault lane %d, the case expects %d", lane, cs.expect_fault_lane);
  if (cs.expect_fault_pc_set && cause && (uint32_t)pc != cs.expect_fault_pc)
    error("fault pc 0x%08x, the case expects 0x%08x", pc, cs.expect_fault_pc);
  /* A bus error on the line the case names belongs to the model's first read of that line.
     Other injected bus errors are not seen by the reference model. */
  if (cause == ABY_F_BUS && warp_valid && cs.read_error_line_set) {
    if (line_fault_lane[warp] < 0)
      error("bus error recorded for warp %d, which the model never saw read line 0x%08x", warp,
            cs.read_error_line);
    else if (lane != line_fault_lane[warp] || (uint32_t)pc != line_fault_pc[warp])
      error("bus error recorded with lane %d pc 0x%08x, the model's first read of line 0x%08x "
            "in warp %d has lowest lane %d on it at pc 0x%08x (first error response at cycle "
            "%llu)", lane, pc, cs.read_error_line, warp, line_fault_lane[warp],
            line_fault_pc[warp], (unsigned long long)first_error_cycle(cs.read_error_line));
  }
  if (!cause || !warp_valid || cause == ABY_F_BUS) return errors - before;
  for (int i = 0; i < model_faults; i++) {
    const fault_t *f = &model_fault[i];
    if (f->cause == cause && f->pc == (uint32_t)pc && f->lane == lane && f->warp == warp)
      return errors - before;
  }

  /* not met at issue, so the warp must stand at the faulting instruction in the copy */
  if (!kill_view_valid) {
    error("fault record cause %d pc 0x%08x warp %d, but no CTA was killed", cause, pc, warp);
    return errors - before;
  }
  aby_warp_t *w = &kill_view.warp[warp];
  if (!w->valid || w->pc != (uint32_t)pc) {
    error("fault record pc 0x%08x warp %d, model warp at pc 0x%08x when the first CTA was killed",
          pc, warp, w->pc);
    return errors - before;
  }
  kill_view.cta[w->cta].killed = 0;
  aby_result_t r;
  aby_model_step(&kill_view, warp, &r);
  if (r.status != ABY_STEP_FAULT || r.fault_cause != cause || r.fault_lane != lane)
    error("fault record cause %d lane %d at pc 0x%08x, model gives status %d cause %d lane %d",
          cause, lane, pc, r.status, r.fault_cause, r.fault_lane);
  return errors - before;
}

void tb_report_outstanding(void) {
  int shown = 0;
  for (int w = 0; w < ABY_MAX_WARPS; w++) {
    const flight_t *f = &flight[w];
    for (uint64_t n = f->oldest; n < f->next; n++) {
      const entry_t *e = slot_of(f, n);
      if (!e->valid || shown++ >= 16) continue;
      printf("outstanding: warp %d issue %llu seq %d pc 0x%08x insn 0x%08x mask 0x%08x issued at "
             "cycle %llu%s\n", w, (unsigned long long)n, e->seq, e->pc, e->insn, e->mask,
             (unsigned long long)e->issue_cycle, e->killed ? " (killed)" : "");
    }
  }
  for (int w = 0; w < ABY_MAX_WARPS; w++) {
    aby_warp_t *mw = &model.warp[w];
    if (mw->valid && !mw->ended && !model.cta[mw->cta].killed)
      printf("model: warp %d at pc 0x%08x active 0x%08x%s\n", w, mw->pc, mw->active,
             mw->at_barrier ? " waiting at a barrier" : "");
  }
  fflush(stdout);
}

/* Least number of ambiguous matches a case must reach, from +ambiguous_min */
void tb_ambiguous_min(long long count) { ambiguous_min = count > 0 ? (uint64_t)count : 0; }

int tb_final_check(void) {
  int before = errors;
  for (int w = 0; w < ABY_MAX_WARPS; w++) {
    const flight_t *f = &flight[w];
    for (uint64_t n = f->oldest; n < f->next; n++) {
      const entry_t *e = slot_of(f, n);
      if (e->valid && !e->killed)
        error("warp %d issue %llu seq %d pc 0x%08x issued at cycle %llu never completed", w,
              (unsigned long long)n, e->seq, e->pc, (unsigned long long)e->issue_cycle);
    }
  }
  if (kernels_started != accepted_count)
    error("%d kernels accepted, %d started", accepted_count, kernels_started);
  for (int k = 0; k < accepted_count; k++) {
    const aby_kdesc_t *d = &cs.launch[accepted[k]].desc;
    int ctas = (int)(d->grid[0] * d->grid[1] * d->grid[2]);
    if (kernel_cta_count[accepted[k]] != ctas)
      error("kernel %d ran %d CTAs of %d", accepted[k], kernel_cta_count[accepted[k]], ctas);
  }
  if (cs.expect_fault && !fault_checked) error("the case expects a fault, none was read");
  if (retired == 0) error("no instruction retired");
  if (cs.memory_check) {
    aby_mem_t *skip = racy_bytes(record_warp);
    int differences = aby_mem_compare_except(model_mem, l2_mem, skip, 10);
    aby_mem_free(skip);
    if (differences) error("final memory: %d words differ from the model", differences);
    int racy_lanes = 0;
    int dropped = 0;
    int wrong = 0;
    for (int i = 0; i < racy_count; i++) {
      const racy_store_t *r = &racy[i];
      if (r->warp == record_warp) continue;
      racy_lanes++;
      int lane_dropped = 0;
      for (uint32_t b = 0; b < (uint32_t)r->size; b++) {
        uint8_t seen = aby_mem_read8(l2_mem, r->addr + b);
        lane_dropped |= seen != aby_mem_read8(model_mem, r->addr + b);
        if (!racy_byte_ok(r->addr + b, seen, record_warp) && wrong++ < 5)
          error("memory 0x%08x: byte 0x%02x is neither the model's 0x%02x nor a value from before "
                "a store in flight at the kill", r->addr + b, seen,
                aby_mem_read8(model_mem, r->addr + b));
      }
      dropped += lane_dropped;
    }
    if (racy_lanes)
      printf("monitor: %d lane stores in flight at a CTA kill, %d of them differ from the model\n",
             racy_lanes, dropped);
  }
  if (aby_golden_check(&cs, initial_mem, l2_mem)) error("kernel outputs differ from plain C");
  if (fma_issued && last_done_cycle > first_start_cycle)
    printf("monitor: FMA issued in %.1f%% of %llu kernel cycles\n",
           100.0 * (double)fma_issued / (double)(last_done_cycle - first_start_cycle),
           (unsigned long long)(last_done_cycle - first_start_cycle));
  if (behind_fault)
    printf("monitor: %llu instructions issued behind their warp's own fault, not compared\n",
           (unsigned long long)behind_fault);
  printf("monitor: widest window of one warp, from its oldest outstanding instruction to its "
         "newest, %llu issues\n", (unsigned long long)widest_span);
  if (debug_reads) printf("monitor: %llu debug register reads compared\n", (unsigned long long)debug_reads);
  if (ambiguous_matches < ambiguous_min)
    error("%llu ambiguous matches, the case asks for at least %llu",
          (unsigned long long)ambiguous_matches, (unsigned long long)ambiguous_min);
  printf("monitor: %llu issued, %llu retired, %llu lanes compared, %llu ambiguous matches, %d "
         "errors\n", (unsigned long long)issued, (unsigned long long)retired,
         (unsigned long long)compared_lanes, (unsigned long long)ambiguous_matches, errors);
  return errors - before;
}
