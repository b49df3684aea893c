// Sparse DRAM and flash array stores

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "mw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

// DRAM pages of 4 KiB, chained hash on the page number
#define DRAM_BUCKETS (1u << 16)

typedef struct dram_page {
  uint64_t number;
  struct dram_page *next;
  uint8_t data[MW_UNIT_BYTES];
} dram_page_t;

static dram_page_t *dram_table[DRAM_BUCKETS];
static uint64_t dram_seed;
static uint64_t dram_pages;

uint64_t mw_mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

void tb_dram_reset(int seed) {
  for (uint32_t b = 0; b < DRAM_BUCKETS; b++) {
    dram_page_t *p = dram_table[b];
    while (p) {
      dram_page_t *n = p->next;
      free(p);
      p = n;
    }
    dram_table[b] = NULL;
  }
  dram_seed = (uint64_t)(uint32_t)seed * 0x9e3779b97f4a7c15ULL + 1;
  dram_pages = 0;
}

// Fill a new page with random bytes so that nothing relies on DRAM contents
uint8_t *mw_dram_page(uint64_t addr) {
  uint64_t number = addr >> 12;
  uint32_t b = (uint32_t)(mw_mix64(number) & (DRAM_BUCKETS - 1));
  for (dram_page_t *p = dram_table[b]; p; p = p->next)
    if (p->number == number) return p->data;
  dram_page_t *p = (dram_page_t *)malloc(sizeof(dram_page_t));
  if (!p) {
    fprintf(stderr, "dram: out of memory\n");
    exit(2);
  }
  p->number = number;
  for (uint32_t i = 0; i < MW_UNIT_BYTES / 8; i++) {
    uint64_t r = mw_mix64(dram_seed ^ (number << 12) ^ (uint64_t)i);
    memcpy(p->data + 8 * i, &r, 8);
  }
  p->next = dram_table[b];
  dram_table[b] = p;
  dram_pages++;
  return p->data;
}

void mw_dram_copy_out(uint64_t addr, uint8_t *dst, uint32_t bytes) {
  while (bytes) {
    uint32_t off = (uint32_t)(addr & 0xfff);
    uint32_t n = MW_UNIT_BYTES - off;
    if (n > bytes) n = bytes;
    memcpy(dst, mw_dram_page(addr) + off, n);
    dst += n;
    addr += n;
    bytes -= n;
  }
}

void mw_dram_copy_in(uint64_t addr, const uint8_t *src, uint32_t bytes) {
  while (bytes) {
    uint32_t off = (uint32_t)(addr & 0xfff);
    uint32_t n = MW_UNIT_BYTES - off;
    if (n > bytes) n = bytes;
    memcpy(mw_dram_page(addr) + off, src, n);
    src += n;
    addr += n;
    bytes -= n;
  }
}

void tb_dram_rd128(long long addr, svBitVecVal *data) {
  uint8_t b[16];
  mw_dram_copy_out((uint64_t)addr & ~15ULL, b, 16);
  for (int i = 0; i < 4; i++) memcpy(&data[i], b + 4 * i, 4);
}

void tb_dram_wr128(long long addr, const svBitVecVal *data, int strb) {
  uint8_t *page = mw_dram_page((uint64_t)addr);
  uint32_t off = (uint32_t)(addr & 0xff0);
  uint8_t b[16];
  for (int i = 0; i < 4; i++) memcpy(b + 4 * i, &data[i], 4);
  for (int i = 0; i < 16; i++)
    if ((strb >> i) & 1) page[off + i] = b[i];
}

unsigned int tb_dram_rd32(long long addr) {
  uint32_t v;
  mw_dram_copy_out((uint64_t)addr & ~3ULL, (uint8_t *)&v, 4);
  return v;
}

void tb_dram_wr32(long long addr, unsigned int data) {
  mw_dram_copy_in((uint64_t)addr & ~3ULL, (const uint8_t *)&data, 4);
}

void tb_dram_fill64(long long addr, int bytes, long long pattern) {
  for (int i = 0; i < bytes; i += 8) mw_dram_copy_in((uint64_t)addr + i, (const uint8_t *)&pattern, 8);
}

// Return 1 when every 64-bit word of the range equals the first one
int tb_dram_uniform(long long addr, int bytes, long long *word) {
  uint64_t first;
  mw_dram_copy_out((uint64_t)addr, (uint8_t *)&first, 8);
  *word = (long long)first;
  for (int i = 8; i < bytes; i += 8) {
    uint64_t w;
    mw_dram_copy_out((uint64_t)addr + i, (uint8_t *)&w, 8);
    if (w != first) return 0;
  }
  return 1;
}

long long tb_dram_pages(void) { return (long long)dram_pages; }

// Flash units, keyed by (die-plane block, page, unit); uniform units keep one word
#define NAND_BUCKETS (1u << 18)
#define NAND_STAGE_SLOTS 64
#define NAND_STAGE_UNITS 8

typedef struct nand_unit {
  uint64_t key;
  struct nand_unit *next;
  int uniform;
  uint64_t word;
  uint8_t *data;
} nand_unit_t;

static nand_unit_t *nand_table[NAND_BUCKETS];
static uint8_t nand_stage[NAND_STAGE_SLOTS][NAND_STAGE_UNITS][MW_UNIT_BYTES];

static uint64_t nand_key(int key, int page, int unit) {
  return ((uint64_t)(uint32_t)key << 13) | ((uint64_t)(page & 0x7ff) << 2) | (uint64_t)(unit & 3);
}

static nand_unit_t **nand_find(uint64_t k) {
  nand_unit_t **pp = &nand_table[mw_mix64(k) & (NAND_BUCKETS - 1)];
  while (*pp && (*pp)->key != k) pp = &(*pp)->next;
  return pp;
}

static void nand_free(nand_unit_t **pp) {
  nand_unit_t *u = *pp;
  *pp = u->next;
  free(u->data);
  free(u);
}

void tb_nand_reset(void) {
  for (uint32_t b = 0; b < NAND_BUCKETS; b++)
    while (nand_table[b]) nand_free(&nand_table[b]);
}

void tb_nand_stage(int slot, int idx, long long addr) {
  mw_dram_copy_out((uint64_t)addr, nand_stage[slot % NAND_STAGE_SLOTS][idx % NAND_STAGE_UNITS], MW_UNIT_BYTES);
}

static int unit_uniform(const uint8_t *d, uint64_t *word) {
  memcpy(word, d, 8);
  for (uint32_t i = 8; i < MW_UNIT_BYTES; i += 8)
    if (memcmp(d, d + i, 8) != 0) return 0;
  return 1;
}

// Store a staged unit and report its contents to the model
void tb_nand_commit(int slot, int idx, int key, int page, int unit) {
  const uint8_t *d = nand_stage[slot % NAND_STAGE_SLOTS][idx % NAND_STAGE_UNITS];
  uint64_t k = nand_key(key, page, unit);
  nand_unit_t **pp = nand_find(k);
  if (*pp) nand_free(pp);
  nand_unit_t *u = (nand_unit_t *)calloc(1, sizeof(nand_unit_t));
  u->key = k;
  u->uniform = unit_uniform(d, &u->word);
  if (!u->uniform) {
    u->data = (uint8_t *)malloc(MW_UNIT_BYTES);
    memcpy(u->data, d, MW_UNIT_BYTES);
  }
  u->next = NULL;
  *pp = u;
}

int tb_stage_uniform(int slot, int idx, long long *word) {
  uint64_t w;
  int r = unit_uniform(nand_stage[slot % NAND_STAGE_SLOTS][idx % NAND_STAGE_UNITS], &w);
  *word = (long long)w;
  return r;
}

int mw_nand_unit_word(int key, int page, int unit, uint64_t *word) {
  nand_unit_t **pp = nand_find(nand_key(key, page, unit));
  if (!*pp) return -1;
  if ((*pp)->uniform) {
    *word = (*pp)->word;
    return 1;
  }
  memcpy(word, (*pp)->data, 8);
  return 0;
}

// mode 0: stored contents (erased units read as ones), mode 1: garbage
void tb_nand_read(int key, int page, int unit, long long addr, int mode) {
  static uint8_t buf[MW_UNIT_BYTES];
  static uint64_t garbage;
  if (mode == 1) {
    for (uint32_t i = 0; i < MW_UNIT_BYTES; i += 8) {
      uint64_t r = mw_mix64(++garbage ^ 0x5bd1e995ULL);
      memcpy(buf + i, &r, 8);
    }
  } else {
    nand_unit_t **pp = nand_find(nand_key(key, page, unit));
    if (!*pp) {
      memset(buf, 0xff, MW_UNIT_BYTES);
    } else if ((*pp)->uniform) {
      for (uint32_t i = 0; i < MW_UNIT_BYTES; i += 8) memcpy(buf + i, &(*pp)->word, 8);
    } else {
      memcpy(buf, (*pp)->data, MW_UNIT_BYTES);
    }
  }
  mw_dram_copy_in((uint64_t)addr, buf, MW_UNIT_BYTES);
}

void tb_nand_erase(int key, int pages) {
  for (int p = 0; p < pages; p++)
    for (int u = 0; u < 4; u++) {
      nand_unit_t **pp = nand_find(nand_key(key, p, u));
      if (*pp) nand_free(pp);
    }
}

#ifdef __cplusplus
}
#endif
