/* Case files, ELF loading and input data */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_case.h"

#define MAX_REGIONS 32

typedef struct {
  char name[32];
  uint32_t addr;
} region_t;

typedef struct {
  region_t region[MAX_REGIONS];
  int regions;
  uint8_t *elf;
  long elf_size;
} loader_t;

/* xorshift, so both sides of a run generate the same data */
static uint32_t next_random(uint32_t *state) {
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

static uint32_t rd32(const uint8_t *p) {
  return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static uint16_t rd16(const uint8_t *p) { return (uint16_t)(p[0] | p[1] << 8); }

static int load_elf(loader_t *ld, const char *path, aby_mem_t *mem, uint32_t *entry) {
  FILE *file = fopen(path, "rb");
  if (!file) {
    printf("case: cannot open %s\n", path);
    return -1;
  }
  fseek(file, 0, SEEK_END);
  ld->elf_size = ftell(file);
  fseek(file, 0, SEEK_SET);
  ld->elf = malloc((size_t)ld->elf_size);
  if (fread(ld->elf, 1, (size_t)ld->elf_size, file) != (size_t)ld->elf_size) {
    fclose(file);
    return -1;
  }
  fclose(file);
  const uint8_t *e = ld->elf;
  if (ld->elf_size < 52 || memcmp(e, "\x7f" "ELF", 4) || e[4] != 1 || rd16(e + 18) != 243) {
    printf("case: %s is not an RV32 ELF file\n", path);
    return -1;
  }
  *entry = rd32(e + 24);
  uint32_t phoff = rd32(e + 28);
  uint16_t phentsize = rd16(e + 42);
  uint16_t phnum = rd16(e + 44);
  for (int i = 0; i < phnum; i++) {
    const uint8_t *ph = e + phoff + (uint32_t)i * phentsize;
    if (rd32(ph) != 1) continue;
    uint32_t offset = rd32(ph + 4);
    uint32_t vaddr = rd32(ph + 8);
    uint32_t filesz = rd32(ph + 16);
    uint32_t memsz = rd32(ph + 20);
    for (uint32_t b = 0; b < memsz; b++)
      aby_mem_write8(mem, vaddr + b, b < filesz ? e[offset + b] : 0);
  }
  return 0;
}

static int elf_symbol(const loader_t *ld, const char *name, uint32_t *value) {
  const uint8_t *e = ld->elf;
  uint32_t shoff = rd32(e + 32);
  uint16_t shentsize = rd16(e + 46);
  uint16_t shnum = rd16(e + 48);
  for (int i = 0; i < shnum; i++) {
    const uint8_t *sh = e + shoff + (uint32_t)i * shentsize;
    if (rd32(sh + 4) != 2) continue;
    const uint8_t *strtab_sh = e + shoff + rd32(sh + 24) * shentsize;
    const char *strtab = (const char *)e + rd32(strtab_sh + 16);
    uint32_t offset = rd32(sh + 16);
    uint32_t size = rd32(sh + 20);
    for (uint32_t s = 0; s + 16 <= size; s += 16) {
      const uint8_t *sym = e + offset + s;
      if (!strcmp(strtab + rd32(sym), name)) {
        *value = rd32(sym + 4);
        return 0;
      }
    }
  }
  return -1;
}

static int parse_value(const loader_t *ld, const char *text, uint32_t *value) {
  if (!strncmp(text, "f:", 2)) {
    float f = strtof(text + 2, NULL);
    memcpy(value, &f, 4);
    return 0;
  }
  if (isdigit((unsigned char)text[0]) || text[0] == '-') {
    *value = (uint32_t)strtoll(text, NULL, 0);
    return 0;
  }
  for (int i = 0; i < ld->regions; i++) {
    if (!strcmp(ld->region[i].name, text)) {
      *value = ld->region[i].addr;
      return 0;
    }
  }
  if (ld->elf && !elf_symbol(ld, text, value)) return 0;
  printf("case: unknown name '%s'\n", text);
  return -1;
}

static int fault_cause(const char *text) {
  if (!strcmp(text, "illegal")) return ABY_F_ILLEGAL;
  if (!strcmp(text, "misaligned")) return ABY_F_MISALIGNED;
  if (!strcmp(text, "window")) return ABY_F_WINDOW;
  if (!strcmp(text, "stack")) return ABY_F_STACK;
  if (!strcmp(text, "bus")) return ABY_F_BUS;
  return (int)strtol(text, NULL, 0);
}

static int fill(loader_t *ld, aby_case_t *cs, aby_mem_t *mem, char **tok, int ntok) {
  if (ntok < 5) return -1;
  region_t *r = &ld->region[ld->regions++];
  snprintf(r->name, sizeof(r->name), "%s", tok[1]);
  uint32_t addr;
  if (parse_value(ld, tok[2], &addr)) return -1;
  r->addr = addr;
  uint32_t count = (uint32_t)strtoul(tok[3], NULL, 0);
  const char *kind = tok[4];
  double lo = ntok > 5 ? strtod(tok[5], NULL) : 0;
  double hi = ntok > 6 ? strtod(tok[6], NULL) : 0;
  uint32_t state = cs->seed * 2654435761u + (uint32_t)ld->regions * 40503u + 1;
  for (uint32_t i = 0; i < count; i++) {
    uint32_t v;
    uint32_t x = next_random(&state);
    if (!strcmp(kind, "float")) {
      float f = (float)(lo + (hi - lo) * ((double)(x >> 8) / 16777216.0));
      memcpy(&v, &f, 4);
    } else if (!strcmp(kind, "int")) {
      int64_t span = (int64_t)hi - (int64_t)lo + 1;
      v = (uint32_t)((int64_t)lo + (int64_t)(x % (uint64_t)span));
    } else if (!strcmp(kind, "index")) {
      v = i;
    } else if (!strcmp(kind, "word")) {
      v = (uint32_t)strtoll(tok[5], NULL, 0);
    } else if (!strcmp(kind, "zero")) {
      v = 0;
    } else {
      printf("case: unknown fill kind %s\n", kind);
      return -1;
    }
    aby_mem_write32(mem, addr + 4 * i, v);
  }
  return 0;
}

static int launch_line(loader_t *ld, aby_case_t *cs, char **tok, int ntok) {
  aby_launch_t *l = &cs->launch[cs->launches++];
  aby_kdesc_t *d = &l->desc;
  d->pc = cs->entry;
  d->arg = cs->arg_addr;
  d->grid[0] = d->grid[1] = d->grid[2] = 1;
  d->cta[0] = 32;
  d->cta[1] = d->cta[2] = 1;
  d->nx = 32;
  d->nf = 0;
  d->glob_base = cs->window[0];
  d->glob_limit = cs->window[1];
  for (int i = 1; i < ntok; i++) {
    const char *key = tok[i];
    int left = ntok - i - 1;
    if (!strcmp(key, "grid") && left >= 3) {
      for (int k = 0; k < 3; k++) d->grid[k] = (uint32_t)strtoul(tok[i + 1 + k], NULL, 0);
      i += 3;
    } else if (!strcmp(key, "cta") && left >= 3) {
      for (int k = 0; k < 3; k++) d->cta[k] = (uint32_t)strtoul(tok[i + 1 + k], NULL, 0);
      i += 3;
    } else if (!strcmp(key, "regs") && left >= 2) {
      d->nx = (uint32_t)strtoul(tok[i + 1], NULL, 0);
      d->nf = (uint32_t)strtoul(tok[i + 2], NULL, 0);
      i += 2;
    } else if (!strcmp(key, "smem") && left >= 1) {
      d->smem = (uint32_t)strtoul(tok[++i], NULL, 0);
    } else if (!strcmp(key, "arg") && left >= 1) {
      if (parse_value(ld, tok[++i], &d->arg)) return -1;
    } else if (!strcmp(key, "pc") && left >= 1) {
      if (parse_value(ld, tok[++i], &d->pc)) return -1;
    } else if (!strcmp(key, "window") && left >= 2) {
      if (parse_value(ld, tok[i + 1], &d->glob_base) || parse_value(ld, tok[i + 2], &d->glob_limit))
        return -1;
      i += 2;
    } else if (!strcmp(key, "refused") && left >= 1) {
      l->expect_result = (int)strtol(tok[++i], NULL, 0);
    } else {
      printf("case: bad launch field %s\n", key);
      return -1;
    }
  }
  return 0;
}

int aby_case_load(aby_case_t *cs, const char *cfg_path, const char *elf_path, aby_mem_t *mem) {
  loader_t ld;
  memset(&ld, 0, sizeof(ld));
  memset(cs, 0, sizeof(*cs));
  cs->expect_fault_lane = -1;
  cs->window[0] = 0x10000000u;
  cs->window[1] = 0x10400000u;
  cs->max_cycles = 200000;
  cs->memory_check = 1;
  snprintf(cs->check, sizeof(cs->check), "none");
  if (load_elf(&ld, elf_path, mem, &cs->entry)) return -1;
  FILE *file = fopen(cfg_path, "r");
  if (!file) {
    printf("case: cannot open %s\n", cfg_path);
    return -1;
  }
  char line[512];
  int line_number = 0;
  int status = 0;
  while (status == 0 && fgets(line, sizeof(line), file)) {
    line_number++;
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    char *tok[48];
    int ntok = 0;
    for (char *t = strtok(line, " \t\r\n"); t && ntok < 48; t = strtok(NULL, " \t\r\n"))
      tok[ntok++] = t;
    if (ntok == 0) continue;
    if (!strcmp(tok[0], "name") && ntok > 1) {
      snprintf(cs->name, sizeof(cs->name), "%s", tok[1]);
    } else if (!strcmp(tok[0], "seed") && ntok > 1) {
      cs->seed = (uint32_t)strtoul(tok[1], NULL, 0);
    } else if (!strcmp(tok[0], "window") && ntok > 2) {
      cs->window[0] = (uint32_t)strtoul(tok[1], NULL, 0);
      cs->window[1] = (uint32_t)strtoul(tok[2], NULL, 0);
    } else if (!strcmp(tok[0], "fill")) {
      status = fill(&ld, cs, mem, tok, ntok);
    } else if (!strcmp(tok[0], "args") && ntok > 1) {
      if (parse_value(&ld, tok[1], &cs->arg_addr)) status = -1;
      cs->args = 0;
      for (int i = 2; i < ntok && status == 0 && cs->args < ABY_CASE_MAX_ARGS; i++) {
        if (parse_value(&ld, tok[i], &cs->arg[cs->args])) status = -1;
        aby_mem_write32(mem, cs->arg_addr + 4u * (uint32_t)cs->args, cs->arg[cs->args]);
        cs->args++;
      }
    } else if (!strcmp(tok[0], "launch")) {
      if (cs->launches >= ABY_CASE_MAX_LAUNCHES) status = -1;
      else status = launch_line(&ld, cs, tok, ntok);
    } else if (!strcmp(tok[0], "check") && ntok > 1) {
      snprintf(cs->check, sizeof(cs->check), "%s", tok[1]);
    } else if (!strcmp(tok[0], "fault") && ntok > 1) {
      cs->expect_fault = fault_cause(tok[1]);
      if (ntok > 2) cs->expect_fault_lane = (int)strtol(tok[2], NULL, 0);
      if (ntok > 3) {
        cs->expect_fault_pc_set = 1;
        if (parse_value(&ld, tok[3], &cs->expect_fault_pc)) status = -1;
      }
    } else if (!strcmp(tok[0], "active_limit") && ntok > 1) {
      cs->active_limit = (uint32_t)strtoul(tok[1], NULL, 0);
    } else if (!strcmp(tok[0], "rfc_bypass")) {
      cs->rfc_bypass = 1;
    } else if (!strcmp(tok[0], "sim")) {
      /* simulator options go to the simulator from the make rules, but the model must know
         which line the L2 fails */
      for (int i = 1; i < ntok; i++) {
        const char *key = "+l2_rd_err_line=";
        if (strncmp(tok[i], key, strlen(key))) continue;
        const char *text = tok[i] + strlen(key);
        char *end;
        cs->read_error_line = (uint32_t)strtoul(text, &end, 16) & ~127u;
        cs->read_error_line_set = 1;
        if (text[0] != '0' || (text[1] != 'x' && text[1] != 'X') || *end) status = -1;
      }
    } else if (!strcmp(tok[0], "program") || !strcmp(tok[0], "builds")) {
      /* the program name is read by the make rules */
    } else if (!strcmp(tok[0], "memory_check") && ntok > 1) {
      cs->memory_check = strcmp(tok[1], "off") != 0;
    } else if (!strcmp(tok[0], "max_cycles") && ntok > 1) {
      cs->max_cycles = strtoull(tok[1], NULL, 0);
    } else {
      printf("case: %s line %d not understood\n", cfg_path, line_number);
      status = -1;
    }
    if (status) printf("case: %s line %d is wrong\n", cfg_path, line_number);
  }
  fclose(file);
  free(ld.elf);
  if (status == 0 && cs->launches == 0) {
    printf("case: %s has no launch\n", cfg_path);
    status = -1;
  }
  return status;
}
