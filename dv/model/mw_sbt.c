// Superblock table and GC victim model

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SB_MAX 2048
#define BUCKETS 32
#define REC_WINDOW 8192
#define JMAP_BUCKETS (1u << 16)
#define SEQ_SLACK 512
#define CHAIN_DEPTH 16
#define CHAIN_BUDGET 4096

enum { ST_FREE = 0, ST_OPEN = 1, ST_CLOSED = 2, ST_VICTIM = 3, ST_RETIRING = 4, ST_BAD = 5, ST_SET_ASIDE = 6 };
enum { JR_PAD = 0, JR_HOST, JR_RELOC, JR_TRIM, JR_LOST, JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE, JR_SB_BAD, JR_EPOCH };
enum { POLICY_GREEDY = 0, POLICY_COST_BENEFIT = 1 };

typedef struct sb {
  int state;
  int part;
  int owner;
  int capacity;
  int erase_count;
  long count;
  uint64_t close_seq;
  uint32_t zero_seq;  // journal record that last took the count to zero
  uint64_t order;  // insertion stamp within its bucket
  int bucket;
  int owed;      // a zero-count superblock passed over by a later victim
  int close_retiring;  // a program into it failed, so it closes as RETIRING
  int unsynced;  // state, capacity and erase count wait for a window read
  int retiring;  // a failed program's block leaves the mask at the next erase
  int stale_capacity;  // only the capacity waits for a window read
  int victim_pending;  // GC read it before its SB_CLOSE reached the ring: 1, or 2 when strict
  long victim_count;   // count when GC chose it
  uint64_t touch_seq;  // order in which GC first touched its victims
  int touch_state;     // state when GC first touched it
  int rewound;         // touched after the victim being judged, so it may have been chosen first
  int judge;           // chosen on records that had not all reached the ring, judged again as they arrive
  int judge_last_nominated;
  int judge_nominated;
  int judge_victims;   // victims of its partition when GC first touched it
  uint64_t retired_members;  // members of failed programs, out at the next erase
} sb_t;

typedef struct part {
  int enabled;
  int first;
  int last;
  int policy;
  uint8_t window[SB_MAX];  // superblocks predicted since the last victim
  int window_size;
  int victims;
  int ambiguous;
  int mismatches;
  int last_nominated;  // the previous victim was a wear nomination
  int nominated;       // nominated victims chosen
  int gc_open_allowed; // a failed GC program may take the last free superblock
  int low_gain;        // policy victims chosen below the minimum gain
  int space_breaks;    // superblock opens against the free-count rules
} part_t;

// Journal-derived map: map index -> entry {valid, lost, ppa}
typedef struct jentry {
  uint32_t map_idx;
  uint32_t word;
  uint32_t relocs;
  struct jentry *next;
} jentry_t;

typedef struct jrec {
  int present;
  int typ;
  uint32_t seq;
  uint32_t map_idx;
  uint32_t old_word;
  uint32_t new_word;
} jrec_t;

static sb_t sbt[SB_MAX];
static part_t parts[2];
static int bucket_shift = 14;
static int wl_threshold = 256;
static long min_gain;       // MIN_GAIN, one row of data units plus one plane page
static long sb_units;       // capacity of a superblock with every member good
static long member_units;   // data units that one member adds to a superblock
static int gc_reserve = -1; // GC_RESERVE, whose free count and 2 stop host opens, -1 unchecked
static int space_strict;    // breaks of the free-count rules are model errors
static uint64_t order_stamp;
static uint64_t write_seq;  // one above the highest OOB sequence seen
static jentry_t *jmap[JMAP_BUCKETS];
static jrec_t recs[REC_WINDOW];
static uint32_t next_rec;
static long rec_applied, rec_waiting;
static long sbt_errors;
static long reloc_seen, lost_seen, cas_bad, retire_seen;
static uint32_t record_seq;  // sequence of the record being applied

// Count before each of the last HIST_DEPTH changes of every superblock, for
// the check of superblock table items against their label
#define HIST_DEPTH 256
typedef struct {
  uint32_t seq;
  long before;
} count_change_t;
static count_change_t count_hist[SB_MAX][HIST_DEPTH];
static uint32_t count_changes[SB_MAX];
static uint32_t hist_base;  // first sequence whose changes are all kept
static int formatting;
static int loose_victims;  // after a mount, GC victims are not followed
static int mounting;       // a mount is collecting its RETIRING superblocks
static int judges;         // victims waiting for the records of their selection
static uint64_t touches;

static const int verbose_limit = 40;

static void sbt_error(const char *what, long a, long b, long c) {
  sbt_errors++;
  if (sbt_errors <= verbose_limit) printf("[model] ERROR %s: %ld %ld %ld\n", what, a, b, c);
}

// T[u] = (1 - u) / 2u scaled by 256
static uint32_t cb_table(int u8) { return u8 == 0 ? 65535u : (uint32_t)(128 * (256 - u8) / u8); }

static int bucket_of(long count) {
  long b = count >> bucket_shift;
  return b > BUCKETS - 1 ? BUCKETS - 1 : (int)b;
}

static int u8_of(long count, int capacity) {
  if (capacity <= 0) return 255;
  long u = (256 * count) / capacity;
  return u > 255 ? 255 : (int)u;
}

// Journal map

static jentry_t **jmap_find(uint32_t map_idx) {
  jentry_t **pp = &jmap[mw_mix64(map_idx) & (JMAP_BUCKETS - 1)];
  while (*pp && (*pp)->map_idx != map_idx) pp = &(*pp)->next;
  return pp;
}

static uint32_t jmap_get(uint32_t map_idx) {
  jentry_t **pp = jmap_find(map_idx);
  return *pp ? (*pp)->word : 0;
}

static jentry_t *jmap_entry(uint32_t map_idx) {
  jentry_t **pp = jmap_find(map_idx);
  if (!*pp) {
    *pp = (jentry_t *)calloc(1, sizeof(jentry_t));
    (*pp)->map_idx = map_idx;
  }
  return *pp;
}

static void jmap_set(uint32_t map_idx, uint32_t word) { jmap_entry(map_idx)->word = word; }

static void jmap_clear(void) {
  for (uint32_t b = 0; b < JMAP_BUCKETS; b++)
    while (jmap[b]) {
      jentry_t *n = jmap[b]->next;
      free(jmap[b]);
      jmap[b] = n;
    }
}

static int word_valid(uint32_t w) { return (w >> 31) & 1; }
static int word_sb(uint32_t w) { return (int)((w >> 19) & (SB_MAX - 1)); }

// Count changes keep the greedy buckets in step. A change that moves a
// CLOSED superblock to another bucket puts it at the tail of the new one.
static void count_add(int sb, long delta) {
  sb_t *s = &sbt[sb];
  count_change_t *c = &count_hist[sb][count_changes[sb] % HIST_DEPTH];
  c->seq = record_seq;
  c->before = s->count;
  count_changes[sb]++;
  s->count += delta;
  if (s->count < 0) sbt_error("superblock count below zero in the journal", sb, s->count, delta);
  if (s->count == 0 && delta < 0) s->zero_seq = record_seq;
  if (s->state == ST_CLOSED) {
    int b = bucket_of(s->count);
    if (b != s->bucket) {
      s->bucket = b;
      s->order = ++order_stamp;
    }
  }
}

// Victim prediction

static int in_part(int p, int sb) {
  return parts[p].enabled && sb >= parts[p].first && sb <= parts[p].last && sbt[sb].part == p;
}

// The spread runs from the lowest count of a CLOSED superblock, the one a
// nomination would take, to the highest of any superblock that is not BAD. A
// FREE or OPEN superblock with a lower count must not hold the spread open,
// or an idle partition would nominate for ever.
static int wear_nominee(int p) {
  int hi = -1, pick = -1;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++) {
    if (sbt[sb].state == ST_BAD) continue;
    if (sbt[sb].erase_count > hi) hi = sbt[sb].erase_count;
    if (in_part(p, sb) && sbt[sb].state == ST_CLOSED && (pick < 0 || sbt[sb].erase_count < sbt[pick].erase_count))
      pick = sb;
  }
  if (pick < 0 || hi - sbt[pick].erase_count <= wl_threshold) return -1;
  return pick;
}

static void cb_score(int sb, uint64_t *lo, uint64_t *hi) {
  sb_t *s = &sbt[sb];
  uint64_t t = cb_table(u8_of(s->count, s->capacity));
  uint64_t age = write_seq > s->close_seq ? write_seq - s->close_seq : 0;
  uint64_t age_lo = age > SEQ_SLACK ? age - SEQ_SLACK : 0;
  uint64_t age_hi = age + SEQ_SLACK;
  const uint64_t cap = (1ull << 24) - 1;
  if (age_lo > cap) age_lo = cap;
  if (age_hi > cap) age_hi = cap;
  *lo = age_lo * t;
  *hi = age_hi * t;
}

// Rank of a candidate: lower goes first. Greedy ranks by bucket then order,
// cost-benefit by score then index. Returns 0 for a superblock that is not one.
static int candidate(int p, int sb) { return in_part(p, sb) && sbt[sb].state == ST_CLOSED; }

// A policy victim must free at least MIN_GAIN units
static long gain(int sb) { return (long)sbt[sb].capacity - sbt[sb].count; }
static int eligible(int p, int sb) { return candidate(p, sb) && gain(sb) >= min_gain && gain(sb) > 0; }

static int greedy_before(int a, int b) {
  if (sbt[a].bucket != sbt[b].bucket) return sbt[a].bucket < sbt[b].bucket;
  if (sbt[a].order != sbt[b].order) return sbt[a].order < sbt[b].order;
  return a < b;
}

static int cb_before(int a, int b) {
  uint64_t alo, ahi, blo, bhi;
  cb_score(a, &alo, &ahi);
  cb_score(b, &blo, &bhi);
  uint64_t as = (alo + ahi) / 2, bs = (blo + bhi) / 2;
  if (as != bs) return as > bs;
  return a < b;
}

// Head of the lowest non-empty greedy bucket, whatever its gain
static int greedy_head(int p) {
  int head = -1;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (candidate(p, sb) && (head < 0 || greedy_before(sb, head))) head = sb;
  return head;
}

// Greedy order: the head when it meets the minimum gain, otherwise the lowest
// count among the superblocks that do, ties to the lowest index
static int greedy_fallback(int p) { int head = greedy_head(p); return head >= 0 && !eligible(p, head); }

static int policy_before(int p, int a, int b) {
  if (parts[p].policy != POLICY_GREEDY) return cb_before(a, b);
  if (!greedy_fallback(p)) return greedy_before(a, b);
  if (sbt[a].count != sbt[b].count) return sbt[a].count < sbt[b].count;
  return a < b;
}

// Policy choices of partition p right now; cost-benefit gives every candidate
// whose best case reaches the others' worst case
static int policy_victims(int p, int *out, int max) {
  int n = 0;
  if (parts[p].policy == POLICY_GREEDY) {
    int best = -1;
    for (int sb = parts[p].first; sb <= parts[p].last; sb++)
      if (eligible(p, sb) && (best < 0 || policy_before(p, sb, best))) best = sb;
    if (best < 0) return 0;
    out[0] = best;
    return 1;
  }
  uint64_t floor_score = 0;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++) {
    uint64_t lo, hi;
    if (!eligible(p, sb)) continue;
    cb_score(sb, &lo, &hi);
    if (lo > floor_score) floor_score = lo;
  }
  for (int sb = parts[p].first; sb <= parts[p].last && n < max; sb++) {
    uint64_t lo, hi;
    if (!eligible(p, sb)) continue;
    cb_score(sb, &lo, &hi);
    if (hi >= floor_score) out[n++] = sb;
  }
  return n;
}

static int free_count(int p);

// Superblocks that may be the next victim of partition p right now:
// RETIRING, then an emptied SET_ASIDE, then the nominee (alternating with the
// policy), then the policy's choice
static int possible_victims(int p, int *out, int max) {
  int n = 0;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (in_part(p, sb) && sbt[sb].state == ST_RETIRING) {
      out[0] = sb;
      return 1;
    }
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (in_part(p, sb) && sbt[sb].state == ST_SET_ASIDE && sbt[sb].count == 0) {
      out[0] = sb;
      return 1;
    }

  // Before READY a mount takes no other CLOSED superblock, and an empty one
  // only while the partition has no free superblock
  if (mounting) {
    if (free_count(p) != 0) return 0;
    for (int sb = parts[p].first; sb <= parts[p].last && n < max; sb++)
      if (candidate(p, sb) && sbt[sb].count == 0) out[n++] = sb;
    return n;
  }

  int nominee = wear_nominee(p);
  n = policy_victims(p, out, max);
  if (nominee >= 0 && (!parts[p].last_nominated || n == 0)) {
    out[0] = nominee;
    return 1;
  }
  return n;
}

// Tell whether choosing sb now is a wear nomination. After a nomination the
// nominee can still come as the policy's own choice.
static int nominated_now(int p, int sb) {
  if (sbt[sb].state != ST_CLOSED || sb != wear_nominee(p)) return 0;
  if (!parts[p].last_nominated) return 1;
  int list[SB_MAX];
  int n = policy_victims(p, list, SB_MAX);
  for (int i = 0; i < n; i++)
    if (list[i] == sb) return 0;
  return 1;
}

// Search the selections that may have come before sb. An empty superblock can
// be passed over, because it has no reads and its ERASE waits for the erase
// gate, so sb's reads can reach the die ports first. So can a victim that GC
// touched after sb, because the reads of victims in collection reach the die
// ports in the order of the die queues.
static int chain_to(int p, int sb, int depth, const uint8_t *window, int *path, int *length, int *budget) {
  int list[SB_MAX];
  int n = possible_victims(p, list, SB_MAX);
  for (int i = 0; i < n; i++)
    if (list[i] == sb) return 1;
  if (depth == 0 || --*budget < 0) return 0;

  // Add the empty superblocks predicted since the last victim
  for (int x = parts[p].first; window && x <= parts[p].last; x++) {
    int listed = 0;
    for (int i = 0; i < n; i++) listed |= list[i] == x;
    if (window[x] && !listed && (sbt[x].state == ST_CLOSED || sbt[x].state == ST_RETIRING ||
                                 sbt[x].state == ST_SET_ASIDE)) list[n++] = x;
  }

  for (int i = 0; i < n; i++) {
    int x = list[i];
    sb_t *s = &sbt[x];
    if (x == sb || (s->count != 0 && !s->rewound)) continue;

    // Select x for a trial, then undo it
    int state = s->state, last = parts[p].last_nominated;
    if (state == ST_CLOSED) parts[p].last_nominated = nominated_now(p, x);
    s->state = ST_VICTIM;
    path[(*length)++] = x;
    int found = chain_to(p, sb, depth - 1, NULL, path, length, budget);
    s->state = state;
    parts[p].last_nominated = last;
    if (found) return 1;
    (*length)--;
  }
  return 0;
}

// Record the empty victims passed over, in their order of selection
static void take_chain(int p, const int *path, int length) {
  part_t *pp = &parts[p];
  for (int i = 0; i < length; i++) {
    sb_t *s = &sbt[path[i]];
    int nominated = nominated_now(p, path[i]);
    if (s->state == ST_CLOSED) pp->last_nominated = nominated;
    if (nominated) pp->nominated++;
    pp->victims++;
    printf("[model] partition %d victim %d count 0%s selected before the next one and not yet erased\n", p, path[i],
           nominated ? " nominated" : "");
    s->touch_seq = ++touches;
    s->touch_state = s->state;
    s->state = ST_VICTIM;
    s->owed = 1;
    s->victim_count = 0;
  }
}

static void note_predictions(void) {
  int list[SB_MAX];
  for (int p = 0; p < 2; p++) {
    if (!parts[p].enabled) continue;
    int n = possible_victims(p, list, SB_MAX);
    for (int i = 0; i < n; i++)
      if (!parts[p].window[list[i]]) {
        parts[p].window[list[i]] = 1;
        parts[p].window_size++;
      }
  }
}

static void window_reset(int p) {
  memset(parts[p].window, 0, sizeof(parts[p].window));
  parts[p].window_size = 0;
}

static int judge_fits(int sb, int *path, int *length);
static void judge_accept(int sb, int fits, const int *path, int length);

// Configuration

void mdl_sbt_format(int shift, int wl) {
  // Leave unjudged a waiting victim that the present table does not explain,
  // because a cut can lose the records that it needs
  for (int sb = 0; judges && sb < SB_MAX; sb++)
    if (sbt[sb].judge) {
      int path[CHAIN_DEPTH], length;
      int fits = judge_fits(sb, path, &length);
      if (fits) {
        judge_accept(sb, fits, path, length);
        continue;
      }
      judges--;
      printf("[model] WARNING partition %d victim %d not judged: the table was reloaded before the records of its selection arrived\n",
             sbt[sb].part, sb);
    }
  judges = 0;
  memset(sbt, 0, sizeof(sbt));
  memset(parts, 0, sizeof(parts));
  bucket_shift = shift;
  wl_threshold = wl;
  order_stamp = 0;
  write_seq = 0;
  jmap_clear();
  memset(recs, 0, sizeof(recs));
  next_rec = 0;
  memset(count_changes, 0, sizeof(count_changes));
  hist_base = 0;
  rec_applied = rec_waiting = 0;
  sbt_errors = 0;
  reloc_seen = lost_seen = cas_bad = retire_seen = 0;
  for (int sb = 0; sb < SB_MAX; sb++) sbt[sb].part = -1;
  loose_victims = 0;
  mounting = 0;
}

// Space rules of the geometry: MIN_GAIN, SB_UNITS and GC_RESERVE, and whether
// their breaks are model errors
void mdl_sbt_rules(int members, int pages, int reserve, int strict) {
  min_gain = (long)members * 4;
  sb_units = (long)(members - 1) * pages * 4;
  member_units = (long)pages * 4;
  gc_reserve = reserve;
  space_strict = strict;
}

// Accept the erase of a CLOSED superblock, whose choice as a victim the
// testbench did not follow
void mdl_sbt_loose(int on) { loose_victims = on; }

// Mount collection from the mount command until READY
void mdl_sbt_mounting(int on) {
  mounting = on;
  for (int p = 0; p < 2; p++) window_reset(p);
  note_predictions();
}

// Partition settings; a change of policy across a re-enable keeps the table and bucket order
void mdl_sbt_part(int p, int enabled, int first, int last, int policy) {
  parts[p].enabled = enabled;
  parts[p].first = first;
  parts[p].last = last;
  parts[p].policy = policy;
  for (int sb = first; enabled && sb <= last; sb++) sbt[sb].part = p;
  window_reset(p);
  note_predictions();
}

// Start a quiet phase: forget the predictions made while the table was changing
void mdl_sbt_mark(void) {
  for (int p = 0; p < 2; p++) window_reset(p);
  note_predictions();
}

// Format result of a data superblock: capacity from its good members, BAD or FREE
void mdl_sbt_init(int sb, int capacity, int bad) {
  sbt[sb].capacity = capacity;
  sbt[sb].state = bad ? ST_BAD : ST_FREE;
}

void mdl_sbt_formatting(int on) { formatting = on; }

// Take state, capacity and erase count from the window after an erase failure
// or a format, which the journal does not describe completely
void mdl_sbt_sync(int sb, int state, int capacity, int erase_count) {
  sbt[sb].state = state;
  sbt[sb].capacity = capacity;
  sbt[sb].erase_count = erase_count;
  sbt[sb].unsynced = 0;
  sbt[sb].stale_capacity = 0;
}

// Table entry and map entry read back after a mount
void mdl_sbt_restore(int sb, int state, int count, int capacity, int erase_count, int owner) {
  sb_t *s = &sbt[sb & (SB_MAX - 1)];
  s->state = state;
  s->count = count;
  s->capacity = capacity;
  s->erase_count = erase_count;
  s->owner = owner;
  s->unsynced = 0;
  s->stale_capacity = 0;
  s->owed = 0;

  // The window shows no capacity for a FREE superblock: assume every member and
  // take the real one from the window after it opens
  if (state == ST_FREE && capacity == 0) {
    s->capacity = (int)sb_units;
    s->stale_capacity = 1;
  }
  s->close_seq = write_seq;
  s->bucket = bucket_of(count);
  s->order = ++order_stamp;
}

void mdl_sbt_restore_map(int map_idx, int word) { jmap_set((uint32_t)map_idx, (uint32_t)word); }

// Records below next_seq were written before the mount and are not applied
void mdl_sbt_resume(int next_seq) {
  memset(recs, 0, sizeof(recs));
  next_rec = (uint32_t)next_seq;
  memset(count_changes, 0, sizeof(count_changes));
  hist_base = (uint32_t)next_seq;
  rec_waiting = 0;
  note_predictions();
}

int mdl_sbt_unsynced(int sb) {
  return sbt[sb & (SB_MAX - 1)].unsynced || sbt[sb & (SB_MAX - 1)].stale_capacity;
}

// A state the testbench read from the window
void mdl_sbt_set_retiring(int sb) {
  if (sbt[sb].state == ST_OPEN || sbt[sb].state == ST_CLOSED) sbt[sb].state = ST_RETIRING;
  note_predictions();
}

// Die-port observations

void mdl_sbt_seq(long long seq) {
  if ((uint64_t)seq + 1 > write_seq) write_seq = (uint64_t)seq + 1;
}

// First GC read or erase of a superblock that is not an active victim
int mdl_sbt_victim(int sb, int strict) {
  int p = sbt[sb].part;
  long before = sbt_errors;
  if (p < 0 || !parts[p].enabled) {
    sbt_error("GC touched a superblock outside the enabled partitions", sb, p, 0);
    return 1;
  }
  part_t *pp = &parts[p];
  sb_t *s = &sbt[sb];
  // GC may choose a superblock once its SB_CLOSE is appended, before the
  // record reaches the DRAM ring, so judge the choice when the record arrives
  if (s->state == ST_OPEN) {
    s->victim_pending = 1 + (strict != 0);
    printf("[model] partition %d victim %d read by GC before its SB_CLOSE arrived\n", p, sb);
    return 0;
  }
  if (s->state == ST_VICTIM) {
    // a zero-count victim passed over earlier, now seen by its erase
    if (s->owed) printf("[model] partition %d victim %d seen (zero count, passed over earlier)\n", p, sb);
    s->owed = 0;
    return 0;
  }
  pp->victims++;
  if (s->state != ST_CLOSED && s->state != ST_RETIRING && s->state != ST_SET_ASIDE) {
    sbt_error("victim is not CLOSED, RETIRING or SET_ASIDE in the model (superblock, state, partition)", sb, s->state,
              p);
    s->state = ST_VICTIM;
    return 1;
  }
  note_predictions();
  int predicted = pp->window[sb];
  if (!predicted) {
    int path[CHAIN_DEPTH], length = 0, budget = CHAIN_BUDGET;
    predicted = chain_to(p, sb, CHAIN_DEPTH, pp->window, path, &length, &budget);
    if (predicted) take_chain(p, path, length);
  }

  // The count and state changes that GC saw reach the ring as records some
  // cycles after the table took them, so a choice that the records seen so far
  // do not explain waits for the records that follow
  int nominated = nominated_now(p, sb);
  int low = s->state == ST_CLOSED && !nominated && !eligible(p, sb);
  if (pp->window_size > 1) pp->ambiguous++;
  if (!predicted || low) {
    s->judge = 1;
    s->judge_last_nominated = pp->last_nominated;
    s->judge_nominated = nominated;
    s->judge_victims = pp->victims;
    judges++;
    printf("[model] partition %d victim %d count %ld not explained by the records so far, judged again as more arrive\n",
           p, sb, s->count);
  } else if (strict && pp->window_size > 1) {
    sbt_error("victim prediction was not unique in a quiet phase (victim, partition, candidates)", sb, p,
              pp->window_size);
  }

  // RETIRING and SET_ASIDE victims leave the alternation as it was
  if (s->state == ST_CLOSED) pp->last_nominated = nominated;
  if (nominated) pp->nominated++;
  printf("[model] partition %d victim %d count %ld capacity %d%s (%d candidates since the last victim)\n", p, sb,
         s->count, s->capacity, nominated ? " nominated" : "", pp->window_size);
  s->touch_seq = ++touches;
  s->touch_state = s->state;
  s->state = ST_VICTIM;
  s->victim_count = s->count;
  window_reset(p);
  note_predictions();
  return (int)(sbt_errors - before);
}

// Give a waiting victim and the victims touched after it their states from
// before their touch, keeping the present ones in saved
static void judge_rewind(int sb, int *saved) {
  part_t *pp = &parts[sbt[sb].part];
  for (int x = pp->first; x <= pp->last; x++) {
    saved[x] = -1;
    if (sbt[x].state == ST_VICTIM && (x == sb || sbt[x].touch_seq > sbt[sb].touch_seq)) {
      saved[x] = sbt[x].state;
      sbt[x].state = sbt[x].touch_state;
      sbt[x].rewound = x != sb;
    }
  }
}

static void judge_restore(int sb, const int *saved) {
  part_t *pp = &parts[sbt[sb].part];
  for (int x = pp->first; x <= pp->last; x++)
    if (saved[x] >= 0) {
      sbt[x].state = saved[x];
      sbt[x].rewound = 0;
    }
}

// Whether a waiting victim is a possible choice in the present counts, with
// the states and the alternation as they were at its first touch: 0 no, 1 yes,
// 2 yes as a nomination. Empty superblocks and victims touched after it may
// have been chosen ahead of it (path).
static int judge_fits(int sb, int *path, int *length) {
  sb_t *s = &sbt[sb];
  int p = s->part;
  int last = parts[p].last_nominated;
  int saved[SB_MAX], passed[CHAIN_DEPTH];
  int budget = CHAIN_BUDGET, fits = 0;
  judge_rewind(sb, saved);
  parts[p].last_nominated = s->judge_last_nominated;
  *length = 0;
  if (chain_to(p, sb, CHAIN_DEPTH, NULL, path, length, &budget)) {
    for (int i = 0; i < *length; i++) {
      passed[i] = sbt[path[i]].state;
      if (passed[i] == ST_CLOSED) parts[p].last_nominated = nominated_now(p, path[i]);
      sbt[path[i]].state = ST_VICTIM;
    }
    fits = 1 + nominated_now(p, sb);
    for (int i = *length - 1; i >= 0; i--) sbt[path[i]].state = passed[i];
  }
  judge_restore(sb, saved);
  parts[p].last_nominated = last;
  return fits;
}

// Accept a waiting victim as the choice it turned out to be, with the empty
// superblocks passed over that GC has not touched yet
static void judge_accept(int sb, int fits, const int *path, int length) {
  sb_t *s = &sbt[sb];
  part_t *pp = &parts[s->part];
  int nominated = fits == 2;
  int untouched[CHAIN_DEPTH], n = 0;
  for (int i = 0; i < length; i++)
    if (sbt[path[i]].state != ST_VICTIM) untouched[n++] = path[i];
  take_chain(s->part, untouched, n);
  s->judge = 0;
  judges--;
  if (s->touch_state == ST_CLOSED && pp->victims == s->judge_victims) pp->last_nominated = nominated;
  pp->nominated += nominated - s->judge_nominated;
  s->victim_count = s->count;
  printf("[model] partition %d victim %d confirmed with count %ld%s once journal record %u had arrived\n", s->part,
         sb, s->count, nominated ? " nominated" : "", next_rec - 1);
}

// Report a waiting victim that no record explained
static void judge_reject(int sb) {
  sb_t *s = &sbt[sb];
  int p = s->part;
  part_t *pp = &parts[p];
  int last = pp->last_nominated;
  int expect[8], saved[SB_MAX];
  s->judge = 0;
  judges--;
  pp->mismatches++;

  // Show the table as the selection would have seen it
  judge_rewind(sb, saved);
  pp->last_nominated = s->judge_last_nominated;
  int nominee = wear_nominee(p);
  int k = possible_victims(p, expect, 8);
  if (s->state == ST_SET_ASIDE && s->count != 0)
    sbt_error("SET_ASIDE superblock chosen again before its count reached zero (superblock, count, partition)", sb,
              s->count, p);
  if (s->state == ST_CLOSED && !nominated_now(p, sb) && !eligible(p, sb)) {
    pp->low_gain++;
    sbt_error("policy victim frees fewer units than MIN_GAIN (superblock, gain, MIN_GAIN)", sb, gain(sb), min_gain);
  }
  sbt_error("victim differs from the model (victim, partition, predicted)", sb, p, k ? expect[0] : -1);
  printf("[model]   judged once journal records up to %u had arrived\n", next_rec - 1);
  printf("[model]   victim %d count %ld bucket %d capacity %d erase count %d close_seq %llu, W %llu\n", sb, s->count,
         s->bucket, s->capacity, s->erase_count, (unsigned long long)s->close_seq, (unsigned long long)write_seq);
  for (int i = 0; i < k; i++)
    printf("[model]   predicted %d count %ld bucket %d capacity %d erase count %d close_seq %llu\n", expect[i],
           sbt[expect[i]].count, sbt[expect[i]].bucket, sbt[expect[i]].capacity, sbt[expect[i]].erase_count,
           (unsigned long long)sbt[expect[i]].close_seq);

  // Show the wear picture behind the choice
  printf("[model]   wear nominee %d, previous victim nominated %d, erase counts:", nominee, pp->last_nominated);
  for (int x = pp->first; x <= pp->last; x++) printf(" %d:%d/%d", x, sbt[x].erase_count, sbt[x].state);
  printf("\n");
  judge_restore(sb, saved);
  pp->last_nominated = last;
}

// Accept the waiting victims that the table now explains
static void judge_retry(void) {
  for (int sb = 0; judges && sb < SB_MAX; sb++)
    if (sbt[sb].judge) {
      int path[CHAIN_DEPTH], length;
      int fits = judge_fits(sb, path, &length);
      if (fits) judge_accept(sb, fits, path, length);
    }
}

// Accept a waiting victim or report it
static void judge_end(int sb) {
  int path[CHAIN_DEPTH], length;
  int fits = judge_fits(sb, path, &length);
  if (fits) judge_accept(sb, fits, path, length);
  else judge_reject(sb);
}

// A record that GC appends only after it chose the superblock: its own
// relocation, LOST commit or erase. Every record of the table that GC chose
// from has a lower sequence, so the judgement ends before it is applied.
static void judge_due(const jrec_t *r) {
  int sb = -1;
  if ((r->typ == JR_RELOC || r->typ == JR_LOST) && word_valid(r->old_word)) sb = word_sb(r->old_word);
  if (r->typ == JR_SB_ERASE || (r->typ == JR_SB_BAD && !((r->map_idx >> 15) & 1))) sb = (int)(r->map_idx & (SB_MAX - 1));
  if (sb >= 0 && sbt[sb].judge) judge_end(sb);
}

// End every judgement still waiting: at the end of a test all records are in
int mdl_sbt_judge_end(void) {
  long before = sbt_errors;
  for (int sb = 0; judges && sb < SB_MAX; sb++)
    if (sbt[sb].judge) judge_end(sb);
  return (int)(sbt_errors - before);
}

// Erase header of one member block of a data superblock
int mdl_sbt_erase(int sb) {
  sb_t *s = &sbt[sb];
  long before = sbt_errors;
  if (s->state == ST_OPEN || s->state == ST_CLOSED)
    sbt_error("erase of a superblock that was never chosen as a victim (superblock, state)", sb, s->state, 0);
  if (s->count != 0) sbt_error("erase of a superblock whose journaled count is not zero", sb, s->count, 0);
  return (int)(sbt_errors - before);
}

// Free-count rules at an open, with the free count before it. The journal
// orders opens and erases as the block did, so the count is exact here.
static int free_count(int p) {
  int n = 0;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (in_part(p, sb) && sbt[sb].state == ST_FREE) n++;
  return n;
}

static void space_break(int p, const char *what, long a, long b) {
  parts[p].space_breaks++;
  if (space_strict) sbt_error(what, p, a, b);
  else if (parts[p].space_breaks == 1) printf("[model] WARNING %s: %d %ld %ld (checked strictly in its own tests)\n", what, p, a, b);
}

// The GC stream may take the last free superblock for the remaining units of its
// victims. The model does not see the units that GC has handed on, so it checks
// only that a victim is in collection.
static int victims_in_collection(int p) {
  int n = 0;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (in_part(p, sb) && sbt[sb].state == ST_VICTIM) n++;
  return n;
}

// OPEN superblocks of a partition, leaving out those of failed programs
static int open_count(int p) {
  int n = 0;
  for (int sb = parts[p].first; sb <= parts[p].last; sb++)
    if (in_part(p, sb) && sbt[sb].state == ST_OPEN && !sbt[sb].close_retiring) n++;
  return n;
}

static void open_rules(int p, int sb, int stream) {
  int free = free_count(p);
  int host_floor = gc_reserve > 2 ? gc_reserve : 2;
  int held = open_count(p);
  if (held >= 4 && !mounting)
    space_break(p, "superblock opened while the partition holds four OPEN superblocks (partition, superblock, open)", sb,
                held);
  if (stream == 3 * p + 2) {
    if (free < 2 && !parts[p].gc_open_allowed && !mounting && victims_in_collection(p) == 0)
      space_break(p, "GC stream opened the last free superblock without a failed program or a victim (partition, superblock, free)",
                  sb, free);
    parts[p].gc_open_allowed = 0;
  } else if (gc_reserve >= 0 && free <= host_floor) {
    space_break(p, "host stream opened a superblock at or below GC_RESERVE or 2 (partition, superblock, free)", sb, free);
  }
}

// Journal records, applied in sequence order

static void apply_record(const jrec_t *r) {
  uint32_t cur = jmap_get(r->map_idx);
  int sb = (int)(r->map_idx & (SB_MAX - 1));
  record_seq = r->seq;
  switch (r->typ) {
    case JR_HOST:
    case JR_TRIM:
    case JR_RELOC:
    case JR_LOST: {
      uint32_t old_word = r->old_word;
      if (r->typ == JR_RELOC || r->typ == JR_LOST) {
        // CAS: the journaled old location must be the current entry
        if (!word_valid(cur) || (cur & 0x3fffffffu) != (old_word & 0x3fffffffu) || !word_valid(old_word)) {
          cas_bad++;
          sbt_error(r->typ == JR_RELOC ? "RELOC record does not match the current map entry (map index, entry, old)"
                                       : "LOST record does not match the current map entry (map index, entry, old)",
                    r->map_idx, cur, old_word);
        }
      } else if ((word_valid(cur) != word_valid(old_word)) ||
                 (word_valid(cur) && (cur & 0x3fffffffu) != (old_word & 0x3fffffffu))) {
        sbt_error("host record's old location differs from the current map entry (map index, entry, old)", r->map_idx,
                  cur, old_word);
      }
      if (word_valid(cur)) count_add(word_sb(cur), -1);
      if (r->typ == JR_LOST) {
        lost_seen++;
        jmap_set(r->map_idx, 0x40000000u);
        mdl_lost_commit((int)r->map_idx, (int)(old_word & 0x3fffffffu));
      } else if (word_valid(r->new_word)) {
        // A superblock closes only after the updates of all its units, so
        // none may follow its SB_CLOSE
        if (sbt[word_sb(r->new_word)].state != ST_OPEN)
          sbt_error("map update into a superblock that is not OPEN (superblock, state, record type)",
                    word_sb(r->new_word), sbt[word_sb(r->new_word)].state, r->typ);
        jmap_set(r->map_idx, r->new_word);
        count_add(word_sb(r->new_word), 1);
        if (r->typ == JR_RELOC) {
          reloc_seen++;
          jmap_entry(r->map_idx)->relocs++;
          mdl_reloc_commit((int)r->map_idx, (int)(old_word & 0x3fffffffu), (int)(r->new_word & 0x3fffffffu));
        }
      } else {
        jmap_set(r->map_idx, 0);
      }
      break;
    }
    case JR_SB_OPEN: {
      int stream = (int)((r->map_idx >> 11) & 7);
      int p = (int)((r->map_idx >> 14) & 1);
      if (stream == 6) break;
      if (sbt[sb].state == ST_FREE) open_rules(p, sb, stream);
      if (sbt[sb].state != ST_FREE) sbt_error("SB_OPEN of a superblock that is not FREE (superblock, state)", sb, sbt[sb].state, 0);
      if (sbt[sb].part != p) sbt_error("SB_OPEN names the wrong partition (superblock, record, model)", sb, p, sbt[sb].part);
      if (sbt[sb].count != 0) sbt_error("SB_OPEN of a superblock with a nonzero count", sb, sbt[sb].count, 0);
      sbt[sb].state = ST_OPEN;
      sbt[sb].owner = stream;
      break;
    }
    case JR_SB_CLOSE: {
      int stream = (int)((r->map_idx >> 11) & 7);
      if (stream == 6) break;
      int retiring = (int)((r->map_idx >> 15) & 1);
      if (sbt[sb].state != ST_OPEN) sbt_error("SB_CLOSE of a superblock that is not OPEN (superblock, state)", sb, sbt[sb].state, 0);
      if (sbt[sb].close_retiring && !retiring)
        sbt_error("SB_CLOSE without the RETIRING bit after a failed program (superblock, map_idx, 0)", sb,
                  (long)r->map_idx, 0);

      // A mount closes a superblock with an unfinished row as RETIRING
      sbt[sb].state = (retiring || sbt[sb].close_retiring) ? ST_RETIRING : ST_CLOSED;
      sbt[sb].close_retiring = 0;
      sbt[sb].close_seq = ((uint64_t)(r->old_word & 0x3ffffu) << 30) | (r->new_word & 0x3fffffffu);
      sbt[sb].bucket = bucket_of(sbt[sb].count);
      sbt[sb].order = ++order_stamp;
      if (sbt[sb].victim_pending) {
        int strict = sbt[sb].victim_pending == 2;
        sbt[sb].victim_pending = 0;
        mdl_sbt_victim(sb, strict);
      }
      break;
    }
    case JR_SB_ERASE: {
      int count = (int)(r->new_word & 0xffff);
      if (sbt[sb].part < 0) break;
      if (formatting || sbt[sb].unsynced) {
        sbt[sb].erase_count = count;
        break;
      }
      if (sbt[sb].state != ST_VICTIM && sbt[sb].state != ST_RETIRING && sbt[sb].state != ST_SET_ASIDE &&
          !(loose_victims && sbt[sb].state == ST_CLOSED))
        sbt_error("SB_ERASE of a superblock that is not a victim (superblock, state)", sb, sbt[sb].state, 0);
      if (count != sbt[sb].erase_count + 1)
        sbt_error("SB_ERASE erase count is not one above the last (superblock, record, model)", sb, count,
                  sbt[sb].erase_count);
      if (sbt[sb].count != 0) sbt_error("SB_ERASE of a superblock with a nonzero count", sb, sbt[sb].count, 0);
      sbt[sb].erase_count = count;
      sbt[sb].state = ST_FREE;
      sbt[sb].owed = 0;
      // The erase left the retired block out, so the capacity comes from the
      // window. State and erase count stay known, so the superblock can cycle again
      // before that read.
      if (sbt[sb].retiring) {
        sbt[sb].retiring = 0;
        sbt[sb].stale_capacity = 1;
        sbt[sb].capacity -= (int)(__builtin_popcountll(sbt[sb].retired_members) * member_units);
        sbt[sb].retired_members = 0;
      }
      break;
    }
    case JR_SB_BAD:
      mdl_fault_note_bad((int)r->map_idx, (int)(r->new_word & 0x3fffffffu));
      // Bit 15 marks a failed program: the superblock closes as RETIRING, and the
      // block retires at the next erase
      if ((r->map_idx >> 15) & 1) {
        int stream = (int)((r->map_idx >> 11) & 7);
        retire_seen++;
        // A metadata superblock stays out of the table and keeps being written
        if (stream == 6) break;
        if (stream == 2 || stream == 5) parts[stream / 3].gc_open_allowed = 1;
        sbt[sb].retiring = 1;
        sbt[sb].retired_members |= 1ull << ((r->new_word >> 2) & 63);
        if (sbt[sb].state == ST_OPEN) sbt[sb].close_retiring = 1;
        break;
      }
      // FREE with a smaller mask or BAD: the window tells which
      if (sbt[sb].part >= 0 && !formatting) {
        sbt[sb].state = ST_FREE;
        sbt[sb].unsynced = 1;
        sbt[sb].owed = 0;
      }
      break;
    default:
      break;
  }
}

// One record seen in the DRAM ring; returns 1 when it could not be placed
int mdl_jrec(int typ, int seq, int map_idx, int old_word, int new_word) {
  uint32_t s = (uint32_t)seq;
  if (typ == JR_PAD) return 0;
  if ((int32_t)(s - next_rec) < 0) return 0;  // written again after it was applied
  if (s - next_rec >= REC_WINDOW) {
    sbt_error("journal record too far ahead of the next expected sequence", s, next_rec, 0);
    return 1;
  }
  jrec_t *r = &recs[s % REC_WINDOW];
  if (!r->present) rec_waiting++;
  r->present = 1;
  r->typ = typ;
  r->seq = s;
  r->map_idx = (uint32_t)map_idx;
  r->old_word = (uint32_t)old_word;
  r->new_word = (uint32_t)new_word;
  while (recs[next_rec % REC_WINDOW].present && recs[next_rec % REC_WINDOW].seq == next_rec) {
    jrec_t *a = &recs[next_rec % REC_WINDOW];
    if (judges) judge_due(a);
    apply_record(a);
    a->present = 0;
    rec_waiting--;
    rec_applied++;
    next_rec++;
    if (judges) judge_retry();
    note_predictions();
  }
  return 0;
}

// Queries

int mdl_sbt_count(int sb) { return (int)sbt[sb & (SB_MAX - 1)].count; }

// Count after every record below label, or -1 when the records up to the
// label are not all applied yet or the change history no longer reaches back
int mdl_sbt_count_at(int sb, int label) {
  uint32_t j = (uint32_t)label;
  int k = sb & (SB_MAX - 1);
  uint32_t n = count_changes[k];
  long count = sbt[k].count;
  if ((int32_t)(j - hist_base) < 0 || (int32_t)(next_rec - j) < 0) return -1;
  for (uint32_t i = n; i > 0; i--) {
    const count_change_t *c = &count_hist[k][(i - 1) % HIST_DEPTH];
    if (n - i + 1 > HIST_DEPTH) return -1;
    if ((int32_t)(c->seq - j) < 0) return (int)count;
    count = c->before;
  }
  return (int)count;
}
int mdl_sbt_state(int sb) { return sbt[sb & (SB_MAX - 1)].state; }
int mdl_sbt_capacity(int sb) { return sbt[sb & (SB_MAX - 1)].capacity; }
int mdl_sbt_erase_count(int sb) { return sbt[sb & (SB_MAX - 1)].erase_count; }
int mdl_sbt_owner(int sb) { return sbt[sb & (SB_MAX - 1)].owner; }
int mdl_jmap(int map_idx) { return (int)jmap_get((uint32_t)map_idx); }
int mdl_sbt_errors(void) { return (int)sbt_errors; }
int mdl_sbt_pending_records(void) { return (int)rec_waiting; }
int mdl_sbt_next_record(void) { return (int)next_rec; }

// Next victim of a partition as the model sees it now, -1 when none
int mdl_sbt_predict(int p) {
  int list[SB_MAX];
  int n = possible_victims(p, list, SB_MAX);
  return n == 1 ? list[0] : (n == 0 ? -1 : -2);
}

// 0 victims, 1 ambiguous, 2 mismatches of a partition
int mdl_sbt_stat(int p, int which) {
  return which == 0 ? parts[p].victims : (which == 1 ? parts[p].ambiguous : parts[p].mismatches);
}

long long mdl_sbt_write_seq(void) { return (long long)write_seq; }
int mdl_sbt_relocs(void) { return (int)reloc_seen; }

// RELOC records of one map index since format
int mdl_sbt_relocs_of(int map_idx) {
  jentry_t **pp = jmap_find((uint32_t)map_idx);
  return *pp ? (int)(*pp)->relocs : 0;
}

// Journal sequence of the record that last brought a superblock's count to zero
int mdl_sbt_zero_seq(int sb) { return (int)sbt[sb & (SB_MAX - 1)].zero_seq; }
int mdl_sbt_losts(void) { return (int)lost_seen; }
int mdl_sbt_retires(void) { return (int)retire_seen; }

// A victim that the window showed SET_ASIDE: it leaves its victim slot
void mdl_sbt_set_aside(int sb) {
  sb &= SB_MAX - 1;
  if (sbt[sb].judge) judge_end(sb);
  if (sbt[sb].state == ST_VICTIM) sbt[sb].state = ST_SET_ASIDE;
  note_predictions();
}

int mdl_sbt_free(int p) { return free_count(p & 1); }

// Invalid units in the CLOSED superblocks of a partition
long long mdl_sbt_invalid_closed(int p) {
  long long n = 0;
  for (int sb = parts[p & 1].first; sb <= parts[p & 1].last; sb++)
    if (candidate(p & 1, sb)) n += gain(sb);
  return n;
}

// CLOSED superblocks of a partition that meet the minimum gain
int mdl_sbt_eligible(int p) {
  int n = 0;
  for (int sb = parts[p & 1].first; sb <= parts[p & 1].last; sb++) n += eligible(p & 1, sb);
  return n;
}

int mdl_sbt_min_gain(void) { return (int)min_gain; }
int mdl_sbt_victim_count(int sb) { return (int)sbt[sb & (SB_MAX - 1)].victim_count; }

// 3 nominated victims, 4 policy victims below MIN_GAIN, 5 breaks of the free-count rules
int mdl_sbt_stat_rules(int p, int which) {
  part_t *pp = &parts[p & 1];
  return which == 3 ? pp->nominated : (which == 4 ? pp->low_gain : pp->space_breaks);
}

#ifdef __cplusplus
}
#endif
