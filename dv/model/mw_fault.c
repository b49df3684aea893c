// Media fault and reconstruction model

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FAULT_BLOCKS 2048
#define FAULT_MEMBERS 64
#define FAULT_BUCKETS (1u << 16)
#define KIND_BLANK 0
#define KIND_HOST 1
#define KIND_GC 2
#define KIND_PARITY 3

enum { GC_SOURCE_COPIED = 0, GC_SOURCE_LOST = 1, GC_SOURCE_KEPT = 2 };

// One plane page of one member block
typedef struct page_state {
  uint64_t key;
  int programmed;
  int kind[4];
  int forced;  // uncorrectable at every retry level
  struct page_state *next;
} page_state_t;

static page_state_t *pages[FAULT_BUCKETS];
static uint64_t masks[FAULT_BLOCKS];
static int channels = 2, dies = 2, planes = 2;
static long fault_errors;
static int bad_count;

static void fault_error(const char *what, long a, long b, long c) {
  fault_errors++;
  if (fault_errors <= 40) printf("[model] ERROR %s: %ld %ld %ld\n", what, a, b, c);
}

static uint64_t page_id(int block, int member, int page) {
  return ((uint64_t)(block & (FAULT_BLOCKS - 1)) * FAULT_MEMBERS + (uint64_t)(member & (FAULT_MEMBERS - 1))) * 4096u +
         (uint64_t)(page & 4095);
}

static page_state_t *page_find(int block, int member, int page, int create) {
  uint64_t key = page_id(block, member, page);
  page_state_t **pp = &pages[mw_mix64(key) & (FAULT_BUCKETS - 1)];
  while (*pp && (*pp)->key != key) pp = &(*pp)->next;
  if (!*pp && create) {
    *pp = (page_state_t *)calloc(1, sizeof(page_state_t));
    (*pp)->key = key;
  }
  return *pp;
}

static int member_exists(int member) {
  int ch = (member >> 3) & 7, die = (member >> 1) & 3, plane = member & 1;
  return ch < channels && die < dies && plane < planes;
}

// Stripe position: die programs channel first, plane 0 before plane 1
static int stripe_pos(int member) {
  int ch = (member >> 3) & 7, die = (member >> 1) & 3, plane = member & 1;
  return (die * channels + ch) * planes + plane;
}

static int good(int block, int member) {
  return member_exists(member) && ((masks[block & (FAULT_BLOCKS - 1)] >> member) & 1);
}

static int parity_member(int block) {
  int best = -1;
  for (int m = 0; m < FAULT_MEMBERS; m++)
    if (good(block, m) && (best < 0 || stripe_pos(m) > stripe_pos(best))) best = m;
  return best;
}

static int good_count(int block) {
  int n = 0;
  for (int m = 0; m < FAULT_MEMBERS; m++) n += good(block, m);
  return n;
}

static int readable(const page_state_t *s) { return !(s && s->forced); }

// Setup

void mdl_fault_reset(int ch, int die, int plane) {
  for (uint32_t b = 0; b < FAULT_BUCKETS; b++)
    while (pages[b]) {
      page_state_t *n = pages[b]->next;
      free(pages[b]);
      pages[b] = n;
    }
  memset(masks, 0, sizeof(masks));
  channels = ch;
  dies = die;
  planes = plane;
  fault_errors = 0;
  bad_count = 0;
}

void mdl_fault_mask(int block, long long mask) { masks[block & (FAULT_BLOCKS - 1)] = (uint64_t)mask; }

void mdl_fault_force(int block, int page, int member, int on) {
  page_state_t *s = page_find(block, member, page, 1);
  s->forced = on;
}

// Die-port observations: a unit programmed OK, a member block erased OK

void mdl_fault_program(int block, int page, int member, int unit, int kind) {
  page_state_t *s = page_find(block, member, page, 1);
  s->programmed = 1;
  s->kind[unit & 3] = kind;
}

void mdl_fault_erase(int block, int member) {
  for (uint32_t b = 0; b < FAULT_BUCKETS; b++)
    for (page_state_t *s = pages[b]; s; s = s->next)
      if (s->key / 4096u == page_id(block, member, 0) / 4096u) {
        s->programmed = 0;
        memset(s->kind, 0, sizeof(s->kind));
      }
}

// Rebuild of the unit at a PPA from its closed row. Returns 1 when it is
// rebuilt, with the member reads it takes, and 0 when it ends with the error
// flag. With open_rule set, a row whose parity page is not programmed is
// rebuilt from the units programmed so far (the accumulator).
int mdl_fault_rebuild(int ppa, int open_rule, int *reads) {
  int block = (ppa >> 19) & 2047, page = (ppa >> 8) & 2047;
  int member = (ppa >> 2) & 63, unit = ppa & 3;
  int parity = parity_member(block);
  int programmed = 0, open_row;
  *reads = 0;
  if (!good(block, member) || good_count(block) < 2) return 0;
  {
    page_state_t *p = page_find(block, parity, page, 0);
    open_row = !(p && p->programmed);
  }
  if (open_row && !open_rule) return 0;
  for (int m = 0; m < FAULT_MEMBERS; m++) {
    if (m == member || !good(block, m)) continue;
    page_state_t *s = page_find(block, m, page, 0);
    if (!(s && s->programmed)) {
      if (open_row) continue;
      return 0;
    }
    if (!readable(s)) return 0;
    if ((m == parity) != (s->kind[unit] == KIND_PARITY)) return 0;
    programmed++;
  }
  *reads = programmed;
  return 1;
}

// Outcome of a GC source unit: copied (readable or rebuilt), committed LOST
// (its OOB rebuilt from every other good member), or kept with its count
int mdl_fault_gc_source(int ppa) {
  int block = (ppa >> 19) & 2047, page = (ppa >> 8) & 2047;
  int member = (ppa >> 2) & 63;
  int reads;
  if (readable(page_find(block, member, page, 0))) return GC_SOURCE_COPIED;
  if (mdl_fault_rebuild(ppa, 0, &reads)) return GC_SOURCE_COPIED;
  for (int m = 0; m < FAULT_MEMBERS; m++) {
    if (m == member || !good(block, m)) continue;
    page_state_t *s = page_find(block, m, page, 0);
    if (!(s && s->programmed) || !readable(s)) return GC_SOURCE_KEPT;
  }
  return GC_SOURCE_LOST;
}

// Plane pages of a member that hold data units, for choosing a fault site
int mdl_fault_page_kind(int block, int page, int member, int unit) {
  page_state_t *s = page_find(block, member, page, 0);
  return s && s->programmed ? s->kind[unit & 3] : KIND_BLANK;
}

int mdl_fault_parity_member(int block) { return parity_member(block); }

// SB_BAD records: a failed program names its page, a failed erase page 0
#define BAD_MAX 4096
static int bad_ppa[BAD_MAX];

void mdl_fault_note_bad(int map_idx, int ppa) {
  int program = (map_idx >> 15) & 1;
  if ((ppa & 3) != 0 || (!program && ((ppa >> 8) & 2047) != 0))
    fault_error("SB_BAD record of an erase failure with a page or unit that is not zero", map_idx, ppa, 0);
  if (bad_count < BAD_MAX) bad_ppa[bad_count++] = ppa;
}

// 1 when an SB_BAD record named this member block
int mdl_fault_bad_seen(int block, int member) {
  for (int i = 0; i < bad_count; i++)
    if (((bad_ppa[i] >> 19) & 2047) == block && ((bad_ppa[i] >> 2) & 63) == member) return 1;
  return 0;
}

int mdl_fault_errors(void) { return (int)fault_errors; }

#ifdef __cplusplus
}
#endif
