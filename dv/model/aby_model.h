/* Aboyne-SM transaction-level reference model */
#ifndef ABY_MODEL_H
#define ABY_MODEL_H

#include <stdint.h>

#define ABY_THREADS 32
#define ABY_MAX_WARPS 64
#define ABY_MAX_CTAS 16
#define ABY_STACK_DEPTH 16
#define ABY_CORE_REGS 64
#define ABY_SHARED_WINDOW 0x00010000u

/* Sparse byte-addressed memory */
typedef struct aby_mem aby_mem_t;
aby_mem_t *aby_mem_new(void);
void aby_mem_free(aby_mem_t *mem);
void aby_mem_clear(aby_mem_t *mem);
void aby_mem_copy(aby_mem_t *dst, const aby_mem_t *src);
uint8_t aby_mem_read8(const aby_mem_t *mem, uint32_t addr);
uint32_t aby_mem_read32(const aby_mem_t *mem, uint32_t addr);
void aby_mem_write8(aby_mem_t *mem, uint32_t addr, uint8_t value);
void aby_mem_write32(aby_mem_t *mem, uint32_t addr, uint32_t value);
/* Reports up to max_report differing words and returns the number found */
int aby_mem_compare(const aby_mem_t *expect, const aby_mem_t *seen, int max_report);
/* The same, leaving out the bytes that are non-zero in skip */
int aby_mem_compare_except(const aby_mem_t *expect, const aby_mem_t *seen, const aby_mem_t *skip,
                           int max_report);

/* Kernel descriptor as the host writes it */
typedef struct {
  uint32_t pc;
  uint32_t arg;
  uint32_t grid[3];
  uint32_t cta[3];
  uint32_t nx;
  uint32_t nf;
  uint32_t smem;
  uint32_t glob_base;
  uint32_t glob_limit;
} aby_kdesc_t;

/* Fault causes, as in the register map */
enum {
  ABY_F_NONE = 0,
  ABY_F_ILLEGAL = 1,
  ABY_F_MISALIGNED = 2,
  ABY_F_WINDOW = 3,
  ABY_F_STACK = 4,
  ABY_F_BUS = 5
};

/* Outcome of one warp instruction */
enum {
  ABY_STEP_OK = 0,
  ABY_STEP_FAULT = 1,
  ABY_STEP_PROGRAM_ERROR = 2,
  ABY_STEP_NOT_RUNNABLE = 3
};

typedef struct {
  int status;
  uint32_t pc;
  uint32_t insn;
  uint32_t mask;
  int sources; /* register operands read, x0 left out and the hidden register of GETID in */
  int has_rd;
  int rd;           /* core register number: xi is i, fj is NX + j */
  int rd_fp;
  uint32_t wr_mask; /* lanes whose rd value is defined by this instruction */
  uint32_t value[ABY_THREADS];
  int is_amo;
  int is_global_amo;
  int amo_op; /* funct5 of the AMO */
  uint32_t amo_addr[ABY_THREADS];
  uint32_t amo_shared; /* lanes whose address is in shared memory */
  uint32_t amo_operand[ABY_THREADS];
  uint32_t amo_compare[ABY_THREADS];
  int approx;  /* special-function result, compared within 2 ulp */
  uint32_t undefined; /* lanes that loaded shared memory the CTA has not written */
  int is_mem;
  uint32_t global_lanes; /* lanes of a load or AMO that read global memory */
  uint32_t global_stores; /* lanes of a store or AMO that write global memory */
  int mem_size;
  uint32_t mem_old[ABY_THREADS]; /* global bytes at mem_addr before a lane's store, low first */
  uint32_t mem_addr[ABY_THREADS];
  uint32_t shared_lanes; /* lanes of a memory access in shared memory */
  int fault_cause;
  int fault_lane;
  char message[160];
} aby_result_t;

typedef struct {
  int valid;
  int kind; /* 0 reconvergence, 1 divergence */
  uint32_t pc;
  uint32_t mask;
} aby_stack_entry_t;

typedef struct {
  int valid;
  int ended;
  int cta;
  int index;
  int at_barrier;
  uint32_t pc;
  uint32_t active;
  uint32_t live;
  int depth;
  aby_stack_entry_t stack[ABY_STACK_DEPTH];
  uint32_t xreg[32][ABY_THREADS];
  uint32_t freg[32][ABY_THREADS];
  uint8_t frm[ABY_THREADS];
  uint8_t fflags[ABY_THREADS];
  uint32_t dead[ABY_CORE_REGS];
  uint64_t retired;
} aby_warp_t;

typedef struct {
  int valid;
  int killed;
  uint32_t id[3];
  int warps;
  int ended_warps;
  int arrived;
  uint8_t *smem;
  uint8_t *smem_written;
} aby_cta_t;

typedef struct {
  aby_mem_t *mem;
  aby_kdesc_t kernel;
  int kernel_valid;
  aby_warp_t warp[ABY_MAX_WARPS];
  aby_cta_t cta[ABY_MAX_CTAS];
  int first_fault_cause;
  int first_fault_lane;
  int first_fault_warp;
  int first_fault_cta;
  uint32_t first_fault_pc;
  int fault_count;
  int program_errors;
  uint64_t undefined_loads; /* lanes, counted over the whole run */
  int verbose;
} aby_model_t;

void aby_model_init(aby_model_t *model, aby_mem_t *mem);
void aby_model_start_kernel(aby_model_t *model, const aby_kdesc_t *desc);
int aby_model_warps_per_cta(const aby_kdesc_t *desc);
void aby_model_start_cta(aby_model_t *model, int cta_slot, const uint32_t id[3]);
void aby_model_launch_warp(aby_model_t *model, int warp, int cta_slot, int index,
                           uint32_t pc, uint32_t mask);
void aby_model_step(aby_model_t *model, int warp, aby_result_t *result);
int aby_model_cta_done(const aby_model_t *model, int cta_slot);
void aby_model_end_cta(aby_model_t *model, int cta_slot);
void aby_model_set_reg(aby_model_t *model, int warp, int core_reg, uint32_t lane_mask,
                       const uint32_t *value);
uint32_t aby_amo_apply(int op, uint32_t old, uint32_t operand, uint32_t compare);
/* Lowest lane of a load or atomic that reads the global line at line, or -1 */
int aby_line_lowest_lane(const aby_result_t *result, uint32_t line);

/* Floating point, RISC-V semantics; flags are NV DZ OF UF NX from bit 4 to 0 */
enum { FF_NX = 1, FF_UF = 2, FF_OF = 4, FF_DZ = 8, FF_NV = 16 };
uint32_t aby_f_add(uint32_t a, uint32_t b, int rm, int *flags);
uint32_t aby_f_sub(uint32_t a, uint32_t b, int rm, int *flags);
uint32_t aby_f_mul(uint32_t a, uint32_t b, int rm, int *flags);
uint32_t aby_f_div(uint32_t a, uint32_t b, int rm, int *flags);
uint32_t aby_f_sqrt(uint32_t a, int rm, int *flags);
uint32_t aby_f_fma(uint32_t a, uint32_t b, uint32_t c, int negate_product, int negate_addend,
                   int rm, int *flags);
uint32_t aby_f_min(uint32_t a, uint32_t b, int is_max, int *flags);
uint32_t aby_f_cmp(uint32_t a, uint32_t b, int op, int *flags); /* op 0 eq, 1 lt, 2 le */
uint32_t aby_f_class(uint32_t a);
uint32_t aby_f_to_int(uint32_t a, int is_unsigned, int rm, int *flags);
uint32_t aby_f_from_int(uint32_t a, int is_unsigned, int rm, int *flags);
uint32_t aby_f_sfu(uint32_t a, int op, int *flags); /* op 0 rcp, 1 rsqrt, 2 log2, 3 exp2 */
/* True when seen is within max_ulp of expect, or both are the same special value */
int aby_f_within_ulp(uint32_t expect, uint32_t seen, int max_ulp);

#endif
