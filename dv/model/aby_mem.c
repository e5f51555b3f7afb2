/* Sparse memory in 4 KB pages */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "aby_model.h"

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define TABLE_SIZE 4096

typedef struct page {
  uint32_t number;
  struct page *next;
  uint8_t data[PAGE_BYTES];
} page_t;

struct aby_mem {
  page_t *bucket[TABLE_SIZE];
};

aby_mem_t *aby_mem_new(void) { return calloc(1, sizeof(aby_mem_t)); }

void aby_mem_clear(aby_mem_t *mem) {
  for (int i = 0; i < TABLE_SIZE; i++) {
    page_t *p = mem->bucket[i];
    while (p) {
      page_t *next = p->next;
      free(p);
      p = next;
    }
    mem->bucket[i] = NULL;
  }
}

void aby_mem_free(aby_mem_t *mem) {
  if (!mem) return;
  aby_mem_clear(mem);
  free(mem);
}

static page_t *find_page(const aby_mem_t *mem, uint32_t number) {
  for (page_t *p = mem->bucket[number % TABLE_SIZE]; p; p = p->next)
    if (p->number == number) return p;
  return NULL;
}

static page_t *get_page(aby_mem_t *mem, uint32_t number) {
  page_t *p = find_page(mem, number);
  if (p) return p;
  p = calloc(1, sizeof(page_t));
  p->number = number;
  p->next = mem->bucket[number % TABLE_SIZE];
  mem->bucket[number % TABLE_SIZE] = p;
  return p;
}

void aby_mem_copy(aby_mem_t *dst, const aby_mem_t *src) {
  aby_mem_clear(dst);
  for (int i = 0; i < TABLE_SIZE; i++)
    for (page_t *p = src->bucket[i]; p; p = p->next)
      memcpy(get_page(dst, p->number)->data, p->data, PAGE_BYTES);
}

uint8_t aby_mem_read8(const aby_mem_t *mem, uint32_t addr) {
  page_t *p = find_page(mem, addr >> PAGE_BITS);
  return p ? p->data[addr & (PAGE_BYTES - 1)] : 0;
}

uint32_t aby_mem_read32(const aby_mem_t *mem, uint32_t addr) {
  page_t *p = find_page(mem, addr >> PAGE_BITS);
  if (!p) return 0;
  uint32_t value;
  memcpy(&value, &p->data[addr & (PAGE_BYTES - 4)], 4);
  return value;
}

void aby_mem_write8(aby_mem_t *mem, uint32_t addr, uint8_t value) {
  get_page(mem, addr >> PAGE_BITS)->data[addr & (PAGE_BYTES - 1)] = value;
}

void aby_mem_write32(aby_mem_t *mem, uint32_t addr, uint32_t value) {
  memcpy(&get_page(mem, addr >> PAGE_BITS)->data[addr & (PAGE_BYTES - 4)], &value, 4);
}

/* Bytes of the word at addr that differ and are not marked in skip */
static uint32_t counted_bytes(uint32_t va, uint32_t vb, const aby_mem_t *skip, uint32_t addr) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; i++)
    if (((va ^ vb) >> (8 * i) & 0xFF) && !(skip && aby_mem_read8(skip, addr + (uint32_t)i)))
      bytes |= 1u << i;
  return bytes;
}

/* Pages missing on one side compare as zero */
static int compare_one_way(const aby_mem_t *a, const aby_mem_t *b, const aby_mem_t *skip,
                           int max_report, int *reported, int skip_present_in_b) {
  int differences = 0;
  for (int i = 0; i < TABLE_SIZE; i++) {
    for (page_t *p = a->bucket[i]; p; p = p->next) {
      page_t *q = find_page(b, p->number);
      if (skip_present_in_b && q) continue;
      for (uint32_t off = 0; off < PAGE_BYTES; off += 4) {
        uint32_t va;
        uint32_t vb = 0;
        memcpy(&va, &p->data[off], 4);
        if (q) memcpy(&vb, &q->data[off], 4);
        uint32_t addr = (p->number << PAGE_BITS) | off;
        if (!counted_bytes(va, vb, skip, addr)) continue;
        differences++;
        if (*reported < max_report) {
          if (skip_present_in_b)
            printf("memory 0x%08x: expected 0x%08x, seen 0x%08x\n", addr, vb, va);
          else
            printf("memory 0x%08x: expected 0x%08x, seen 0x%08x\n", addr, va, vb);
          (*reported)++;
        }
      }
    }
  }
  return differences;
}

int aby_mem_compare_except(const aby_mem_t *expect, const aby_mem_t *seen, const aby_mem_t *skip,
                           int max_report) {
  int reported = 0;
  int differences = compare_one_way(expect, seen, skip, max_report, &reported, 0);
  differences += compare_one_way(seen, expect, skip, max_report, &reported, 1);
  return differences;
}

int aby_mem_compare(const aby_mem_t *expect, const aby_mem_t *seen, int max_report) {
  return aby_mem_compare_except(expect, seen, NULL, max_report);
}
