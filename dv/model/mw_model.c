// Mealworm-FTL reference model

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SB_COUNT 2048
#define CMD_SLOTS 1024
#define PPA_SB_SHIFT 19

enum { OP_WRITE = 1, OP_TRIM = 2 };
enum { END_OK = 0, END_REJECTED = 1, END_UNKNOWN = 2 };

// One WRITE or TRIM that covers a unit and has not completed
typedef struct pend {
  int cmd;
  int kind;
  uint32_t gen;
  int programmed;
  uint32_t ppa;
  int counted_sb;  // superblock holding a pending decrement for this op, or -1
  uint32_t host_ppa;  // where the host program put it, before any relocation
} pend_t;

typedef struct gen_set {
  uint32_t *gen;
  int n;
  int cap;
} gen_set_t;

typedef struct entry {
  uint32_t map_idx;
  int used;
  uint32_t gen;  // committed contents, 0 reads as zeros
  gen_set_t alt;  // earlier contents still possible while ambiguous
  int ambiguous;
  int mapped;
  int lost;
  int was_lost;
  uint32_t ppa;
  uint32_t host_ppa;  // PPA that the committed WRITE's journal record carries
  pend_t *pend;
  int npend;
  int cpend;
} entry_t;

typedef struct command {
  int cmd;
  int live;
  int kind;  // OP_WRITE, OP_TRIM or 3 for READ
  uint32_t map_idx;
  uint32_t units;
  uint32_t gen;
  gen_set_t *allowed;  // per unit for READ
  int lost_sure;       // READ units that were lost at issue with nothing in flight
} command_t;

static entry_t *table;
static uint32_t table_cap;
static uint32_t table_used;

static command_t commands[CMD_SLOTS];
static int reads_live[CMD_SLOTS];
static int nreads_live;

static int32_t sb_count[SB_COUNT];
static int32_t sb_pending_dec[SB_COUNT];
static int sb_unknown[SB_COUNT];

// Physical units: what each programmed PPA holds, and every (PPA, map index)
// pair that ever existed, so that a stale map line in DRAM can be told from a
// wrong one
#define PHYS_BUCKETS (1u << 16)

typedef struct phys {
  uint64_t key;
  uint32_t map_idx;
  uint32_t gen;
  struct phys *next;
} phys_t;

static phys_t *phys_now[PHYS_BUCKETS];
static phys_t *phys_ever[PHYS_BUCKETS];

// Statistics counts, in the order of mdl_stat's argument
enum {
  ST_HOST_READ,
  ST_READ_UNSURE,
  ST_HOST_WRITE,
  ST_WRITE_UNSURE,
  ST_HOST_TRIM,
  ST_TRIM_UNSURE,
  ST_JRNL_PROG,
  ST_CKPT_PROG,
  ST_MAPC_REQUEST,
  ST_MAPC_FILL,
  ST_PROG_FAIL,
  ST_ERASE,
  ST_ERASE_FAIL,
  ST_RETRY,
  ST_COUNT = ST_RETRY + 7
};

// Events seen by the testbench monitors, the argument of mdl_stat_event
enum { EV_MAPC_REQUEST = 0, EV_MAPC_FILL = 1, EV_PROG_FAIL = 2, EV_ERASE = 3, EV_RETRY = 4 };

static long long stats[ST_COUNT];

static long errors;
static long programs_host, programs_other, programs_gc;
static int verbose_limit = 40;

static void model_error(const char *what, uint32_t map_idx, long a, long b) {
  errors++;
  if (errors <= verbose_limit)
    printf("[model] ERROR %s: map_idx=0x%08x a=0x%lx b=0x%lx\n", what, map_idx, (unsigned long)a, (unsigned long)b);
}

// Map index table, open addressing
static void table_init(uint32_t cap) {
  free(table);
  table = (entry_t *)calloc(cap, sizeof(entry_t));
  table_cap = cap;
  table_used = 0;
}

static entry_t *entry_get(uint32_t map_idx);

static void table_grow(void) {
  entry_t *old = table;
  uint32_t old_cap = table_cap;
  table = (entry_t *)calloc(old_cap * 2, sizeof(entry_t));
  table_cap = old_cap * 2;
  table_used = 0;
  for (uint32_t i = 0; i < old_cap; i++) {
    if (!old[i].used) continue;
    entry_t *e = entry_get(old[i].map_idx);
    *e = old[i];
  }
  free(old);
}

static entry_t *entry_get(uint32_t map_idx) {
  if (2 * (table_used + 1) > table_cap) table_grow();
  uint32_t h = (uint32_t)mw_mix64(map_idx) & (table_cap - 1);
  while (table[h].used && table[h].map_idx != map_idx) h = (h + 1) & (table_cap - 1);
  if (!table[h].used) {
    memset(&table[h], 0, sizeof(entry_t));
    table[h].used = 1;
    table[h].map_idx = map_idx;
    table_used++;
  }
  return &table[h];
}

static entry_t *entry_find(uint32_t map_idx) {
  uint32_t h = (uint32_t)mw_mix64(map_idx) & (table_cap - 1);
  while (table[h].used) {
    if (table[h].map_idx == map_idx) return &table[h];
    h = (h + 1) & (table_cap - 1);
  }
  return NULL;
}

static void gen_add(gen_set_t *s, uint32_t g) {
  for (int i = 0; i < s->n; i++)
    if (s->gen[i] == g) return;
  if (s->n == s->cap) {
    s->cap = s->cap ? 2 * s->cap : 4;
    s->gen = (uint32_t *)realloc(s->gen, s->cap * sizeof(uint32_t));
  }
  s->gen[s->n++] = g;
}

static void pend_push(entry_t *e, pend_t p) {
  if (e->npend == e->cpend) {
    e->cpend = e->cpend ? 2 * e->cpend : 2;
    e->pend = (pend_t *)realloc(e->pend, e->cpend * sizeof(pend_t));
  }
  e->pend[e->npend++] = p;
}

static int pend_find(entry_t *e, int cmd) {
  for (int i = 0; i < e->npend; i++)
    if (e->pend[i].cmd == cmd) return i;
  return -1;
}

static void pend_remove(entry_t *e, int i) {
  memmove(&e->pend[i], &e->pend[i + 1], (e->npend - i - 1) * sizeof(pend_t));
  e->npend--;
}

static command_t *command_new(int cmd) {
  command_t *c = &commands[cmd & (CMD_SLOTS - 1)];
  if (c->live) model_error("command slot reused while live", 0, cmd, c->cmd);
  memset(c, 0, sizeof(*c));
  c->cmd = cmd;
  c->live = 1;
  return c;
}

static command_t *command_get(int cmd) {
  command_t *c = &commands[cmd & (CMD_SLOTS - 1)];
  if (!c->live || c->cmd != cmd) {
    model_error("unknown command", 0, cmd, 0);
    return NULL;
  }
  return c;
}

static int sb_of(uint32_t ppa) { return (int)((ppa >> PPA_SB_SHIFT) & (SB_COUNT - 1)); }

static phys_t **phys_find(phys_t **table, uint64_t key) {
  phys_t **pp = &table[mw_mix64(key) & (PHYS_BUCKETS - 1)];
  while (*pp && (*pp)->key != key) pp = &(*pp)->next;
  return pp;
}

static void phys_clear(phys_t **table) {
  for (uint32_t b = 0; b < PHYS_BUCKETS; b++)
    while (table[b]) {
      phys_t *n = table[b]->next;
      free(table[b]);
      table[b] = n;
    }
}

static void phys_put(uint32_t ppa, uint32_t map_idx, uint32_t gen) {
  phys_t **pp = phys_find(phys_now, ppa);
  if (!*pp) *pp = (phys_t *)calloc(1, sizeof(phys_t));
  (*pp)->key = ppa;
  (*pp)->map_idx = map_idx;
  (*pp)->gen = gen;
  uint64_t pair = ((uint64_t)ppa << 32) | map_idx;
  pp = phys_find(phys_ever, pair);
  if (!*pp) {
    *pp = (phys_t *)calloc(1, sizeof(phys_t));
    (*pp)->key = pair;
    (*pp)->map_idx = map_idx;
  }
}

static phys_t *phys_get(uint32_t ppa) { return *phys_find(phys_now, ppa); }

// Reset and format

void mdl_reset(void) {
  for (uint32_t i = 0; table && i < table_cap; i++) {
    free(table[i].pend);
    free(table[i].alt.gen);
  }
  table_init(1u << 16);
  for (int i = 0; i < CMD_SLOTS; i++) {
    if (commands[i].allowed) {
      for (uint32_t u = 0; u < commands[i].units; u++) free(commands[i].allowed[u].gen);
      free(commands[i].allowed);
    }
    memset(&commands[i], 0, sizeof(command_t));
  }
  nreads_live = 0;
  memset(sb_count, 0, sizeof(sb_count));
  memset(sb_pending_dec, 0, sizeof(sb_pending_dec));
  memset(sb_unknown, 0, sizeof(sb_unknown));
  errors = 0;
  programs_host = programs_other = programs_gc = 0;
  phys_clear(phys_now);
  phys_clear(phys_ever);
  memset(stats, 0, sizeof(stats));
}

// Format: every unit reads zeros and every count is zero. Commands in flight are lost.
void mdl_format(void) { mdl_reset(); }

// Data signature of a unit: one 64-bit word repeated, zero for generation 0
long long mdl_sig(int map_idx, int gen) {
  if (gen == 0) return 0;
  uint64_t s = mw_mix64(((uint64_t)(uint32_t)map_idx << 32) ^ (uint64_t)(uint32_t)gen ^ 0x6d77667463ULL);
  if (s == 0 || s == ~0ULL) s = 0x1234567890abcdefULL;
  return (long long)s;
}

// Host commands

static void reads_note_gen(uint32_t map_idx, uint32_t units, uint32_t gen) {
  for (int r = 0; r < nreads_live; r++) {
    command_t *c = &commands[reads_live[r]];
    uint32_t lo = c->map_idx > map_idx ? c->map_idx : map_idx;
    uint32_t hi_a = c->map_idx + c->units, hi_b = map_idx + units;
    uint32_t hi = hi_a < hi_b ? hi_a : hi_b;
    for (uint32_t m = lo; m < hi; m++) gen_add(&c->allowed[m - c->map_idx], gen);
    // the read may or may not see this command's units on flash
    if (hi > lo) stats[ST_READ_UNSURE] += hi - lo;
  }
}

void mdl_write_begin(int cmd, int map_idx, int units, int gen) {
  command_t *c = command_new(cmd);
  c->kind = OP_WRITE;
  c->map_idx = (uint32_t)map_idx;
  c->units = (uint32_t)units;
  c->gen = (uint32_t)gen;
  for (uint32_t u = 0; u < (uint32_t)units; u++) {
    entry_t *e = entry_get((uint32_t)map_idx + u);
    pend_t p = {cmd, OP_WRITE, (uint32_t)gen, 0, 0, -1};
    pend_push(e, p);
  }
  reads_note_gen((uint32_t)map_idx, (uint32_t)units, (uint32_t)gen);
}

void mdl_trim_begin(int cmd, int map_idx, int units) {
  command_t *c = command_new(cmd);
  c->kind = OP_TRIM;
  c->map_idx = (uint32_t)map_idx;
  c->units = (uint32_t)units;
  for (uint32_t u = 0; u < (uint32_t)units; u++) {
    entry_t *e = entry_find((uint32_t)map_idx + u);
    if (!e && nreads_live == 0) continue;
    e = entry_get((uint32_t)map_idx + u);
    pend_t p = {cmd, OP_TRIM, 0, 0, 0, -1};
    if (e->mapped) {
      p.counted_sb = sb_of(e->ppa);
      sb_pending_dec[p.counted_sb]++;
    }
    pend_push(e, p);
  }
  reads_note_gen((uint32_t)map_idx, (uint32_t)units, 0);
}

static void unit_commit(entry_t *e, int i, int end) {
  pend_t *p = &e->pend[i];
  if (i != 0 && end == END_OK) model_error("overlapping command completed before an earlier one", e->map_idx, p->cmd, e->pend[0].cmd);
  if (p->counted_sb >= 0) sb_pending_dec[p->counted_sb]--;
  // A write unit of an unsure command that no program carried never reached the
  // map, so it leaves the entry as it was. Treating it as a possible new value
  // would drop the value of an earlier unsure write that did land.
  if (end == END_REJECTED || (end == END_UNKNOWN && p->kind == OP_WRITE && !p->programmed)) {
    pend_remove(e, i);
    return;
  }
  if (end == END_UNKNOWN) {
    if (e->mapped) sb_unknown[sb_of(e->ppa)] = 1;
    if (p->programmed) sb_unknown[sb_of(p->ppa)] = 1;
    // Any unit of a NO_SPACE WRITE may have been written, so every such WRITE
    // since the last certain contents stays possible
    if (!e->ambiguous) e->alt.n = 0;
    gen_add(&e->alt, e->gen);
    e->ambiguous = 1;
    e->gen = p->gen;
    pend_remove(e, i);
    return;
  }
  if (p->kind == OP_WRITE && !p->programmed) model_error("write completed but the unit was never programmed", e->map_idx, p->cmd, 0);
  if (e->mapped) sb_count[sb_of(e->ppa)]--;
  e->lost = 0;
  e->gen = p->gen;
  e->ambiguous = 0;
  e->mapped = p->kind == OP_WRITE && p->programmed;
  e->ppa = p->ppa;
  e->host_ppa = p->host_ppa;
  if (e->mapped) sb_count[sb_of(e->ppa)]++;
  pend_remove(e, i);
}

static void command_end(int cmd, int end) {
  command_t *c = command_get(cmd);
  if (!c) return;
  if (c->kind == OP_WRITE) stats[end == END_OK ? ST_HOST_WRITE : ST_WRITE_UNSURE] += c->units;
  if (c->kind == OP_TRIM) stats[end == END_OK ? ST_HOST_TRIM : ST_TRIM_UNSURE] += c->units;
  for (uint32_t u = 0; u < c->units; u++) {
    entry_t *e = entry_find(c->map_idx + u);
    if (!e) continue;
    int i = pend_find(e, cmd);
    if (i < 0) continue;
    unit_commit(e, i, end);
  }
  c->live = 0;
}

void mdl_write_end(int cmd, int end) { command_end(cmd, end); }
void mdl_trim_end(int cmd, int end) { command_end(cmd, end); }

void mdl_read_begin(int cmd, int map_idx, int units) {
  command_t *c = command_new(cmd);
  c->kind = 3;
  c->map_idx = (uint32_t)map_idx;
  c->units = (uint32_t)units;
  c->allowed = (gen_set_t *)calloc((size_t)units, sizeof(gen_set_t));
  for (uint32_t u = 0; u < (uint32_t)units; u++) {
    entry_t *e = entry_find((uint32_t)map_idx + u);
    gen_set_t *s = &c->allowed[u];

    // a unit comes from flash exactly when it is mapped, and nothing in flight can change that
    if (e && (e->npend != 0 || e->ambiguous)) stats[ST_READ_UNSURE]++;
    else if (e && e->mapped) stats[ST_HOST_READ]++;
    if (!e) {
      gen_add(s, 0);
      continue;
    }
    gen_add(s, e->gen);
    if (e->ambiguous)
      for (int i = 0; i < e->alt.n; i++) gen_add(s, e->alt.gen[i]);
    for (int i = 0; i < e->npend; i++) gen_add(s, e->pend[i].gen);
    if (e->lost && e->npend == 0) c->lost_sure++;
  }
  reads_live[nreads_live++] = cmd & (CMD_SLOTS - 1);
}

// Check the landed buffer unit by unit; return the number of bad units
int mdl_read_end(int cmd, long long buf, int check) {
  command_t *c = command_get(cmd);
  int bad = 0;
  if (!c) return 1;
  for (uint32_t u = 0; check && u < c->units; u++) {
    long long word;
    int uniform = tb_dram_uniform(buf + (long long)u * MW_UNIT_BYTES, MW_UNIT_BYTES, &word);
    gen_set_t *s = &c->allowed[u];
    int match = 0;
    for (int i = 0; uniform && i < s->n && !match; i++) match = mdl_sig((int)(c->map_idx + u), (int)s->gen[i]) == word;
    if (!match) {
      bad++;
      model_error(uniform ? "read returned a signature that is neither the last acknowledged data nor zeros"
                          : "read returned a unit that is not one signature",
                  c->map_idx + u, word, s->n ? s->gen[0] : 0);
    }
  }
  for (int r = 0; r < nreads_live; r++)
    if (reads_live[r] == (cmd & (CMD_SLOTS - 1))) {
      reads_live[r] = reads_live[--nreads_live];
      break;
    }
  for (uint32_t u = 0; u < c->units; u++) free(c->allowed[u].gen);
  free(c->allowed);
  c->allowed = NULL;
  c->live = 0;
  return bad;
}

// Die-port observations

// A host program finished OK: its unit belongs to the oldest WRITE in flight for the index
int mdl_program(int kind, int map_idx, int ppa, int uniform, long long word) {
  long before = errors;
  if (kind == 5) stats[ST_JRNL_PROG]++;
  if (kind >= 6 && kind <= 10) stats[ST_CKPT_PROG]++;
  if (kind != 1) {
    programs_other++;
    return 0;
  }
  programs_host++;
  entry_t *e = entry_find((uint32_t)map_idx);
  if (!e || e->npend == 0) {
    model_error("host program of a unit with no WRITE in flight", (uint32_t)map_idx, ppa, 0);
    return (int)(errors - before);
  }
  // the data tells which WRITE in flight the unit belongs to
  pend_t *p = NULL;
  for (int i = 0; i < e->npend && !p; i++)
    if (e->pend[i].kind == OP_WRITE && uniform && word == mdl_sig(map_idx, (int)e->pend[i].gen)) p = &e->pend[i];
  if (!p) {
    model_error("programmed data does not carry the signature of a WRITE in flight", (uint32_t)map_idx, word, e->pend[0].gen);
    return (int)(errors - before);
  }
  p->programmed = 1;
  p->ppa = (uint32_t)ppa;
  p->host_ppa = (uint32_t)ppa;
  phys_put((uint32_t)ppa, (uint32_t)map_idx, p->gen);
  if (p->counted_sb < 0 && e->mapped) {
    p->counted_sb = sb_of(e->ppa);
    sb_pending_dec[p->counted_sb]++;
  }
  return (int)(errors - before);
}

// An erase of a superblock's block: its live count must be zero
int mdl_erase(int block) {
  int sb = block & (SB_COUNT - 1);
  if (sb_unknown[sb]) return 0;
  if (sb_count[sb] - sb_pending_dec[sb] > 0) {
    model_error("erase of a superblock that holds live units", (uint32_t)sb, sb_count[sb], sb_pending_dec[sb]);
    return 1;
  }
  return 0;
}

// A GC program finished OK: its data must be what the source PPA held
int mdl_gc_program(int map_idx, int ppa, int src_ppa, int uniform, long long word) {
  long before = errors;
  programs_gc++;
  if (src_ppa < 0) {
    model_error("GC program of a unit that no GC read brought in (map index, ppa)", (uint32_t)map_idx, ppa, 0);
    return 1;
  }
  phys_t *src = phys_get((uint32_t)src_ppa);
  if (!src) {
    model_error("GC program from a source PPA that holds no data unit (map index, ppa, source)", (uint32_t)map_idx, ppa,
                src_ppa);
    return 1;
  }
  if (src->map_idx != (uint32_t)map_idx)
    model_error("GC program carries another map index than its source (map index, source index)", (uint32_t)map_idx,
                src->map_idx, src_ppa);
  else if (!uniform || word != mdl_sig(map_idx, (int)src->gen))
    model_error("GC program data differs from its source unit (map index, word, source gen)", (uint32_t)map_idx, word,
                src->gen);
  phys_put((uint32_t)ppa, src->map_idx, src->gen);
  return (int)(errors - before);
}

// A unit of a WRITE that has not completed yet can be relocated once its map update is
// done, so the WRITE then commits at the relocated PPA
static void reloc_pending(entry_t *e, int old_ppa, int new_ppa) {
  for (int i = e->npend - 1; i >= 0; i--) {
    pend_t *p = &e->pend[i];
    if (p->kind != OP_WRITE || !p->programmed || p->ppa != (uint32_t)old_ppa) continue;
    phys_t *dst = phys_get((uint32_t)new_ppa);
    if (!dst || dst->map_idx != e->map_idx || dst->gen != p->gen)
      model_error("relocation of an unfinished WRITE's unit commits other data (map index, new ppa, gen)", e->map_idx,
                  new_ppa, p->gen);
    p->ppa = (uint32_t)new_ppa;
    return;
  }
}

// Journaled relocation: the entry follows its data when it still points at the source
void mdl_reloc_commit(int map_idx, int old_ppa, int new_ppa) {
  entry_t *e = entry_find((uint32_t)map_idx);
  if (e && (!e->mapped || e->ppa != (uint32_t)old_ppa)) reloc_pending(e, old_ppa, new_ppa);
  if (!e || !e->mapped || e->ppa != (uint32_t)old_ppa) return;
  phys_t *dst = phys_get((uint32_t)new_ppa);
  if (!dst || dst->map_idx != (uint32_t)map_idx)
    model_error("relocation commits to a PPA that no GC program of this index wrote (map index, new ppa)",
                (uint32_t)map_idx, new_ppa, 0);
  else if (!e->ambiguous && dst->gen != e->gen)
    model_error("relocation commits older data over the current entry (map index, relocated gen, current gen)",
                (uint32_t)map_idx, dst->gen, e->gen);
  int from = sb_of((uint32_t)old_ppa), to = sb_of((uint32_t)new_ppa);
  sb_count[from]--;
  sb_count[to]++;
  if (sb_unknown[from]) sb_unknown[to] = 1;
  for (int i = 0; i < e->npend; i++)
    if (e->pend[i].counted_sb == from) {
      sb_pending_dec[from]--;
      sb_pending_dec[to]++;
      e->pend[i].counted_sb = to;
    }
  e->ppa = (uint32_t)new_ppa;
}

// Journaled LOST mark: the unit carries no count and reads fail until rewritten
void mdl_lost_commit(int map_idx, int old_ppa) {
  entry_t *e = entry_find((uint32_t)map_idx);
  if (!e || !e->mapped || e->ppa != (uint32_t)old_ppa) return;
  int from = sb_of((uint32_t)old_ppa);
  sb_count[from]--;
  for (int i = 0; i < e->npend; i++)
    if (e->pend[i].counted_sb == from) {
      sb_pending_dec[from]--;
      e->pend[i].counted_sb = -1;
    }
  e->mapped = 0;
  e->lost = 1;
  e->was_lost = 1;
}

int mdl_is_lost(int map_idx) {
  entry_t *e = entry_find((uint32_t)map_idx);
  return e && e->lost;
}

// READ units that were lost when the command was issued
int mdl_read_lost(int cmd) {
  command_t *c = &commands[cmd & (CMD_SLOTS - 1)];
  return c->live && c->cmd == cmd ? c->lost_sure : 0;
}

// 1 when a map word read from DRAM is the current entry or one the index held before
int mdl_map_word_ok(int map_idx, int word) {
  uint32_t w = (uint32_t)word;
  entry_t *e = entry_find((uint32_t)map_idx);
  if (w == 0) return 1;
  if (w == 0x40000000u) return e && e->was_lost;
  if (!(w & 0x80000000u)) return 0;
  uint64_t pair = ((uint64_t)(w & 0x3fffffffu) << 32) | (uint32_t)map_idx;
  return *phys_find(phys_ever, pair) != NULL;
}

// State found after a mount: the index holds generation gen at ppa, or
// nothing when ppa is negative
void mdl_restore(int map_idx, int gen, int ppa) {
  entry_t *e = entry_get((uint32_t)map_idx);
  e->npend = 0;
  e->ambiguous = 0;
  e->lost = 0;
  e->gen = (uint32_t)gen;
  e->mapped = ppa >= 0;
  e->ppa = ppa >= 0 ? (uint32_t)ppa : 0;
  e->host_ppa = e->ppa;
  if (e->mapped) {
    sb_count[sb_of(e->ppa)]++;
    phys_put(e->ppa, (uint32_t)map_idx, (uint32_t)gen);
  }
}

// Generation of the data programmed at ppa, -1 when the model knows none
int mdl_phys_gen(int ppa) {
  phys_t *p = phys_get((uint32_t)ppa & 0x3fffffffu);
  return p ? (int)p->gen : -1;
}

int mdl_sb_count(int sb) { return sb_count[sb & (SB_COUNT - 1)]; }
int mdl_sb_known(int sb) { return !sb_unknown[sb & (SB_COUNT - 1)]; }

// Committed map entry: {valid, lost, ppa}, zero when unmapped
// The entry that the journal record of the last completed WRITE carries
int mdl_host_entry(int map_idx) {
  entry_t *e = entry_find((uint32_t)map_idx);
  if (e && e->lost) return (int)0x40000000u;
  if (!e || !e->mapped) return 0;
  return (int)(0x80000000u | e->host_ppa);
}

int mdl_map_entry(int map_idx) {
  entry_t *e = entry_find((uint32_t)map_idx);
  if (e && e->lost) return (int)0x40000000u;
  if (!e || !e->mapped) return 0;
  return (int)(0x80000000u | e->ppa);
}

// Statistics

void mdl_stat_event(int event, int arg) {
  switch (event) {
    case EV_MAPC_REQUEST: stats[ST_MAPC_REQUEST]++; break;
    case EV_MAPC_FILL: stats[ST_MAPC_FILL]++; break;
    case EV_PROG_FAIL: stats[ST_PROG_FAIL]++; break;
    case EV_ERASE:
      stats[ST_ERASE]++;
      if (arg) stats[ST_ERASE_FAIL]++;
      break;
    case EV_RETRY:
      if (arg >= 1 && arg <= 7) stats[ST_RETRY + arg - 1]++;
      else model_error("retry read at level 0", 0, arg, 0);
      break;
    default: model_error("unknown statistics event", 0, event, arg);
  }
}

long long mdl_stat(int which) { return which >= 0 && which < ST_COUNT ? stats[which] : -1; }

int mdl_errors(void) { return (int)errors; }
int mdl_programs_host(void) { return (int)programs_host; }
int mdl_programs_other(void) { return (int)programs_other; }
int mdl_programs_gc(void) { return (int)programs_gc; }

// Map indexes the model knows, for the DRAM map check
int mdl_entry_count(void) { return (int)table_cap; }
int mdl_entry_at(int slot, int *map_idx) {
  if (slot < 0 || (uint32_t)slot >= table_cap || !table[slot].used) return 0;
  *map_idx = (int)table[slot].map_idx;
  return 1;
}

#ifdef __cplusplus
}
#endif
