// =============================================================================
// gy_store.c : Receive acceptance and out-of-order store model
// =============================================================================

#include "gy_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ERR(...) (snprintf(err, GYM_ERR_LEN, __VA_ARGS__), 1)

static int seq_gt(uint32_t a, uint32_t b) { return (int32_t)(a - b) > 0; }

// ---- Layout -----------------------------------------------------------------------

// Stream offsets count from the venue's first data byte. A run is a maximal
// range of held offsets, and a block holds one 256-byte window of sequence
// space of one session.
#define RX_RUNS       4
#define RX_BLOCK_BITS 8
#define RX_BLOCKS_MAX 64
#define RX_FRAMES     8
#define RX_HIST       16
#define RX_NEVER      0xFFFFFFFFFFFFFFFFull
#define RX_OUTCOMES   4096

// A store word takes its block 3 cycles after the beat of its last byte in
// the segment, or 4 for a word spilled by the last beat (Interface
// Specification, section 4.9.1).
#define RX_WORD_BITS  5
#define RX_TAKE_AFTER 3
#define RX_TAKE_SPILL 4
#define RX_TAKES      64

// A passed first run is discarded 7 cycles after the verdict that passed it
// on an idle port, and by 14 + 397 cycles per run ahead under minimum-size
// frames (section 4.9.1, table Discard of a passed first run).
#define RX_DISCARD_IDLE 7
#define RX_DISCARD_LOAD 14
#define RX_RUN_AHEAD    397

// A release request in cycle E frees from E + 5 at the earliest and by
// E + SESSIONS + 8 (Interface Specification, section 4.9.1).
#define RX_FREE_FIRST 5
#define RX_FREE_SLACK 8
#define RX_RUN_CUT    1460
#define RX_RUN_MAX    1467

// How long before the model's start of a run its real start may lie. The
// model starts a run 6 cycles before its first transfer, the latest start
// allowed, and a run can wait longer for free cycles and record room.
#define RX_RUN_EARLY  256

// First-run ends kept for each merge, and ends a run may stop at
#define RX_MERGE_ENDS 16
#define RX_RUN_ENDS   64

typedef struct {
  int      used;
  int      session;
  uint32_t window;
  int      frame;     // in-flight frame slot that wrote it, or -1
  int      hold;      // failed frame slot + 1 that may have taken it instead
  int      discard;   // freed by the discard of a passed first run
  uint64_t free_lo;   // release range, free_lo 0 when none is due
  uint64_t free_hi;
} blk_t;

// Runs ending at or below RCV.NXT stay until their discard, which writes the
// runs no earlier than discard_lo (0 when none is due).
typedef struct {
  uint32_t start[RX_RUNS + 1];
  uint32_t end[RX_RUNS + 1];
  int      count;
  int      pad;
  uint64_t discard_lo;
} runs_t;

// One outcome of the store that the specification allows
typedef struct {
  blk_t    blk[RX_BLOCKS_MAX];
  runs_t   runs[GYM_SESSIONS];
  runs_t   held[RX_FRAMES];   // runs of the frame's session at its header
  uint8_t  failed[RX_FRAMES];
  uint8_t  refused[RX_FRAMES]; // not taken into the store, no drain under way at its header
  uint32_t drops[GYM_SESSIONS];
  uint32_t stored[GYM_SESSIONS];
} branch_t;

// A store word of a frame waiting for its take cycle
typedef struct {
  uint64_t at;
  int      port;
  int      slot;
  int      session;
  uint32_t window;
  uint32_t lo;        // new bytes of the word
  uint32_t hi;
  uint64_t id;
  uint64_t order;
} take_t;

typedef struct {
  int      used;
  uint64_t id;
  int      session;
  int      store;      // taken into the store at its header
  int      port;
  uint32_t off;
  uint32_t end;
  uint32_t from;       // first new byte: max(SEG.SEQ, RCV.NXT at the header)
} frame_t;

typedef struct {
  int      open;
  uint32_t base;
  int      wscale;
  uint32_t nxt;
  uint64_t hist_at[RX_HIST];
  uint32_t hist_before[RX_HIST];
  int      hist_used[RX_HIST];
  int      hist_head;
  uint64_t drain_from[RX_HIST];   // under way for certain from here
  uint64_t drain_early[RX_HIST];  // earliest cycle it can be under way
  uint64_t drain_to[RX_HIST];
  uint64_t ready_from;            // earliest cycle of readiness for the next run, 0 unknown
  int      drain_head;
  uint32_t csum_err;
  uint32_t drained;
  int      port;
  uint64_t pass_at;      // verdict that passed the first run, while its discard is due
  int      ahead;        // most runs of the port that can be ahead of that discard
  int      run_open;
  uint32_t run_start;
  uint32_t run_at;
  uint32_t run_end[RX_RUN_ENDS];  // ends the first run may have had at the start
  int      run_ends;
  uint64_t behind_at;    // RCV.NXT may be behind the model's from here, 0 when not
  uint32_t nxt_least;    // lowest RCV.NXT the engine may have meanwhile
  uint64_t merge_at[RX_HIST];         // first run ends before each merge
  uint32_t merge_end[RX_HIST][RX_MERGE_ENDS];
  int      merge_ends[RX_HIST];
  int      merge_head;
} store_sess_t;

// RCV.NXT of RST and FIN acceptance, kept in real time
typedef struct {
  int      open;
  uint32_t base;
  int      wscale;
  uint32_t nxt;
  int      fin;
} accept_t;

static struct {
  int      small;
  int      sessions;
  int      blocks;
  store_sess_t s[GYM_SESSIONS];
  accept_t acc[GYM_SESSIONS];
  frame_t  f[RX_FRAMES];
  branch_t *br;
  int      count;
  int      cap;
  int      peak;
  int      ambiguous;
  int      overflow;
  uint64_t now;
  uint64_t clock;      // synthetic cycle of gym_rx_segment
  uint64_t busy[2];    // last frame or session reset of each port
  take_t   take[RX_TAKES];
  int      takes;
  uint64_t take_order;
} st;

// ---- Branch set -----------------------------------------------------------------------

// The source can lie in the set itself, so it is copied before the set grows
static branch_t *br_add(const branch_t *from) {
  static branch_t copy;
  copy = *from;
  if (st.count == st.cap) {
    st.cap = st.cap ? st.cap * 2 : 8;
    st.br = realloc(st.br, sizeof(branch_t) * (size_t)st.cap);
  }
  st.br[st.count] = copy;
  if (++st.count > st.peak) st.peak = st.count;
  return &st.br[st.count - 1];
}

static void br_remove(int i) {
  st.br[i] = st.br[st.count - 1];
  st.count--;
}

// Which physical block a window holds is not visible, so blocks are kept
// sorted and outcomes that differ only in the order compare equal.
static int blk_cmp(const void *pa, const void *pb) {
  const blk_t *a = pa, *b = pb;
  if (a->used != b->used) return a->used ? -1 : 1;
  if (a->session != b->session) return a->session < b->session ? -1 : 1;
  if (a->window != b->window) return a->window < b->window ? -1 : 1;
  if (a->frame != b->frame) return a->frame < b->frame ? -1 : 1;
  if (a->hold != b->hold) return a->hold < b->hold ? -1 : 1;
  if (a->discard != b->discard) return a->discard < b->discard ? -1 : 1;
  if (a->free_lo != b->free_lo) return a->free_lo < b->free_lo ? -1 : 1;
  if (a->free_hi != b->free_hi) return a->free_hi < b->free_hi ? -1 : 1;
  return 0;
}

// Outcomes that differ only in their counters are merged, keeping the
// lower count, so the set stays small.
static void br_merge(void) {
  int i, j, s;
  for (i = 0; i < st.count; i++) qsort(st.br[i].blk, RX_BLOCKS_MAX, sizeof(blk_t), blk_cmp);
  for (i = 0; i < st.count; i++)
    for (j = st.count - 1; j > i; j--) {
      branch_t *a = &st.br[i], *b = &st.br[j];
      if (memcmp(a->blk, b->blk, sizeof(a->blk)) || memcmp(a->runs, b->runs, sizeof(a->runs)) ||
          memcmp(a->held, b->held, sizeof(a->held)) ||
          memcmp(a->failed, b->failed, sizeof(a->failed)) ||
          memcmp(a->refused, b->refused, sizeof(a->refused)))
        continue;
      for (s = 0; s < GYM_SESSIONS; s++) {
        if (b->drops[s] < a->drops[s]) a->drops[s] = b->drops[s];
        if (b->stored[s] < a->stored[s]) a->stored[s] = b->stored[s];
      }
      br_remove(j);
    }
}

// ---- Init -----------------------------------------------------------------------------

void gym_rx_init(int small) {
  branch_t empty;
  free(st.br);
  memset(&st, 0, sizeof(st));
  st.small = small;
  st.sessions = small ? 8 : 64;
  st.blocks = small ? 16 : 64;
  memset(&empty, 0, sizeof(empty));
  br_add(&empty);
  st.peak = 1;
}

// ---- Helpers --------------------------------------------------------------------------

static void model_time(uint64_t now);

static uint32_t window_of(int s, uint32_t off) { return (st.s[s].base + off) >> RX_BLOCK_BITS; }

// Window w inside a run of r from run first on
static int window_in(int s, const runs_t *r, int first, uint32_t w) {
  int i;
  for (i = first; i < r->count; i++) {
    uint32_t w0 = window_of(s, r->start[i]), w1 = window_of(s, r->end[i] - 1);
    if (seq_gt(r->end[i], r->start[i]) && ((w - w0) & 0xFFFFFFu) <= ((w1 - w0) & 0xFFFFFFu))
      return 1;
  }
  return 0;
}

static int window_in_runs(int s, const runs_t *r, uint32_t w) { return window_in(s, r, 0, w); }

// Leading runs that RCV.NXT has passed, held until their discard
static int passed_runs(int s, const runs_t *r) {
  int n = 0;
  while (n < r->count && !seq_gt(r->end[n], st.s[s].nxt)) n++;
  return n;
}

static int range_held(const runs_t *r, uint32_t lo, uint32_t hi) {
  int i;
  for (i = 0; i < r->count; i++)
    if (!seq_gt(r->start[i], lo) && !seq_gt(hi, r->end[i])) return 1;
  return 0;
}

// Bytes below an offset leave the runs
static void trim_below(runs_t *r, uint32_t e) {
  while (r->count && !seq_gt(r->end[0], e)) {
    memmove(r->start, r->start + 1, sizeof(uint32_t) * RX_RUNS);
    memmove(r->end, r->end + 1, sizeof(uint32_t) * RX_RUNS);
    r->count--;
    r->start[r->count] = 0;
    r->end[r->count] = 0;
  }
  if (r->count && seq_gt(e, r->start[0])) r->start[0] = e;
}

static void nxt_move(int s, uint32_t nxt, uint64_t cycle) {
  store_sess_t *x = &st.s[s];
  if (!seq_gt(nxt, x->nxt)) return;
  x->hist_head = (x->hist_head + 1) % RX_HIST;
  x->hist_at[x->hist_head] = cycle;
  x->hist_before[x->hist_head] = x->nxt;
  x->hist_used[x->hist_head] = 1;
  x->nxt = nxt;
}

// RCV.NXT as it stood in a cycle, from the recent moves
static uint32_t nxt_in(int s, uint64_t cycle) {
  store_sess_t *x = &st.s[s];
  uint32_t v = x->nxt;
  int k, i;
  for (k = 0; k < RX_HIST; k++) {
    i = (x->hist_head - k + RX_HIST) % RX_HIST;
    if (!x->hist_used[i] || x->hist_at[i] <= cycle) break;
    v = x->hist_before[i];
  }
  return v;
}

static int drain_across(int s, uint64_t lo, uint64_t hi) {
  store_sess_t *x = &st.s[s];
  int k;
  for (k = 0; k < RX_HIST; k++)
    if (x->drain_to[k] && x->drain_from[k] <= lo && x->drain_to[k] >= hi) return 1;
  return 0;
}

// A drain under way in some cycle of [lo, hi]: 2 for certain, 1 when its
// run may have started before the model's start of it
static int drain_during(int s, uint64_t lo, uint64_t hi) {
  store_sess_t *x = &st.s[s];
  int k, may = 0;
  for (k = 0; k < RX_HIST; k++) {
    if (!x->drain_to[k] || x->drain_to[k] < lo) continue;
    if (x->drain_from[k] <= hi) return 2;
    if (x->drain_early[k] <= hi) may = 1;
  }
  return may;
}

// Readiness for a run from a cycle on, when the session's first run that
// RCV.NXT has not passed starts at or below RCV.NXT in some outcome
static void ready_note(int s, uint64_t cycle) {
  int j;
  if (st.s[s].ready_from) return;
  for (j = 0; j < st.count; j++) {
    runs_t *r = &st.br[j].runs[s];
    int n = passed_runs(s, r);
    if (n < r->count && !seq_gt(r->start[n], st.s[s].nxt)) {
      st.s[s].ready_from = cycle;
      return;
    }
  }
}

// Every release that is certain by the cycle has happened
static void releases_due(branch_t *b, uint64_t cycle) {
  int i;
  for (i = 0; i < st.blocks; i++)
    if (b->blk[i].used && b->blk[i].free_lo && b->blk[i].free_hi <= cycle)
      memset(&b->blk[i], 0, sizeof(blk_t));
}

// A block of a passed first run waits for the discard, which writes the
// runs no earlier than discard_lo
static void discard_wait(blk_t *k, uint64_t discard_lo) {
  if (k->discard) return;
  k->discard = 1;
  k->hold = 0;
  k->free_lo = discard_lo + RX_FREE_FIRST;
  k->free_hi = RX_NEVER;
}

// A request for a check of session s in cycle E: blocks outside its runs
// and written by no frame still to merge are freed in the stated range.
// Blocks of passed runs stay until the discard.
static void release_request(branch_t *b, int s, uint64_t e) {
  runs_t *r = &b->runs[s];
  int i, passed = passed_runs(s, r);
  for (i = 0; i < st.blocks; i++) {
    blk_t *k = &b->blk[i];
    if (!k->used || k->session != s || k->frame >= 0) continue;
    if (window_in(s, r, passed, k->window)) {
      k->free_lo = 0;
      k->free_hi = 0;
      k->discard = 0;
      continue;
    }
    if (passed && window_in(s, r, 0, k->window)) {
      discard_wait(k, r->discard_lo);
      continue;
    }
    if (k->free_lo && k->free_hi != RX_NEVER) continue;
    k->discard = 0;
    k->free_lo = e + RX_FREE_FIRST;
    k->free_hi = e + (uint64_t)st.sessions + RX_FREE_SLACK;
  }
}

// The discard of the passed runs writes the runs in a cycle from lo to hi,
// which is the cycle E of its release check
static void discard_apply(branch_t *b, int s, uint64_t lo, uint64_t hi) {
  runs_t *r = &b->runs[s];
  int i, passed = passed_runs(s, r);
  if (!r->discard_lo) return;
  if (lo < r->discard_lo) lo = r->discard_lo;
  if (hi < lo) hi = lo;
  r->count -= passed;
  memmove(r->start, r->start + passed, sizeof(uint32_t) * (size_t)r->count);
  memmove(r->end, r->end + passed, sizeof(uint32_t) * (size_t)r->count);
  memset(r->start + r->count, 0, sizeof(uint32_t) * (size_t)(RX_RUNS + 1 - r->count));
  memset(r->end + r->count, 0, sizeof(uint32_t) * (size_t)(RX_RUNS + 1 - r->count));
  r->discard_lo = 0;
  for (i = 0; i < st.blocks; i++) {
    blk_t *k = &b->blk[i];
    if (!k->used || k->session != s || k->frame >= 0 || window_in_runs(s, r, k->window)) continue;
    if (k->free_lo && k->free_hi != RX_NEVER && !k->discard) continue;
    if (!k->discard || k->free_lo < lo + RX_FREE_FIRST) k->free_lo = lo + RX_FREE_FIRST;
    k->free_hi = hi + (uint64_t)st.sessions + RX_FREE_SLACK;
    k->discard = 0;
    k->hold = 0;
  }
}

// Sessions of a port other than s that are ready, draining or waiting for
// a discard in some outcome, so that their runs can be ahead of its discard
static int ready_on_port(int s) {
  int q, j, n = 0;
  for (q = 0; q < st.sessions; q++) {
    store_sess_t *x = &st.s[q];
    if (q == s || !x->open || x->port != st.s[s].port) continue;
    if (x->run_open || x->pass_at) {
      n++;
      continue;
    }
    for (j = 0; j < st.count; j++) {
      runs_t *r = &st.br[j].runs[q];
      if (r->count && !seq_gt(r->start[0], x->nxt)) break;
    }
    if (j < st.count) n++;
  }
  return n;
}

// Due discards whose last allowed cycle has passed. The port is idle after
// its last frame, so the figures of the table for a verdict V apply from
// that frame on: V + 7 with nothing ahead, otherwise 14 + 397 cycles per run
// that can be ahead.
static void discards_settle(uint64_t now) {
  int s, j;
  for (s = 0; s < st.sessions; s++) {
    store_sess_t *x = &st.s[s];
    uint64_t busy, last;
    int ahead, passed = 0;
    if (!x->pass_at) continue;
    ahead = ready_on_port(s);
    if (ahead > x->ahead) x->ahead = ahead;
    for (j = 0; j < st.count; j++) {
      int n = passed_runs(s, &st.br[j].runs[s]);
      if (n > passed) passed = n;
    }
    ahead = x->ahead + (passed > 1 ? passed - 1 : 0);
    busy = st.busy[x->port];
    if (busy <= x->pass_at && !ahead) last = x->pass_at + RX_DISCARD_IDLE;
    else
      last = (busy > x->pass_at ? busy : x->pass_at) + RX_DISCARD_LOAD +
             (uint64_t)RX_RUN_AHEAD * (uint64_t)ahead;
    if (now < last) continue;
    for (j = 0; j < st.count; j++) discard_apply(&st.br[j], s, 0, last);
    x->pass_at = 0;
  }
}

// The discard of session s came no later than a cycle
static void discard_by(int s, uint64_t cycle) {
  int j;
  if (!st.s[s].pass_at) return;
  for (j = 0; j < st.count; j++) discard_apply(&st.br[j], s, 0, cycle);
  st.s[s].pass_at = 0;
}

// ---- Sessions -------------------------------------------------------------------------

void gym_rx_open(int s, uint32_t base, int wscale) {
  store_sess_t *x = &st.s[s];
  uint32_t csum = x->csum_err, drained = x->drained;
  int port = x->port;
  memset(x, 0, sizeof(*x));
  x->port = port;
  x->open = 1;
  x->base = base;
  x->wscale = wscale;
  x->csum_err = csum;
  x->drained = drained;
}

void gym_rx_port(int s, int port) { st.s[s].port = port; }

void gym_rx_accept_open(int s, uint32_t base, int wscale) {
  accept_t *a = &st.acc[s];
  memset(a, 0, sizeof(*a));
  a->open = 1;
  a->base = base;
  a->wscale = wscale;
}

// The connection before ended in a session reset, which discards its runs
// and frees its blocks within the bound.
void gym_rx_reset(int s, uint64_t cycle) {
  int i, j;
  model_time(cycle - 1);
  if (st.busy[st.s[s].port] < cycle + 3) st.busy[st.s[s].port] = cycle + 3;
  for (i = 0; i < RX_FRAMES; i++)
    if (st.f[i].used && st.f[i].session == s) st.f[i].used = 0;
  st.s[s].pass_at = 0;
  st.s[s].ready_from = 0;
  st.s[s].behind_at = 0;
  for (j = 0; j < st.count; j++) {
    branch_t *b = &st.br[j];
    memset(&b->runs[s], 0, sizeof(runs_t));
    for (i = 0; i < st.blocks; i++) {
      blk_t *k = &b->blk[i];
      if (!k->used || k->session != s) continue;
      k->frame = -1;
      if (!k->free_lo || k->free_hi == RX_NEVER) {
        k->discard = 0;
        k->free_lo = cycle + RX_FREE_FIRST;
        k->free_hi = cycle + (uint64_t)st.sessions + RX_FREE_SLACK;
      }
    }
  }
}

// ---- Frames ---------------------------------------------------------------------------

static int frame_slot(uint64_t id) {
  int i;
  for (i = 0; i < RX_FRAMES; i++)
    if (st.f[i].used && st.f[i].id == id) return i;
  return -1;
}

// The header decides whether the segment is delivered or taken into the
// store. It is parsed one cycle after the first payload byte of a segment
// without TCP options, which is s + 8 or s + 9 by tag and start lane. The
// model is told neither, so where the payload comes later both cycles stay
// allowed.
int gym_rx_begin(int s, uint64_t id, uint64_t start, uint64_t first, uint32_t off,
                 uint32_t len, int delivered, int no_payload, char *err) {
  store_sess_t *x = &st.s[s];
  frame_t *f;
  uint32_t end = off + len, lo_nxt, hi_nxt;
  uint64_t lo_hdr = start + 8, hi_hdr = start + 9;
  int i, slot = -1, draining, store;

  if (first && first + 1 <= hi_hdr) lo_hdr = hi_hdr = first + 1 < lo_hdr ? lo_hdr : first + 1;
  model_time(first ? first - 1 : start);
  if (st.busy[x->port] < hi_hdr) st.busy[x->port] = hi_hdr;
  if (!x->open || len == 0 || no_payload) return 0;
  lo_nxt = nxt_in(s, lo_hdr);
  hi_nxt = nxt_in(s, hi_hdr);
  // A due discard is never a drain under way. A ready session's run may
  // have started before the model sees its first transfer.
  draining = drain_during(s, lo_hdr, hi_hdr);
  if (!draining && !x->run_open && x->ready_from && x->ready_from + 5 <= hi_hdr) draining = 1;
  // After a run end chosen among several, the engine's RCV.NXT may be lower
  // and its session ready or draining, so the segment may be stored.
  if (!draining && x->behind_at && x->behind_at <= hi_hdr) draining = 1;
  if (delivered) {
    if (seq_gt(off, hi_nxt))
      return ERR("session %d: segment at stream offset %u delivered live above RCV.NXT %u", s,
                 off, hi_nxt);
    if (drain_across(s, lo_hdr, hi_hdr))
      return ERR("session %d: segment at stream offset %u delivered live while its drain was "
                 "under way", s, off);
    return 0;
  }
  // A segment of a draining session is taken even below RCV.NXT, and its
  // bytes below it are trimmed at the merge. The right edge still applies.
  if (!draining && !seq_gt(end, hi_nxt)) return 0;
  if (off - lo_nxt >= (0xFFFFu << x->wscale) && off - hi_nxt >= (0xFFFFu << x->wscale) &&
      !(draining && seq_gt(hi_nxt, off)))
    return 0;
  store = seq_gt(off, lo_nxt) || draining == 2;
  if (!store && !draining) return 0;
  for (i = 0; i < RX_FRAMES; i++)
    if (!st.f[i].used) {
      slot = i;
      break;
    }
  if (slot < 0) return ERR("store model: more than %d frames in flight", RX_FRAMES);
  f = &st.f[slot];
  memset(f, 0, sizeof(*f));
  f->used = 1;
  f->id = id;
  f->session = s;
  f->store = 1;
  f->port = x->port;
  f->off = off;
  f->end = end;
  f->from = seq_gt(off, lo_nxt) ? off : lo_nxt;
  for (i = 0; i < st.count; i++) {
    st.br[i].failed[slot] = 0;
    st.br[i].refused[slot] = 0;
    st.br[i].held[slot] = st.br[i].runs[s];
  }
  // A run may have started before the header, so the segment is taken into
  // the store in one outcome and refused for record room in the other.
  if (!store) {
    int n = st.count;
    for (i = 0; i < n; i++) br_add(&st.br[i])->refused[slot] = 1;
    st.ambiguous++;
  }
  return 0;
}

// Takes or finds the block of one store word in every outcome, and splits
// an outcome in two where a release may or may not have come first
static void take_window(const take_t *t) {
  int n = st.count, j, i, slot = t->slot, s = t->session;
  uint32_t w = t->window;
  for (j = 0; j < n; j++) {
    branch_t *b = &st.br[j];
    int own = -1, free_blk = -1, cand = -1;
    // only new bytes look up their block
    if (b->refused[slot] || range_held(&b->held[slot], t->lo, t->hi)) continue;
    for (i = 0; i < st.blocks; i++) {
      blk_t *k = &b->blk[i];
      if (!k->used) {
        if (free_blk < 0) free_blk = i;
        continue;
      }
      if (k->session == s && k->window == w) own = i;
      else if (k->free_lo && k->free_lo <= t->at &&
               (cand < 0 || k->free_lo < b->blk[cand].free_lo))
        cand = i;
    }    // A block of the session waiting for its release is written again and
    // kept, which takes the same count as a release and a new take.
    if (own >= 0) {
      blk_t *k = &b->blk[own];
      k->free_lo = 0;
      k->free_hi = 0;
      k->discard = 0;
      k->frame = slot;
      continue;
    }
    if (free_blk >= 0) {
      blk_t *k = &b->blk[free_blk];
      k->used = 1;
      k->session = s;
      k->window = w;
      k->frame = slot;
      k->free_lo = k->free_hi = 0;
      continue;
    }
    // A frame that already failed changes no outcome of its own by a later
    // take. Instead of a split, the earliest release it could have taken
    // stays possible until the frame's own blocks are released.
    if (b->failed[slot]) {
      if (cand >= 0 && !b->blk[cand].hold) {
        b->blk[cand].hold = slot + 1;
        b->blk[cand].free_hi = RX_NEVER;
      }
      continue;
    }
    if (cand >= 0) {
      branch_t *c = br_add(b);
      blk_t *k = &c->blk[cand];
      b = &st.br[j];
      memset(k, 0, sizeof(*k));
      k->used = 1;
      k->session = s;
      k->window = w;
      k->frame = slot;
      st.ambiguous++;
    }
    b->failed[slot] = 1;
  }
}

// ---- Takes ----------------------------------------------------------------------------

static int take_first(const take_t *a, const take_t *b) {
  if (a->at != b->at) return a->at < b->at;
  if (a->port != b->port) return a->port < b->port;
  return a->order < b->order;
}

// Takes up to a cycle in cycle order, port 0 first within a cycle
static void takes_run(uint64_t upto) {
  for (;;) {
    int i, m = -1, j;
    take_t t;
    for (i = 0; i < st.takes; i++)
      if (st.take[i].at <= upto && (m < 0 || take_first(&st.take[i], &st.take[m]))) m = i;
    if (m < 0) return;
    t = st.take[m];
    st.take[m] = st.take[--st.takes];
    if (!st.f[t.slot].used || st.f[t.slot].id != t.id) continue;
    for (j = 0; j < st.count; j++) releases_due(&st.br[j], t.at);
    take_window(&t);
    br_merge();
    // beyond the limit the outcome is undecided, which fails the test
    if (st.count > RX_OUTCOMES) {
      st.overflow = 1;
      st.count = RX_OUTCOMES;
    }
  }
}

// Every event of the store up to a cycle
static void model_time(uint64_t now) {
  discards_settle(now);
  takes_run(now);
}

// Payload bytes [lo, hi) of a frame on xgmii_rx in a cycle. A store word
// whose last byte in the segment is among them takes its block 3 cycles
// later, or 4 when the beat is the segment's last and another word ended in
// it.
void gym_rx_bytes(uint64_t id, uint64_t cycle, uint32_t lo, uint32_t hi) {
  int slot = frame_slot(id);
  frame_t *f;
  uint32_t base, at_word, word_end, last, from;
  int spill;
  model_time(cycle - 1);
  if (slot < 0) return;
  f = &st.f[slot];
  if (st.busy[f->port] < cycle) st.busy[f->port] = cycle;
  if (seq_gt(hi, f->end)) hi = f->end;
  if (!seq_gt(hi, lo)) return;
  base = st.s[f->session].base;
  spill = hi == f->end;
  for (at_word = lo; seq_gt(hi, at_word); at_word = word_end) {
    uint32_t word = at_word - ((base + at_word) & ((1u << RX_WORD_BITS) - 1u));
    take_t *t;
    word_end = word + (1u << RX_WORD_BITS);
    last = seq_gt(word_end, f->end) ? f->end : word_end;
    from = seq_gt(f->from, word) ? f->from : word;
    if (seq_gt(last, hi) || !seq_gt(last, from)) continue;
    if (st.takes == RX_TAKES) {
      st.overflow = 1;
      return;
    }
    t = &st.take[st.takes++];
    t->at = cycle + (spill && seq_gt(word, lo) ? RX_TAKE_SPILL : RX_TAKE_AFTER);
    t->port = f->port;
    t->slot = slot;
    t->id = id;
    t->session = f->session;
    t->window = window_of(f->session, from);
    t->lo = from;
    t->hi = last;
    t->order = st.take_order++;
  }
}

// Merge of a stored range into the runs of one outcome
static int merge(branch_t *b, int s, uint32_t a, uint32_t e) {
  runs_t *r = &b->runs[s], out;
  int i;
  if (!seq_gt(e, a)) return GYM_RX_DROP_HELD;
  for (i = 0; i < r->count; i++)
    if (!seq_gt(r->start[i], a) && !seq_gt(e, r->end[i])) return GYM_RX_DROP_HELD;
  memset(&out, 0, sizeof(out));
  out.discard_lo = r->discard_lo;
  for (i = 0; i < r->count && seq_gt(a, r->end[i]); i++) {
    out.start[out.count] = r->start[i];
    out.end[out.count++] = r->end[i];
  }
  for (; i < r->count && !seq_gt(r->start[i], e); i++) {
    if (seq_gt(a, r->start[i])) a = r->start[i];
    if (seq_gt(r->end[i], e)) e = r->end[i];
  }
  out.start[out.count] = a;
  out.end[out.count++] = e;
  if (out.count > RX_RUNS) return GYM_RX_DROP_RUNS;
  for (; i < r->count; i++) {
    if (out.count == RX_RUNS) return GYM_RX_DROP_RUNS;
    out.start[out.count] = r->start[i];
    out.end[out.count++] = r->end[i];
  }
  *r = out;
  return GYM_RX_STORED;
}

// An end joins a list once. A full list leaves the run end undecided,
// which fails the test.
static int end_add(uint32_t *list, int count, int room, uint32_t e) {
  int k;
  for (k = 0; k < count; k++)
    if (list[k] == e) return count;
  if (count == room) {
    st.overflow = 1;
    return count;
  }
  list[count] = e;
  return count + 1;
}

// Every end over the outcomes of a first run that starts at or below
// RCV.NXT and ends above it. A run stops at the end that its own outcome
// holds, so an end between the shortest and the longest counts too.
static int first_ends(int s, uint32_t *list, int room) {
  store_sess_t *x = &st.s[s];
  int j, count = 0;
  for (j = 0; j < st.count; j++) {
    runs_t *r = &st.br[j].runs[s];
    int n = passed_runs(s, r);
    if (n == r->count || seq_gt(r->start[n], x->nxt)) continue;
    count = end_add(list, count, room, r->end[n]);
  }
  return count;
}

// A delivered segment that moves RCV.NXT to or past the end of the first
// run leaves that run held until its discard
static void pass_mark(int s, uint64_t verdict) {
  int j, i, passed = 0;
  for (j = 0; j < st.count; j++) {
    branch_t *b = &st.br[j];
    runs_t *r = &b->runs[s];
    int n = passed_runs(s, r);
    if (!n) continue;
    passed = 1;
    if (!r->discard_lo) r->discard_lo = verdict + RX_DISCARD_IDLE;
    for (i = 0; i < st.blocks; i++) {
      blk_t *k = &b->blk[i];
      if (!k->used || k->session != s || k->frame >= 0 || window_in(s, r, n, k->window)) continue;
      if (window_in(s, r, 0, k->window)) discard_wait(k, r->discard_lo);
    }
  }
  if (passed && !st.s[s].pass_at) {
    st.s[s].pass_at = verdict;
    st.s[s].ahead = ready_on_port(s);
  }
}

// A merge in cycle M of a session whose discard is due. The discard may have
// come first only by M - 7, since the next merge of the port follows a
// discard by at least 7 cycles. Where that changes the outcome, the
// outcome is split, and the other keeps the passed runs until M or later.
static void discard_or_merge(int s, int slot, uint64_t merge_at, uint32_t a, uint32_t e) {
  int n = st.count, j;
  for (j = 0; j < n; j++) {
    static branch_t trial;
    branch_t *b = &st.br[j], *c;
    runs_t *r = &b->runs[s];
    int keep, gone;
    if (!r->discard_lo || b->failed[slot] || b->refused[slot] ||
        merge_at < r->discard_lo + RX_DISCARD_IDLE)
      continue;
    trial = *b;
    keep = merge(&trial, s, a, e);
    trial = *b;
    discard_apply(&trial, s, 0, merge_at - RX_DISCARD_IDLE);
    gone = merge(&trial, s, a, e);
    if (keep == gone) continue;
    c = br_add(b);
    b = &st.br[j];
    discard_apply(c, s, 0, merge_at - RX_DISCARD_IDLE);
    b->runs[s].discard_lo = merge_at;
    st.ambiguous++;
  }
}

// Verdict of a frame in cycle t + 3, merged in t + 6. Returns the outcome
// when every allowed outcome agrees, otherwise GYM_RX_EITHER.
int gym_rx_verdict(uint64_t id, int s, uint64_t verdict, uint32_t off, uint32_t len,
                   int delivered, int mac_fault, int csum_bad) {
  int slot = frame_slot(id), j, i, out = -1, o;
  uint32_t end = off + len, window, from;
  store_sess_t *x = &st.s[s];

  model_time(verdict - 1);
  if (st.busy[x->port] < verdict) st.busy[x->port] = verdict;
  // every take of the frame comes by the cycle after its verdict
  takes_run(verdict + 1);
  if (!mac_fault && csum_bad) x->csum_err++;
  if (!x->open || len == 0) return GYM_RX_NONE;
  for (j = 0; j < st.count; j++) releases_due(&st.br[j], verdict);
  if (slot < 0) {
    if (mac_fault || csum_bad) return GYM_RX_KILLED;
    window = 0xFFFFu << x->wscale;
    if (delivered) {
      if (x->behind_at && seq_gt(end, x->nxt_least)) x->nxt_least = end;
      nxt_move(s, end, verdict);
      if (x->behind_at && !seq_gt(x->nxt, x->nxt_least)) x->behind_at = 0;
      pass_mark(s, verdict);
      ready_note(s, verdict + 1);
      br_merge();
      return GYM_RX_DELIVERED;
    }
    if (!seq_gt(end, x->nxt)) o = GYM_RX_DROP_DUPLICATE;
    else if (off - x->nxt >= window) o = GYM_RX_DROP_WINDOW;
    else o = GYM_RX_DROP_ROOM;
    for (j = 0; j < st.count; j++) st.br[j].drops[s]++;
    return o;
  }

  // A run can start before the model's start of it, so the first run
  // before this merge stays a possible end
  {
    uint32_t ends[RX_MERGE_ENDS];
    int count = first_ends(s, ends, RX_MERGE_ENDS);
    if (count) {
      x->merge_head = (x->merge_head + 1) % RX_HIST;
      x->merge_at[x->merge_head] = verdict;
      memcpy(x->merge_end[x->merge_head], ends, sizeof(uint32_t) * (size_t)count);
      x->merge_ends[x->merge_head] = count;
    }
  }
  from = seq_gt(off, x->nxt) ? off : x->nxt;
  if (!mac_fault && !csum_bad) discard_or_merge(s, slot, verdict + 3, from, end);
  for (j = 0; j < st.count; j++) {
    branch_t *b = &st.br[j];
    if (mac_fault || csum_bad) o = GYM_RX_KILLED;
    else if (b->refused[slot]) o = GYM_RX_DROP_ROOM;
    else if (b->failed[slot]) o = GYM_RX_DROP_NO_BLOCK;
    else o = merge(b, s, from, end);
    if (o == GYM_RX_STORED) b->stored[s]++;
    else if (o != GYM_RX_KILLED) b->drops[s]++;
    for (i = 0; i < st.blocks; i++) {
      blk_t *k = &b->blk[i];
      if (k->used && k->frame == slot) k->frame = -1;
      if (k->used && k->hold == slot + 1) {
        k->hold = 0;
        k->free_hi = verdict + 3 + (uint64_t)st.sessions + RX_FREE_SLACK;
      }
    }
    b->failed[slot] = 0;
    b->refused[slot] = 0;
    memset(&b->held[slot], 0, sizeof(runs_t));
    release_request(b, s, verdict + 3);
    if (out < 0) out = o;
    else if (out != o) out = GYM_RX_EITHER;
  }
  st.f[slot].used = 0;
  ready_note(s, verdict + 4);
  br_merge();
  return out;
}

// ---- Drain ----------------------------------------------------------------------------

// A drained segment begins. It starts a run unless a run of the session is
// under way, which then goes on from the end of the segment before.
void gym_rx_drain_start(int s, uint64_t cycle) {
  static int trace = -1;
  store_sess_t *x = &st.s[s];
  int k, i;
  model_time(cycle - 1);
  if (x->run_open) return;
  // the discard of a passed first run comes before the next run of its session
  discard_by(s, cycle);
  x->drain_head = (x->drain_head + 1) % RX_HIST;
  x->drain_from[x->drain_head] = cycle;
  // the run starts 4 cycles after readiness at the earliest
  x->drain_early[x->drain_head] =
      x->ready_from && x->ready_from + 5 < cycle ? x->ready_from + 5 : cycle;
  x->ready_from = 0;
  x->drain_to[x->drain_head] = RX_NEVER;
  x->run_open = 1;
  x->run_start = x->nxt;
  x->run_at = x->nxt;
  x->run_ends = first_ends(s, x->run_end, RX_RUN_ENDS);
  // the run may have started before merges that the model applied first
  for (k = 0; k < RX_HIST; k++) {
    if (!x->merge_at[k] || x->merge_at[k] > cycle || x->merge_at[k] + RX_RUN_EARLY < cycle)
      continue;
    for (i = 0; i < x->merge_ends[k]; i++)
      if (seq_gt(x->merge_end[k][i], x->nxt))
        x->run_ends = end_add(x->run_end, x->run_ends, RX_RUN_ENDS, x->merge_end[k][i]);
  }
  // GY_RX_TRACE in the environment lists the ends each run may stop at
  if (trace < 0) trace = getenv("GY_RX_TRACE") != NULL;
  if (trace) {
    printf("RXRUN session %d from %u ends", s, x->nxt);
    for (k = 0; k < x->run_ends; k++) printf(" %u", x->run_end[k]);
    printf(" first runs");
    for (k = 0; k < st.count && k < 4; k++)
      printf(" %u-%u/%d", st.br[k].runs[s].start[0], st.br[k].runs[s].end[0],
             st.br[k].runs[s].count);
    printf("\n");
  }
}

// A segment that ends at an end the first run may have had at the start,
// or beyond all of them, ends the run
static int run_ends_at(int s, uint32_t e) {
  store_sess_t *x = &st.s[s];
  int k, beyond = 1;
  for (k = 0; k < x->run_ends; k++) {
    if (x->run_end[k] == e) return 1;
    if (seq_gt(x->run_end[k], e)) beyond = 0;
  }
  return beyond;
}

// The end of a run of bytes [a, b) whose last transfer is on dec_tdata in
// cycle d. Only outcomes that held those bytes as the head of the first run
// stay.
static int run_end(int s, uint32_t a, uint32_t e, uint64_t d, char *err) {
  store_sess_t *x = &st.s[s];
  int j, kept = 0, fault = 0;
  for (j = 0; j < st.count; j++) releases_due(&st.br[j], d);
  if (a != x->nxt)
    fault = ERR("session %d: drained run starts at stream offset %u, RCV.NXT %u", s, a, x->nxt);
  else if (e - a > RX_RUN_MAX)
    fault = ERR("session %d: drained run of %u bytes", s, e - a);
  for (j = 0; j < st.count; j++) {
    runs_t *r = &st.br[j].runs[s];
    if (r->count && !seq_gt(r->start[0], a) && !seq_gt(e, r->end[0])) kept++;
  }
  if (!kept && !fault)
    fault = ERR("session %d: drained run of stream offsets %u to %u, which no allowed outcome "
                "of the store holds (first run %u to %u of %d)", s, a, e,
                st.br[0].runs[s].count ? st.br[0].runs[s].start[0] : 0,
                st.br[0].runs[s].count ? st.br[0].runs[s].end[0] : 0, st.br[0].runs[s].count);
  // outcomes that did not hold the run are gone, unless none did
  for (j = st.count - 1; j >= 0 && kept; j--) {
    runs_t *r = &st.br[j].runs[s];
    if (!r->count || seq_gt(r->start[0], a) || seq_gt(e, r->end[0])) br_remove(j);
  }
  nxt_move(s, e, d);
  x->drained += e - a;
  for (j = 0; j < st.count; j++) {
    branch_t *b = &st.br[j];
    trim_below(&b->runs[s], e);
    release_request(b, s, d - 1);
  }
  ready_note(s, d);
  br_merge();
  return fault;
}

// End of the transfer that brings a run from an offset to 1,460 bytes
static uint32_t run_cut(int s, uint32_t from) {
  return ((st.s[s].base + from + RX_RUN_CUT - 1) | 7u) + 1u - st.s[s].base;
}

// The latest and earliest end in [lo, hi] that the run may have: an end the
// first run may have had at the start, or the end of the transfer that
// brings the run to 1,460 bytes where that comes first. While RCV.NXT may
// be behind, the run may have started at the lowest RCV.NXT and its cut
// from there counts too.
static int run_end_within(int s, uint32_t lo, uint32_t hi, uint32_t *e, uint32_t *least) {
  store_sess_t *x = &st.s[s];
  uint32_t cut = run_cut(s, x->run_start), ends[RX_RUN_ENDS + 1];
  int k, n = 0, found = 0;
  for (k = 0; k < x->run_ends; k++) ends[n++] = seq_gt(x->run_end[k], cut) ? cut : x->run_end[k];
  if (x->behind_at) ends[n++] = run_cut(s, x->nxt_least);
  for (k = 0; k < n; k++) {
    if (seq_gt(lo, ends[k]) || seq_gt(ends[k], hi)) continue;
    if (!found || seq_gt(ends[k], *e)) *e = ends[k];
    if (!found || seq_gt(*least, ends[k])) *least = ends[k];
    found = 1;
  }
  return found;
}

// A drained segment that starts at an offset in [a_lo, a_hi] and ends at one
// in [e_lo, e_hi], its last transfer on dec_tdata in cycle d. The ranges are
// wider than one offset only among replayed duplicates, where no lane is
// kept. The run ends with the last byte of the first run as it stood at the
// start, at 1,460 bytes or more, or at a kill, whose run end is cancelled.
// Where the range holds more than one end the latest is taken, so RCV.NXT
// is never behind the engine's, and a run that went on is seen as a second
// run from there. The engine's RCV.NXT may then be lower, down to the
// earliest end or the run's start, until the next run end, and its session
// may be ready or draining meanwhile.
int gym_rx_drain_range(int s, uint32_t a_lo, uint32_t a_hi, uint32_t e_lo, uint32_t e_hi,
                       uint64_t d, int killed, char *err) {
  store_sess_t *x = &st.s[s];
  uint32_t e = 0, least = 0, from;
  int fault = 0;
  model_time(d - 2);
  if (!x->run_open) gym_rx_drain_start(s, d > 7 ? d - 7 : 0);
  if (killed) {
    x->ready_from = 0;
    x->run_open = 0;
    x->drain_to[x->drain_head] = d - 1;
    return 0;
  }
  from = x->behind_at && seq_gt(x->run_at, x->nxt_least) ? x->nxt_least : x->run_at;
  if (seq_gt(a_lo, x->run_at) || seq_gt(from, a_hi)) {
    if (a_lo == a_hi)
      fault = ERR("session %d: drained segment starts at stream offset %u, the run before it "
                  "ended at %u", s, a_lo, x->run_at);
    else
      fault = ERR("session %d: drained segment starts at a stream offset from %u to %u, the "
                  "run before it ended at %u", s, a_lo, a_hi, x->run_at);
  }
  if (seq_gt(x->run_at, e_lo)) e_lo = x->run_at;
  if (seq_gt(e_lo, e_hi)) e_hi = e_lo;
  if (!run_end_within(s, e_lo, e_hi, &e, &least)) {
    if (e_lo - x->run_start < RX_RUN_CUT && !run_ends_at(s, e_lo)) {
      x->run_at = e_lo;
      return fault;
    }
    e = least = e_lo;
  }
  if (seq_gt(e, e_lo) && e_lo - x->run_start < RX_RUN_CUT)
    least = x->behind_at && seq_gt(x->run_start, x->nxt_least) ? x->nxt_least : x->run_start;
  x->run_at = e;
  x->run_open = 0;
  x->drain_to[x->drain_head] = d - 1;
  if (!seq_gt(x->run_at, x->run_start)) return fault;
  if (run_end(s, x->run_start, x->run_at, d, err)) fault = 1;
  x->behind_at = 0;
  if (seq_gt(e, least)) {
    x->behind_at = d;
    x->nxt_least = least;
  }
  return fault;
}

// A drained segment of bytes [a, e)
int gym_rx_drain_end(int s, uint32_t a, uint32_t e, uint64_t d, int killed, char *err) {
  return gym_rx_drain_range(s, a, a, e, e, d, killed, err);
}

// ---- Acceptance RCV.NXT ---------------------------------------------------------------

// RST and FIN acceptance read RCV.NXT in real time: a delivered segment
// moves it at its verdict and a drained run at its last transfer, which the
// store model checks against the runs it allows.
void gym_rx_accept_seg(int s, uint32_t off, uint32_t len) {
  accept_t *x = &st.acc[s];
  if (x->open && !seq_gt(off, x->nxt) && seq_gt(off + len, x->nxt)) x->nxt = off + len;
}

void gym_rx_accept_drained(int s, uint32_t end) {
  accept_t *x = &st.acc[s];
  if (x->open && seq_gt(end, x->nxt)) x->nxt = end;
}

// A FIN that ends at RCV.NXT moves it one past the venue's last data byte
void gym_rx_fin(int s, uint32_t end_seq) {
  accept_t *x = &st.acc[s];
  if (x->open && end_seq == x->base + x->nxt) x->fin = 1;
}

uint32_t gym_rx_seq_nxt(int s) { return st.acc[s].base + st.acc[s].nxt + (uint32_t)st.acc[s].fin; }
int gym_rx_is_open(int s) { return st.acc[s].open; }
int gym_rx_wscale(int s) { return st.acc[s].wscale; }

// ---- One segment at a time ------------------------------------------------------------

// A segment on an idle port, long after the one before: the header sees the
// last drain finished, and a ready session drains at once.
int gym_rx_segment(int s, uint32_t off, uint32_t len, int mac_fault, int csum_bad) {
  char err[GYM_ERR_LEN];
  store_sess_t *x = &st.s[s];
  uint64_t id = ++st.clock;
  int delivered, out, j;
  st.clock += 10000;
  delivered = x->open && !csum_bad && len && !seq_gt(off, x->nxt) && seq_gt(off + len, x->nxt);
  if (!st.acc[s].open) gym_rx_accept_open(s, x->base, x->wscale);
  gym_rx_begin(s, id, st.clock, st.clock + 8, off, len, delivered, 0, err);
  gym_rx_bytes(id, st.clock + 8, off, off + len);
  out = gym_rx_verdict(id, s, st.clock + 200, off, len, delivered, mac_fault, csum_bad);
  if (!mac_fault && !csum_bad) gym_rx_accept_seg(s, off, len);
  st.clock += 400;
  model_time(st.clock);
  discard_by(s, st.clock);
  for (j = 0; j < 8; j++) {
    runs_t *r = &st.br[0].runs[s];
    uint32_t e, cut;
    if (!r->count || seq_gt(r->start[0], x->nxt)) break;
    // the run ends with the transfer that holds its 1,460th byte
    cut = ((x->base + x->nxt + RX_RUN_CUT - 1) | 7u) + 1u - x->base;
    e = seq_gt(r->end[0], cut) ? cut : r->end[0];
    gym_rx_drain_start(s, st.clock);
    st.clock += 200;
    gym_rx_drain_end(s, x->nxt, e, st.clock, 0, err);
    gym_rx_accept_drained(s, e);
    st.clock += 400;
  }
  model_time(st.clock);
  for (j = 0; j < st.count; j++) releases_due(&st.br[j], st.clock);
  return out;
}

// ---- Queries --------------------------------------------------------------------------

// Counters are the lowest over the allowed outcomes
uint32_t gym_rx_drops(int s) {
  uint32_t v = st.br[0].drops[s];
  int j;
  for (j = 1; j < st.count; j++)
    if (st.br[j].drops[s] < v) v = st.br[j].drops[s];
  return v;
}

uint32_t gym_rx_stored(int s) {
  uint32_t v = st.br[0].stored[s];
  int j;
  for (j = 1; j < st.count; j++)
    if (st.br[j].stored[s] < v) v = st.br[j].stored[s];
  return v;
}

uint32_t gym_rx_csum_errors(int s) { return st.s[s].csum_err; }

// Bytes drained so far and bytes of a first run that is ready now
uint32_t gym_rx_drain_due(int s) {
  runs_t *r = &st.br[0].runs[s];
  uint32_t due = st.s[s].drained;
  int n = passed_runs(s, r);
  if (n < r->count && !seq_gt(r->start[n], st.s[s].nxt)) due += r->end[n] - st.s[s].nxt;
  return due;
}

// Held bytes and runs are the most over the allowed outcomes
uint32_t gym_rx_held(int s) {
  uint32_t most = 0, h;
  int j, i;
  for (j = 0; j < st.count; j++) {
    runs_t *r = &st.br[j].runs[s];
    for (h = 0, i = 0; i < r->count; i++)
      if (seq_gt(r->end[i], st.s[s].nxt))
        h += r->end[i] - (seq_gt(r->start[i], st.s[s].nxt) ? r->start[i] : st.s[s].nxt);
    if (h > most) most = h;
  }
  return most;
}

int gym_rx_runs(int s) {
  int most = 0, j;
  for (j = 0; j < st.count; j++)
    if (st.br[j].runs[s].count > most) most = st.br[j].runs[s].count;
  return most;
}

int gym_rx_blocks_used(void) {
  int most = 0, j, i, n;
  for (j = 0; j < st.count; j++) {
    for (n = 0, i = 0; i < st.blocks; i++) n += st.br[j].blk[i].used;
    if (n > most) most = n;
  }
  return most;
}

uint32_t gym_rx_nxt(int s) { return st.s[s].nxt; }

// Releases certain by a cycle, so that the block count of an idle store is
// current
void gym_rx_advance(uint64_t cycle) {
  int j;
  model_time(cycle);
  for (j = 0; j < st.count; j++) releases_due(&st.br[j], cycle);
  br_merge();
}
int gym_rx_outcomes(void) { return st.count; }
int gym_rx_outcomes_peak(void) { return st.peak; }
int gym_rx_splits(void) { return st.ambiguous; }
int gym_rx_overflow(void) { return st.overflow; }

// Window field of the engine's ACKs. Held bytes take no room in the window
// (Interface Specification, section 4.6).
uint32_t gym_rx_window(int s) {
  (void)s;
  return 0xFFFFu;
}
