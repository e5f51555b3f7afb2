/* Warp instruction semantics of Aboyne-SM, one warp instruction per step */
#include <stdarg.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_model.h"

#define OPC_LOAD 0x03
#define OPC_LOAD_FP 0x07
#define OPC_CUSTOM0 0x0B
#define OPC_MISC_MEM 0x0F
#define OPC_OP_IMM 0x13
#define OPC_AUIPC 0x17
#define OPC_STORE 0x23
#define OPC_STORE_FP 0x27
#define OPC_CUSTOM1 0x2B
#define OPC_AMO 0x2F
#define OPC_OP 0x33
#define OPC_LUI 0x37
#define OPC_MADD 0x43
#define OPC_MSUB 0x47
#define OPC_NMSUB 0x4B
#define OPC_NMADD 0x4F
#define OPC_OP_FP 0x53
#define OPC_BRANCH 0x63
#define OPC_JALR 0x67
#define OPC_JAL 0x6F
#define OPC_SYSTEM 0x73

#define ALL_LANES 0xFFFFFFFFu

enum { ENTRY_RECONVERGE = 0, ENTRY_DIVERGE = 1 };

typedef struct {
  aby_model_t *model;
  aby_warp_t *w;
  aby_cta_t *cta;
  aby_result_t *r;
  uint32_t insn;
  uint32_t pc;
  uint32_t active;
  int rd;
  int rs1;
  int rs2;
  int rs3;
  int funct3;
  int funct7;
} ctx_t;

static void set_message(aby_result_t *r, const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(r->message, sizeof(r->message), format, args);
  va_end(args);
}

static int32_t sext(uint32_t value, int bits) {
  return (int32_t)(value << (32 - bits)) >> (32 - bits);
}

static uint32_t imm_i(uint32_t insn) { return (uint32_t)((int32_t)insn >> 20); }
static uint32_t imm_s(uint32_t insn) {
  return (uint32_t)(((int32_t)insn >> 25) << 5) | ((insn >> 7) & 0x1F);
}
static uint32_t imm_b(uint32_t insn) {
  uint32_t v = ((insn >> 31) & 1) << 12 | ((insn >> 7) & 1) << 11 | ((insn >> 25) & 0x3F) << 5 |
               ((insn >> 8) & 0xF) << 1;
  return (uint32_t)sext(v, 13);
}
static uint32_t imm_j(uint32_t insn) {
  uint32_t v = ((insn >> 31) & 1) << 20 | ((insn >> 12) & 0xFF) << 12 | ((insn >> 20) & 1) << 11 |
               ((insn >> 21) & 0x3FF) << 1;
  return (uint32_t)sext(v, 21);
}

/* Registers */
static int illegal(ctx_t *c) {
  c->r->status = ABY_STEP_FAULT;
  c->r->fault_cause = ABY_F_ILLEGAL;
  c->r->fault_lane = c->active ? __builtin_ctz(c->active) : 0;
  return 0;
}

static int core_x(ctx_t *c, int r) { (void)c; return r; }
static int core_f(ctx_t *c, int r) { return (int)c->model->kernel.nx + r; }

static int x_ok(ctx_t *c, int r) { return (uint32_t)r < c->model->kernel.nx || r == 0; }
static int f_ok(ctx_t *c, int r) { return (uint32_t)r < c->model->kernel.nf; }

static int check_dead(ctx_t *c, int core, const char *name) {
  uint32_t dead = c->w->dead[core] & c->active;
  if (dead && c->r->status == ABY_STEP_OK) {
    c->r->status = ABY_STEP_PROGRAM_ERROR;
    set_message(c->r, "read of %s after DEAD without a write (lanes 0x%08x)", name, dead);
  }
  return dead == 0;
}

static void read_x_check(ctx_t *c, int r) {
  if (r == 0) return;
  c->r->sources++;
  char name[8];
  snprintf(name, sizeof(name), "x%d", r);
  check_dead(c, core_x(c, r), name);
}

static void read_f_check(ctx_t *c, int r) {
  c->r->sources++;
  char name[8];
  snprintf(name, sizeof(name), "f%d", r);
  check_dead(c, core_f(c, r), name);
}

static uint32_t rx(ctx_t *c, int r, int lane) { return r ? c->w->xreg[r][lane] : 0; }
static uint32_t rf(ctx_t *c, int r, int lane) { return c->w->freg[r][lane]; }

static void dest_x(ctx_t *c, int r) {
  if (r == 0) return;
  c->r->has_rd = 1;
  c->r->rd = core_x(c, r);
  c->r->rd_fp = 0;
}

static void dest_f(ctx_t *c, int r) {
  c->r->has_rd = 1;
  c->r->rd = core_f(c, r);
  c->r->rd_fp = 1;
}

static void put(ctx_t *c, int lane, uint32_t value) {
  if (!c->r->has_rd) return;
  c->r->value[lane] = value;
  c->r->wr_mask |= 1u << lane;
}

/* Results are committed only after the whole instruction is known not to fault */
static void commit(ctx_t *c) {
  aby_result_t *r = c->r;
  if (!r->has_rd) return;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(r->wr_mask >> lane & 1)) continue;
    if (r->rd_fp)
      c->w->freg[r->rd - c->model->kernel.nx][lane] = r->value[lane];
    else
      c->w->xreg[r->rd][lane] = r->value[lane];
  }
  c->w->dead[r->rd] &= ~r->wr_mask;
}

/* Reconvergence stack */
static int push(ctx_t *c, int kind, uint32_t pc, uint32_t mask) {
  if (c->w->depth >= ABY_STACK_DEPTH) {
    c->r->status = ABY_STEP_FAULT;
    c->r->fault_cause = ABY_F_STACK;
    c->r->fault_lane = __builtin_ctz(c->active);
    return 0;
  }
  aby_stack_entry_t *e = &c->w->stack[c->w->depth++];
  e->valid = 1;
  e->kind = kind;
  e->pc = pc;
  e->mask = mask;
  return 1;
}

static void pop(ctx_t *c) {
  aby_warp_t *w = c->w;
  while (w->depth > 0) {
    aby_stack_entry_t *e = &w->stack[--w->depth];
    uint32_t mask = e->mask & w->live;
    if (!mask) continue;
    w->active = mask;
    w->pc = e->kind == ENTRY_DIVERGE ? e->pc : e->pc + 4;
    return;
  }
  w->active = w->live;
  w->pc = c->pc + 4;
}

static void release_barrier(aby_model_t *model, int cta_slot) {
  aby_cta_t *cta = &model->cta[cta_slot];
  int live = cta->warps - cta->ended_warps;
  if (cta->arrived == 0 || cta->arrived < live) return;
  for (int i = 0; i < ABY_MAX_WARPS; i++) {
    aby_warp_t *w = &model->warp[i];
    if (w->valid && !w->ended && w->cta == cta_slot) w->at_barrier = 0;
  }
  cta->arrived = 0;
}

/* Memory access of one lane */
typedef struct {
  uint32_t addr;
  int shared;
} lane_addr_t;

static int check_access(ctx_t *c, uint32_t active, const uint32_t *addr, int size,
                        lane_addr_t *out) {
  const aby_kdesc_t *k = &c->model->kernel;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(active >> lane & 1)) continue;
    uint32_t a = addr[lane];
    int cause = ABY_F_NONE;
    if (a & (uint32_t)(size - 1))
      cause = ABY_F_MISALIGNED;
    else if (a < ABY_SHARED_WINDOW) {
      if ((uint64_t)a + (uint64_t)size > k->smem) cause = ABY_F_WINDOW;
    } else if (a < k->glob_base || (uint64_t)a + (uint64_t)size > k->glob_limit) {
      cause = ABY_F_WINDOW;
    }
    if (cause != ABY_F_NONE) {
      c->r->status = ABY_STEP_FAULT;
      c->r->fault_cause = cause;
      c->r->fault_lane = lane;
      return 0;
    }
    out[lane].addr = a;
    out[lane].shared = a < ABY_SHARED_WINDOW;
  }
  return 1;
}

static uint32_t mem_load(ctx_t *c, lane_addr_t a, int size, int lane) {
  uint32_t value = 0;
  for (int i = 0; i < size; i++) {
    uint8_t byte;
    if (a.shared) {
      byte = c->cta->smem[a.addr + i];
      if (!c->cta->smem_written[a.addr + i]) c->r->undefined |= 1u << lane;
    } else {
      byte = aby_mem_read8(c->model->mem, a.addr + (uint32_t)i);
    }
    value |= (uint32_t)byte << (8 * i);
  }
  return value;
}

static uint32_t global_bytes(ctx_t *c, lane_addr_t a, int size) {
  uint32_t value = 0;
  if (!a.shared)
    for (int i = 0; i < size; i++)
      value |= (uint32_t)aby_mem_read8(c->model->mem, a.addr + (uint32_t)i) << (8 * i);
  return value;
}

static void mem_store(ctx_t *c, lane_addr_t a, int size, uint32_t value) {
  for (int i = 0; i < size; i++) {
    uint8_t byte = (uint8_t)(value >> (8 * i));
    if (a.shared) {
      c->cta->smem[a.addr + i] = byte;
      c->cta->smem_written[a.addr + i] = 1;
    } else {
      aby_mem_write8(c->model->mem, a.addr + (uint32_t)i, byte);
    }
  }
}

/* Rounding mode of one lane, or -1 when the static mode is reserved */
static int lane_rm(ctx_t *c, int lane) {
  int rm = c->funct3;
  if (rm == 7) return c->w->frm[lane];
  return rm;
}

static int rm_legal(ctx_t *c) { return c->funct3 != 5 && c->funct3 != 6; }

/* Instruction groups */
static void exec_op(ctx_t *c, int is_imm) {
  uint32_t insn = c->insn;
  int f3 = c->funct3;
  int f7 = c->funct7;
  int muldiv = !is_imm && f7 == 0x01;
  if (is_imm) {
    if (f3 == 1 && f7 != 0) { illegal(c); return; }
    if (f3 == 5 && f7 != 0 && f7 != 0x20) { illegal(c); return; }
  } else if (!(f7 == 0 || muldiv || (f7 == 0x20 && (f3 == 0 || f3 == 5)))) {
    illegal(c);
    return;
  }
  if (!x_ok(c, c->rd) || !x_ok(c, c->rs1) || (!is_imm && !x_ok(c, c->rs2))) { illegal(c); return; }
  read_x_check(c, c->rs1);
  if (!is_imm) read_x_check(c, c->rs2);
  dest_x(c, c->rd);
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    uint32_t a = rx(c, c->rs1, lane);
    uint32_t b = is_imm ? imm_i(insn) : rx(c, c->rs2, lane);
    uint32_t v = 0;
    if (muldiv) {
      int64_t sa = (int32_t)a;
      int64_t sb = (int32_t)b;
      switch (f3) {
        case 0: v = a * b; break;
        case 1: v = (uint32_t)((sa * sb) >> 32); break;
        case 2: v = (uint32_t)((sa * (int64_t)(uint64_t)b) >> 32); break;
        case 3: v = (uint32_t)(((uint64_t)a * (uint64_t)b) >> 32); break;
        case 4:
          if (b == 0) v = ALL_LANES;
          else if (a == 0x80000000u && b == ALL_LANES) v = a;
          else v = (uint32_t)((int32_t)a / (int32_t)b);
          break;
        case 5: v = b == 0 ? ALL_LANES : a / b; break;
        case 6:
          if (b == 0) v = a;
          else if (a == 0x80000000u && b == ALL_LANES) v = 0;
          else v = (uint32_t)((int32_t)a % (int32_t)b);
          break;
        default: v = b == 0 ? a : a % b; break;
      }
    } else {
      switch (f3) {
        case 0: v = (!is_imm && f7 == 0x20) ? a - b : a + b; break;
        case 1: v = a << (b & 31); break;
        case 2: v = (int32_t)a < (int32_t)b; break;
        case 3: v = a < b; break;
        case 4: v = a ^ b; break;
        case 5: v = (f7 == 0x20) ? (uint32_t)((int32_t)a >> (b & 31)) : a >> (b & 31); break;
        case 6: v = a | b; break;
        default: v = a & b; break;
      }
    }
    put(c, lane, v);
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static void exec_upper(ctx_t *c, int is_auipc) {
  if (!x_ok(c, c->rd)) { illegal(c); return; }
  dest_x(c, c->rd);
  uint32_t v = (c->insn & 0xFFFFF000u) + (is_auipc ? c->pc : 0);
  for (int lane = 0; lane < ABY_THREADS; lane++)
    if (c->active >> lane & 1) put(c, lane, v);
  commit(c);
  c->w->pc = c->pc + 4;
}

/* The fault is taken before any push or link write, so no lane's control flow changes */
static int target_aligned(ctx_t *c, uint32_t target, int lane) {
  if ((target & 3) == 0) return 1;
  c->r->status = ABY_STEP_FAULT;
  c->r->fault_cause = ABY_F_MISALIGNED;
  c->r->fault_lane = lane;
  return 0;
}

static void exec_branch(ctx_t *c) {
  int f3 = c->funct3;
  if (f3 == 2 || f3 == 3) { illegal(c); return; }
  if (!x_ok(c, c->rs1) || !x_ok(c, c->rs2)) { illegal(c); return; }
  read_x_check(c, c->rs1);
  read_x_check(c, c->rs2);
  uint32_t taken = 0;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    uint32_t a = rx(c, c->rs1, lane);
    uint32_t b = rx(c, c->rs2, lane);
    int t;
    switch (f3) {
      case 0: t = a == b; break;
      case 1: t = a != b; break;
      case 4: t = (int32_t)a < (int32_t)b; break;
      case 5: t = (int32_t)a >= (int32_t)b; break;
      case 6: t = a < b; break;
      default: t = a >= b; break;
    }
    if (t) taken |= 1u << lane;
  }
  uint32_t target = c->pc + imm_b(c->insn);
  if (taken && !target_aligned(c, target, __builtin_ctz(taken))) return;
  uint32_t not_taken = c->active & ~taken;
  if (taken == c->active) {
    c->w->pc = target;
  } else if (taken == 0) {
    c->w->pc = c->pc + 4;
  } else if (target > c->pc) {
    if (!push(c, ENTRY_DIVERGE, c->pc + 4, not_taken)) return;
    c->w->active = taken;
    c->w->pc = target;
  } else {
    if (!push(c, ENTRY_DIVERGE, target, taken)) return;
    c->w->active = not_taken;
    c->w->pc = c->pc + 4;
  }
}

static void exec_jal(ctx_t *c) {
  if (!x_ok(c, c->rd)) { illegal(c); return; }
  uint32_t target = c->pc + imm_j(c->insn);
  if (!target_aligned(c, target, __builtin_ctz(c->active))) return;
  dest_x(c, c->rd);
  for (int lane = 0; lane < ABY_THREADS; lane++)
    if (c->active >> lane & 1) put(c, lane, c->pc + 4);
  commit(c);
  c->w->pc = target;
}

static void exec_jalr(ctx_t *c) {
  if (c->funct3 != 0 || !x_ok(c, c->rd) || !x_ok(c, c->rs1)) { illegal(c); return; }
  read_x_check(c, c->rs1);
  uint32_t target[ABY_THREADS];
  for (int lane = 0; lane < ABY_THREADS; lane++)
    target[lane] = (rx(c, c->rs1, lane) + imm_i(c->insn)) & ~1u;
  int lowest = __builtin_ctz(c->active);
  uint32_t group = 0;
  for (int lane = 0; lane < ABY_THREADS; lane++)
    if ((c->active >> lane & 1) && target[lane] == target[lowest]) group |= 1u << lane;
  /* The lanes pushed back run the JALR again, so only the jumping group checks its target and
     writes rd now. */
  if (!target_aligned(c, target[lowest], lowest)) return;
  if (group != c->active && !push(c, ENTRY_DIVERGE, c->pc, c->active & ~group)) return;
  dest_x(c, c->rd);
  for (int lane = 0; lane < ABY_THREADS; lane++)
    if (group >> lane & 1) put(c, lane, c->pc + 4);
  commit(c);
  c->w->active = group;
  c->w->pc = target[lowest];
}

static void exec_load_store(ctx_t *c, int is_store, int is_fp) {
  int f3 = c->funct3;
  int size;
  if (is_fp) {
    if (f3 != 2) { illegal(c); return; }
    size = 4;
  } else if (is_store) {
    if (f3 > 2) { illegal(c); return; }
    size = 1 << f3;
  } else {
    if (f3 == 3 || f3 > 5) { illegal(c); return; }
    size = 1 << (f3 & 3);
  }
  if (!x_ok(c, c->rs1)) { illegal(c); return; }
  if (is_store && !is_fp && !x_ok(c, c->rs2)) { illegal(c); return; }
  if (is_store && is_fp && !f_ok(c, c->rs2)) { illegal(c); return; }
  if (!is_store && !is_fp && !x_ok(c, c->rd)) { illegal(c); return; }
  if (!is_store && is_fp && !f_ok(c, c->rd)) { illegal(c); return; }
  read_x_check(c, c->rs1);
  if (is_store) {
    if (is_fp) read_f_check(c, c->rs2);
    else read_x_check(c, c->rs2);
  }
  uint32_t addr[ABY_THREADS];
  uint32_t offset = is_store ? imm_s(c->insn) : imm_i(c->insn);
  for (int lane = 0; lane < ABY_THREADS; lane++) addr[lane] = rx(c, c->rs1, lane) + offset;
  lane_addr_t a[ABY_THREADS];
  c->r->is_mem = 1;
  c->r->mem_size = size;
  if (!check_access(c, c->active, addr, size, a)) return;
  if (!is_store) {
    if (is_fp) dest_f(c, c->rd);
    else dest_x(c, c->rd);
  }
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    c->r->mem_addr[lane] = a[lane].addr;
    if (a[lane].shared) c->r->shared_lanes |= 1u << lane;
    if (is_store) {
      uint32_t v = is_fp ? rf(c, c->rs2, lane) : rx(c, c->rs2, lane);
      c->r->mem_old[lane] = global_bytes(c, a[lane], size);
      mem_store(c, a[lane], size, v);
      c->r->mem_addr[lane] = a[lane].addr;
      if (!a[lane].shared) c->r->global_stores |= 1u << lane;
    } else {
      uint32_t v = mem_load(c, a[lane], size, lane);
      if (!a[lane].shared) c->r->global_lanes |= 1u << lane;
      if (f3 == 0) v = (uint32_t)sext(v, 8);
      if (f3 == 1) v = (uint32_t)sext(v, 16);
      put(c, lane, v);
    }
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

uint32_t aby_amo_apply(int op, uint32_t old, uint32_t b, uint32_t compare) {
  switch (op) {
    case 0x01: return b;
    case 0x00: return old + b;
    case 0x04: return old ^ b;
    case 0x0C: return old & b;
    case 0x08: return old | b;
    case 0x10: return (int32_t)old < (int32_t)b ? old : b;
    case 0x14: return (int32_t)old > (int32_t)b ? old : b;
    case 0x18: return old < b ? old : b;
    case 0x1C: return old > b ? old : b;
    default: return old == compare ? b : old;
  }
}

int aby_line_lowest_lane(const aby_result_t *r, uint32_t line) {
  for (int lane = 0; lane < ABY_THREADS; lane++)
    if ((r->global_lanes >> lane & 1) && (r->mem_addr[lane] & ~127u) == (line & ~127u))
      return lane;
  return -1;
}

static void exec_amo(ctx_t *c) {
  int f5 = c->funct7 >> 2;
  if (c->funct3 != 2) { illegal(c); return; }
  switch (f5) {
    case 0x01: case 0x00: case 0x04: case 0x0C: case 0x08:
    case 0x10: case 0x14: case 0x18: case 0x1C: case 0x05:
      break;
    default: illegal(c); return;
  }
  if (!x_ok(c, c->rd) || !x_ok(c, c->rs1) || !x_ok(c, c->rs2)) { illegal(c); return; }
  read_x_check(c, c->rs1);
  read_x_check(c, c->rs2);
  if (f5 == 0x05) read_x_check(c, c->rd);
  uint32_t addr[ABY_THREADS];
  for (int lane = 0; lane < ABY_THREADS; lane++) addr[lane] = rx(c, c->rs1, lane);
  lane_addr_t a[ABY_THREADS];
  c->r->is_mem = 1;
  c->r->mem_size = 4;
  if (!check_access(c, c->active, addr, 4, a)) return;
  c->r->is_amo = 1;
  dest_x(c, c->rd);
  c->r->amo_op = f5;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    uint32_t old = mem_load(c, a[lane], 4, lane);
    uint32_t b = rx(c, c->rs2, lane);
    uint32_t compare = rx(c, c->rd, lane);
    int was_undefined = c->r->undefined >> lane & 1;
    c->r->mem_old[lane] = global_bytes(c, a[lane], 4);
    mem_store(c, a[lane], 4, aby_amo_apply(f5, old, b, compare));
    /* an update of an undefined word stays undefined, except a swap */
    if (was_undefined && f5 != 0x01) memset(&c->cta->smem_written[a[lane].addr], 0, 4);
    if (!a[lane].shared) c->r->is_global_amo = 1;
    else c->r->amo_shared |= 1u << lane;
    if (a[lane].shared) c->r->shared_lanes |= 1u << lane;
    c->r->amo_addr[lane] = a[lane].addr;
    c->r->mem_addr[lane] = a[lane].addr;
    if (!a[lane].shared) c->r->global_lanes |= 1u << lane;
    if (!a[lane].shared) c->r->global_stores |= 1u << lane;
    c->r->amo_operand[lane] = b;
    c->r->amo_compare[lane] = compare;
    /* the rd value is also the compare value of later lanes' AMOCAS, so keep it aside */
    if (c->r->has_rd) {
      c->r->value[lane] = old;
      c->r->wr_mask |= 1u << lane;
    }
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static uint32_t csr_read(aby_warp_t *w, int csr, int lane) {
  if (csr == 1) return w->fflags[lane];
  if (csr == 2) return w->frm[lane];
  return (uint32_t)w->frm[lane] << 5 | w->fflags[lane];
}

static void csr_write(aby_warp_t *w, int csr, int lane, uint32_t v) {
  uint32_t frm = csr == 2 ? (v & 7) : (v >> 5) & 7;
  if (csr != 2) w->fflags[lane] = v & 0x1F;
  if (csr != 1) w->frm[lane] = frm >= 5 ? 0 : (uint8_t)frm;
}

static void exec_system(ctx_t *c) {
  int f3 = c->funct3;
  int csr = (int)(c->insn >> 20);
  if (f3 == 0 || f3 == 4 || csr < 1 || csr > 3) { illegal(c); return; }
  int immediate = f3 >= 5;
  if (!x_ok(c, c->rd) || (!immediate && !x_ok(c, c->rs1))) { illegal(c); return; }
  if (!immediate) read_x_check(c, c->rs1);
  dest_x(c, c->rd);
  int op = f3 & 3;
  int writes = op == 1 || c->rs1 != 0;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    uint32_t old = csr_read(c->w, csr, lane);
    uint32_t src = immediate ? (uint32_t)c->rs1 : rx(c, c->rs1, lane);
    put(c, lane, old);
    if (!writes) continue;
    uint32_t v = op == 1 ? src : op == 2 ? (old | src) : (old & ~src);
    csr_write(c->w, csr, lane, v);
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static void raise_flags(ctx_t *c, int lane, int flags) { c->w->fflags[lane] |= (uint8_t)flags; }

static void exec_fma(ctx_t *c, int opcode) {
  if (((c->insn >> 25) & 3) != 0 || !rm_legal(c)) { illegal(c); return; }
  if (!f_ok(c, c->rd) || !f_ok(c, c->rs1) || !f_ok(c, c->rs2) || !f_ok(c, c->rs3)) { illegal(c); return; }
  read_f_check(c, c->rs1);
  read_f_check(c, c->rs2);
  read_f_check(c, c->rs3);
  dest_f(c, c->rd);
  int negate_product = opcode == OPC_NMSUB || opcode == OPC_NMADD;
  int negate_addend = opcode == OPC_MSUB || opcode == OPC_NMADD;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    int flags = 0;
    uint32_t v = aby_f_fma(rf(c, c->rs1, lane), rf(c, c->rs2, lane), rf(c, c->rs3, lane),
                           negate_product, negate_addend, lane_rm(c, lane), &flags);
    raise_flags(c, lane, flags);
    put(c, lane, v);
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static void exec_op_fp(ctx_t *c) {
  int f7 = c->funct7;
  int f3 = c->funct3;
  int rs2 = c->rs2;
  /* operand and result classes: 'f' FP register, 'x' integer register, '-' unused */
  char src1 = 'f';
  char src2 = 'f';
  char dst = 'f';
  int rounds = 0;
  switch (f7) {
    case 0x00: case 0x04: case 0x08: case 0x0C: rounds = 1; break;
    case 0x2C: if (rs2 != 0) { illegal(c); return; } rounds = 1; src2 = '-'; break;
    case 0x10: if (f3 > 2) { illegal(c); return; } break;
    case 0x14: if (f3 > 1) { illegal(c); return; } break;
    case 0x50: if (f3 > 2) { illegal(c); return; } dst = 'x'; break;
    case 0x60: if (rs2 > 1) { illegal(c); return; } rounds = 1; src2 = '-'; dst = 'x'; break;
    case 0x68: if (rs2 > 1) { illegal(c); return; } rounds = 1; src1 = 'x'; src2 = '-'; break;
    case 0x70: if (rs2 != 0 || f3 > 1) { illegal(c); return; } src2 = '-'; dst = 'x'; break;
    case 0x78: if (rs2 != 0 || f3 != 0) { illegal(c); return; } src1 = 'x'; src2 = '-'; break;
    default: illegal(c); return;
  }
  if (rounds && !rm_legal(c)) { illegal(c); return; }
  if ((src1 == 'f' && !f_ok(c, c->rs1)) || (src1 == 'x' && !x_ok(c, c->rs1)) ||
      (src2 == 'f' && !f_ok(c, rs2)) || (dst == 'f' && !f_ok(c, c->rd)) ||
      (dst == 'x' && !x_ok(c, c->rd))) {
    illegal(c);
    return;
  }
  if (src1 == 'f') read_f_check(c, c->rs1);
  else read_x_check(c, c->rs1);
  if (src2 == 'f') read_f_check(c, rs2);
  if (dst == 'f') dest_f(c, c->rd);
  else dest_x(c, c->rd);
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    uint32_t a = src1 == 'f' ? rf(c, c->rs1, lane) : rx(c, c->rs1, lane);
    uint32_t b = src2 == 'f' ? rf(c, rs2, lane) : 0;
    int rm = lane_rm(c, lane);
    int flags = 0;
    uint32_t v = 0;
    switch (f7) {
      case 0x00: v = aby_f_add(a, b, rm, &flags); break;
      case 0x04: v = aby_f_sub(a, b, rm, &flags); break;
      case 0x08: v = aby_f_mul(a, b, rm, &flags); break;
      case 0x0C: v = aby_f_div(a, b, rm, &flags); break;
      case 0x2C: v = aby_f_sqrt(a, rm, &flags); break;
      case 0x10:
        if (f3 == 0) v = (a & 0x7FFFFFFFu) | (b & 0x80000000u);
        else if (f3 == 1) v = (a & 0x7FFFFFFFu) | (~b & 0x80000000u);
        else v = a ^ (b & 0x80000000u);
        break;
      case 0x14: v = aby_f_min(a, b, f3 == 1, &flags); break;
      case 0x50: v = aby_f_cmp(a, b, f3 == 2 ? 0 : f3 == 1 ? 1 : 2, &flags); break;
      case 0x60: v = aby_f_to_int(a, rs2 == 1, rm, &flags); break;
      case 0x68: v = aby_f_from_int(a, rs2 == 1, rm, &flags); break;
      case 0x70: v = f3 == 0 ? a : aby_f_class(a); break;
      default: v = a; break;
    }
    raise_flags(c, lane, flags);
    put(c, lane, v);
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static void exec_sfu(ctx_t *c) {
  if (c->funct3 != 0 || c->rs2 != 0 || c->funct7 > 3) { illegal(c); return; }
  if (!f_ok(c, c->rd) || !f_ok(c, c->rs1)) { illegal(c); return; }
  read_f_check(c, c->rs1);
  dest_f(c, c->rd);
  c->r->approx = 1;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(c->active >> lane & 1)) continue;
    int flags = 0;
    uint32_t v = aby_f_sfu(rf(c, c->rs1, lane), c->funct7, &flags);
    raise_flags(c, lane, flags);
    put(c, lane, v);
  }
  commit(c);
  c->w->pc = c->pc + 4;
}

static uint32_t getid(ctx_t *c, int sel, int lane) {
  const aby_kdesc_t *k = &c->model->kernel;
  uint32_t t = (uint32_t)c->w->index * 32 + (uint32_t)lane;
  switch (sel) {
    case 0: return t % k->cta[0];
    case 1: return (t / k->cta[0]) % k->cta[1];
    case 2: return t / (k->cta[0] * k->cta[1]);
    case 3: case 4: case 5: return c->cta->id[sel - 3];
    case 6: case 7: case 8: return k->cta[sel - 6];
    case 9: case 10: case 11: return k->grid[sel - 9];
    case 12: return (uint32_t)c->w->index;
    case 13: return (uint32_t)lane;
    default: return k->arg;
  }
}

static void exec_simt(ctx_t *c) {
  uint32_t insn = c->insn;
  int f3 = c->funct3;
  aby_warp_t *w = c->w;
  uint32_t imm = insn >> 20;
  switch (f3) {
    case 0: /* SSY */
      if (c->rs1 || c->rs2) { illegal(c); return; }
      if (!push(c, ENTRY_RECONVERGE, c->pc + imm_b(insn), c->active)) return;
      w->pc = c->pc + 4;
      return;
    case 1: /* SYNC */
      if (c->rd || c->rs1 || imm) { illegal(c); return; }
      pop(c);
      return;
    case 2: { /* PRED */
      if (c->rd || imm || !x_ok(c, c->rs1)) { illegal(c); return; }
      read_x_check(c, c->rs1);
      uint32_t keep = 0;
      for (int lane = 0; lane < ABY_THREADS; lane++)
        if ((c->active >> lane & 1) && rx(c, c->rs1, lane)) keep |= 1u << lane;
      if (keep == 0) {
        pop(c);
      } else {
        w->active = keep;
        w->pc = c->pc + 4;
      }
      return;
    }
    case 3: /* BAR */
      if (c->rd || c->rs1 || imm) { illegal(c); return; }
      w->pc = c->pc + 4;
      w->at_barrier = 1;
      c->cta->arrived++;
      release_barrier(c->model, w->cta);
      return;
    case 4: /* EXIT */
      if (c->rd || c->rs1 || imm) { illegal(c); return; }
      w->live &= ~c->active;
      if (w->live == 0) {
        w->ended = 1;
        w->active = 0;
        c->cta->ended_warps++;
        release_barrier(c->model, w->cta);
      } else {
        pop(c);
      }
      return;
    case 5: { /* GETID */
      int sel = (int)(imm & 0xF);
      if (c->rs1 || (imm >> 4) || sel == 15 || !x_ok(c, c->rd)) { illegal(c); return; }
      /* the thread index comes from the hidden register, core register 0 */
      if (sel <= 2) c->r->sources++;
      dest_x(c, c->rd);
      for (int lane = 0; lane < ABY_THREADS; lane++)
        if (c->active >> lane & 1) put(c, lane, getid(c, sel, lane));
      commit(c);
      w->pc = c->pc + 4;
      return;
    }
    case 6: { /* DEAD */
      if (c->funct7 >> 3) { illegal(c); return; }
      int field[3] = {c->rd, c->rs1, c->rs2};
      int core[3];
      int used[3];
      for (int i = 0; i < 3; i++) {
        int fp = (c->funct7 >> i) & 1;
        used[i] = fp || field[i] != 0;
        if (!used[i]) continue;
        if (fp ? !f_ok(c, field[i]) : !x_ok(c, field[i])) { illegal(c); return; }
        core[i] = fp ? core_f(c, field[i]) : core_x(c, field[i]);
      }
      for (int i = 0; i < 3; i++)
        if (used[i]) w->dead[core[i]] |= c->active;
      w->pc = c->pc + 4;
      return;
    }
    default: illegal(c); return;
  }
}

/* Model state */
void aby_model_init(aby_model_t *model, aby_mem_t *mem) {
  for (int i = 0; i < ABY_MAX_CTAS; i++) {
    free(model->cta[i].smem);
    free(model->cta[i].smem_written);
  }
  memset(model, 0, sizeof(*model));
  model->mem = mem;
  model->first_fault_cause = ABY_F_NONE;
}

void aby_model_start_kernel(aby_model_t *model, const aby_kdesc_t *desc) {
  model->kernel = *desc;
  model->kernel_valid = 1;
}

int aby_model_warps_per_cta(const aby_kdesc_t *desc) {
  uint32_t threads = desc->cta[0] * desc->cta[1] * desc->cta[2];
  return (int)((threads + 31) / 32);
}

void aby_model_start_cta(aby_model_t *model, int cta_slot, const uint32_t id[3]) {
  aby_cta_t *cta = &model->cta[cta_slot];
  free(cta->smem);
  free(cta->smem_written);
  memset(cta, 0, sizeof(*cta));
  cta->valid = 1;
  memcpy(cta->id, id, sizeof(cta->id));
  cta->warps = aby_model_warps_per_cta(&model->kernel);
  /* Fill shared memory with a non-zero pattern, so a kernel that expects zeros at CTA start
     fails its own checks on the model alone. */
  size_t bytes = model->kernel.smem ? model->kernel.smem : 4;
  cta->smem = malloc(bytes);
  memset(cta->smem, 0xA5, bytes);
  cta->smem_written = calloc(bytes, 1);
}

void aby_model_launch_warp(aby_model_t *model, int warp, int cta_slot, int index, uint32_t pc,
                           uint32_t mask) {
  aby_warp_t *w = &model->warp[warp];
  memset(w, 0, sizeof(*w));
  w->valid = 1;
  w->cta = cta_slot;
  w->index = index;
  w->pc = pc;
  w->active = mask;
  w->live = mask;
}

int aby_model_cta_done(const aby_model_t *model, int cta_slot) {
  const aby_cta_t *cta = &model->cta[cta_slot];
  return cta->valid && (cta->killed || cta->ended_warps == cta->warps);
}

void aby_model_end_cta(aby_model_t *model, int cta_slot) {
  aby_cta_t *cta = &model->cta[cta_slot];
  for (int i = 0; i < ABY_MAX_WARPS; i++)
    if (model->warp[i].valid && model->warp[i].cta == cta_slot) model->warp[i].valid = 0;
  free(cta->smem);
  free(cta->smem_written);
  cta->smem = NULL;
  cta->smem_written = NULL;
  cta->valid = 0;
}

void aby_model_set_reg(aby_model_t *model, int warp, int core_reg, uint32_t lane_mask,
                       const uint32_t *value) {
  aby_warp_t *w = &model->warp[warp];
  int nx = (int)model->kernel.nx;
  for (int lane = 0; lane < ABY_THREADS; lane++) {
    if (!(lane_mask >> lane & 1)) continue;
    if (core_reg >= nx)
      w->freg[core_reg - nx][lane] = value[lane];
    else if (core_reg > 0)
      w->xreg[core_reg][lane] = value[lane];
  }
}

static void record_fault(aby_model_t *model, int warp, aby_result_t *r) {
  aby_warp_t *w = &model->warp[warp];
  aby_cta_t *cta = &model->cta[w->cta];
  if (model->first_fault_cause == ABY_F_NONE) {
    model->first_fault_cause = r->fault_cause;
    model->first_fault_lane = r->fault_lane;
    model->first_fault_warp = warp;
    model->first_fault_cta = w->cta;
    model->first_fault_pc = r->pc;
  }
  model->fault_count++;
  cta->killed = 1;
  r->has_rd = 0;
  r->wr_mask = 0;
}

void aby_model_step(aby_model_t *model, int warp, aby_result_t *result) {
  memset(result, 0, sizeof(*result));
  aby_warp_t *w = &model->warp[warp];
  if (warp < 0 || warp >= ABY_MAX_WARPS || !w->valid || w->ended || w->at_barrier ||
      model->cta[w->cta].killed) {
    result->status = ABY_STEP_NOT_RUNNABLE;
    set_message(result, "warp %d cannot issue (valid %d ended %d barrier %d)", warp,
                w->valid, w->ended, w->at_barrier);
    return;
  }
  ctx_t c;
  memset(&c, 0, sizeof(c));
  c.model = model;
  c.w = w;
  c.cta = &model->cta[w->cta];
  c.r = result;
  c.pc = w->pc;
  c.active = w->active;
  c.insn = aby_mem_read32(model->mem, w->pc);
  c.rd = (int)(c.insn >> 7) & 0x1F;
  c.rs1 = (int)(c.insn >> 15) & 0x1F;
  c.rs2 = (int)(c.insn >> 20) & 0x1F;
  c.rs3 = (int)(c.insn >> 27) & 0x1F;
  c.funct3 = (int)(c.insn >> 12) & 7;
  c.funct7 = (int)(c.insn >> 25) & 0x7F;
  result->pc = c.pc;
  result->insn = c.insn;
  result->mask = c.active;

  /* a fault must leave the warp unchanged, so work on a copy of the control state */
  aby_warp_t saved_control;
  memcpy(&saved_control, w, offsetof(aby_warp_t, xreg));
  uint8_t saved_flags[ABY_THREADS];
  memcpy(saved_flags, w->fflags, sizeof(saved_flags));

  int opcode = (int)(c.insn & 0x7F);
  switch (opcode) {
    case OPC_OP_IMM: exec_op(&c, 1); break;
    case OPC_OP: exec_op(&c, 0); break;
    case OPC_LUI: exec_upper(&c, 0); break;
    case OPC_AUIPC: exec_upper(&c, 1); break;
    case OPC_BRANCH: exec_branch(&c); break;
    case OPC_JAL: exec_jal(&c); break;
    case OPC_JALR: exec_jalr(&c); break;
    case OPC_LOAD: exec_load_store(&c, 0, 0); break;
    case OPC_STORE: exec_load_store(&c, 1, 0); break;
    case OPC_LOAD_FP: exec_load_store(&c, 0, 1); break;
    case OPC_STORE_FP: exec_load_store(&c, 1, 1); break;
    case OPC_AMO: exec_amo(&c); break;
    case OPC_MISC_MEM:
      if (c.funct3 != 0) illegal(&c);
      else w->pc = c.pc + 4;
      break;
    case OPC_SYSTEM: exec_system(&c); break;
    case OPC_MADD: case OPC_MSUB: case OPC_NMSUB: case OPC_NMADD: exec_fma(&c, opcode); break;
    case OPC_OP_FP: exec_op_fp(&c); break;
    case OPC_CUSTOM0: exec_simt(&c); break;
    case OPC_CUSTOM1: exec_sfu(&c); break;
    default: illegal(&c); break;
  }

  if (result->status == ABY_STEP_FAULT) {
    /* an illegal instruction reaches the register path with every field but its PC zero */
    if (result->fault_cause == ABY_F_ILLEGAL) result->sources = 0;
    memcpy(w, &saved_control, offsetof(aby_warp_t, xreg));
    memcpy(w->fflags, saved_flags, sizeof(saved_flags));
    record_fault(model, warp, result);
    if (model->verbose)
      printf("model: warp %d pc 0x%08x fault cause %d lane %d\n", warp, c.pc,
             result->fault_cause, result->fault_lane);
    return;
  }
  if (result->status == ABY_STEP_PROGRAM_ERROR) model->program_errors++;
  result->undefined &= result->wr_mask;
  model->undefined_loads += (uint64_t)__builtin_popcount(result->undefined);
  w->retired++;
}
