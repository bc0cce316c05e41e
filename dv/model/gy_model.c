// =============================================================================
// gy_model.c : Transaction-level reference model of the engine
// =============================================================================

#include "gy_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ERR(...) (snprintf(err, GYM_ERR_LEN, __VA_ARGS__), 1)

static int seq_lt(uint32_t a, uint32_t b) { return (int32_t)(a - b) < 0; }
static int seq_gt(uint32_t a, uint32_t b) { return (int32_t)(a - b) > 0; }
static int tx_arm_session(int si, uint64_t cycle, int *maybe);

static uint32_t get32(const uint8_t *p) {
  return ((uint32_t)p[0] << 24) | ((uint32_t)p[1] << 16) | ((uint32_t)p[2] << 8) | p[3];
}

static uint64_t get64(const uint8_t *p) { return ((uint64_t)get32(p) << 32) | get32(p + 4); }

static void put_be(uint8_t *p, uint64_t v, int n) {
  int i;
  for (i = n - 1; i >= 0; i--) {
    p[i] = (uint8_t)v;
    v >>= 8;
  }
}

// ---- State --------------------------------------------------------------------------

enum { OT_FREE = 0, OT_RESERVED, OT_LIVE };
enum { KIND_NEW = 0, KIND_CANCEL, KIND_REPLACE };

typedef struct {
  int      state;
  int      session;
  int      kind;
  uint64_t clid;
  uint64_t orig;
  uint32_t leaves;
  uint32_t vseq;
} ot_entry_t;

typedef struct {
  int      session;
  int      kind;
  uint64_t clid;
  uint32_t leaves;
  uint32_t fill_qty;
  uint64_t fill_price;
  int      fields;   // leaves and fill fields are compared
} evt_t;

typedef struct {
  uint8_t  msg[GYM_MSG_MAX];
  int      len;
} rec_t;

typedef struct {
  int      configured;
  int      port;
  int      vlan;
  uint32_t iss;
  int      throttle_n;
  uint32_t throttle_w;
  uint64_t thr_cycle[64];
  uint64_t thr_clid[64];
  int      thr_count;

  int      live;
  uint32_t out_vseq;
  uint32_t in_vseq;
  int      undecided;
  int      und_kind;
  int      und_tpl;
  uint64_t und_clid;
  uint64_t und_fcs;
  uint64_t und_orig;

  uint64_t pred_cycle;
  uint64_t pred_clid;
  gym_arm_pred_t pred;
  int      pred_valid;

  uint8_t *stream;
  uint32_t stream_len;
  uint32_t stream_cap;
  uint32_t committed;
  uint32_t pending;
  uint32_t end_max;     // the deframer may have passed duplicates up to here
  gym_df_t df_commit;
  gym_df_t df_spec;
  rec_t   *recs;
  int      rec_count;
  int      rec_cap;
  int      frame_err;

  uint32_t snd_una;
  uint32_t snd_nxt_max;
  uint32_t right_edge;
  uint32_t cur_right;
  int      tcp_open;
  uint32_t cwnd_floor;

  int      rc_armed;
  uint32_t rc_iss;
  uint32_t rc_first;
  uint32_t rc_max;
  uint32_t rc_last_wait;

  rec_t   *seq_log;
  int      seq_log_count;
  int      seq_log_cap;

  uint32_t cuts_seen;
  uint32_t dups_dropped;
} sess_t;

typedef struct {
  int      open;
  int      session;
  int      drained;
  int      err_flag_seen;
  int      err_model;
  uint32_t bytes;
  int      bad;
  char     bad_text[200];
  int64_t  next_off;
  int      cut;
  int      dups;
  uint32_t start_lo;
  uint32_t start_hi;
} seg_t;

static struct {
  int        small;
  int        sessions;
  int        ports;
  int        orders;
  uint8_t    tpl[GYM_TEMPLATES][256];
  int        tpl_len[GYM_TEMPLATES];
  sess_t     s[GYM_SESSIONS];
  seg_t      seg[GYM_PORTS];
  ot_entry_t *ot;
  int        ot_cap;
  evt_t     *evt;
  int        evt_count;
  int        evt_cap;
  int        evt_reordered;
  int        port_wait[GYM_PORTS];
  uint32_t   off_ns[GYM_PORTS][2];
  uint32_t   off_frac[GYM_PORTS][2];
  uint32_t   tick_step;
} m;

// ---- Timestamps ---------------------------------------------------------------------

void gym_ts_add(const gym_ts_t *a, uint32_t ns, uint32_t frac, gym_ts_t *out) {
  uint64_t f = (uint64_t)a->frac + frac;
  uint64_t n = (uint64_t)a->ns + ns + (f >> 16);
  out->frac = (uint32_t)(f & 0xFFFF);
  out->sec = a->sec;
  while (n >= 1000000000ull) {
    n -= 1000000000ull;
    out->sec++;
  }
  out->ns = (uint32_t)n;
  out->sec &= 0xFFFFFFFFFFFFull;
}

// Lane table of the specification, timestamps section
void gym_ts_frame(const gym_ts_t *at_start, int lane4, int port, int tx, gym_ts_t *out) {
  gym_ts_t t;
  gym_ts_add(at_start, lane4 ? 1 : 0, lane4 ? 18350 : 0, &t);
  gym_ts_add(&t, m.off_ns[port][tx], m.off_frac[port][tx], out);
}

int gym_ts_equal(const gym_ts_t *a, const gym_ts_t *b) {
  return a->sec == b->sec && a->ns == b->ns && a->frac == b->frac;
}

// ---- Venue messages -----------------------------------------------------------------

int gym_msg_total_len(uint8_t type, int inbound) {
  if (inbound) {
    switch (type) {
      case GYM_MSG_LOGIN_ACCEPT: return 11;
      case GYM_MSG_LOGIN_REJECT: return 4;
      case GYM_MSG_LOGOUT:       return 3;
      case GYM_MSG_HEARTBEAT:    return 3;
      case GYM_MSG_ACK:          return 16;
      case GYM_MSG_FILL:         return 35;
      case GYM_MSG_REJECT:       return 12;
      case GYM_MSG_CANCEL_ACK:   return 19;
      case GYM_MSG_BULLETIN:     return 512;
      default:                   return -1;
    }
  }
  switch (type) {
    case GYM_MSG_LOGIN:     return 15;
    case GYM_MSG_LOGOUT:    return 3;
    case GYM_MSG_HEARTBEAT: return 3;
    case GYM_MSG_NEW_ORDER: return 41;
    case GYM_MSG_CANCEL:    return 19;
    case GYM_MSG_REPLACE:   return 31;
    default:                return -1;
  }
}

int gym_msg_sequenced(uint8_t type) {
  switch (type) {
    case GYM_MSG_NEW_ORDER:
    case GYM_MSG_CANCEL:
    case GYM_MSG_REPLACE:
    case GYM_MSG_ACK:
    case GYM_MSG_FILL:
    case GYM_MSG_REJECT:
    case GYM_MSG_CANCEL_ACK:
    case GYM_MSG_BULLETIN:   return 1;
    default:                 return 0;
  }
}

// The engine overwrites the IDs and late fields at the offsets of the
// template's type and keeps every other template byte.
int gym_order_msg(int tpl, uint64_t clid, uint64_t orig, uint64_t price, uint32_t qty,
                  uint8_t *out) {
  int len = m.tpl_len[tpl];
  uint8_t type;
  memcpy(out, m.tpl[tpl], len);
  if (len < 3) return len;
  type = out[2];
  if (len >= 11) put_be(out + 3, clid, 8);
  if (type == GYM_MSG_NEW_ORDER && len >= 41) {
    put_be(out + 29, price, 8);
    put_be(out + 37, qty, 4);
  } else if (type == GYM_MSG_CANCEL && len >= 19) {
    put_be(out + 11, orig, 8);
  } else if (type == GYM_MSG_REPLACE && len >= 31) {
    put_be(out + 11, orig, 8);
    put_be(out + 19, price, 8);
    put_be(out + 27, qty, 4);
  }
  return len;
}

// ---- Deframer -----------------------------------------------------------------------

int gym_df_byte(gym_df_t *d, uint8_t byte, uint8_t *end_type) {
  int flags = 0;
  int total;

  if (d->err) return 0;
  if (d->hdr == 0) {
    flags |= GYM_DF_START;
    d->msg_len = 0;
    d->len = (uint16_t)(byte << 8);
    d->hdr = 1;
  } else if (d->hdr == 1) {
    d->len |= byte;
    d->hdr = 2;
  } else if (d->hdr == 2) {
    d->type = byte;
    d->hdr = 3;
    total = gym_msg_total_len(byte, 1);
    if (total < 0 || total != d->len + 2) {
      d->err = 1;
      d->msg[d->msg_len++] = byte;
      return flags | GYM_DF_ERR;
    }
    d->remaining = (uint32_t)d->len - 1;
  } else {
    d->remaining--;
  }
  if (d->msg_len < GYM_MSG_MAX) d->msg[d->msg_len++] = byte;
  if (d->hdr == 3 && d->remaining == 0) {
    flags |= GYM_DF_END;
    *end_type = d->type;
    d->hdr = 0;
  }
  return flags;
}

// ---- Order table --------------------------------------------------------------------

// Client order IDs are unique over the table, but a venue record and the
// original of a cancel or replace match only an order of their own session.
// A session of -1 matches any session.
static ot_entry_t *ot_find(uint64_t clid, int live_only, int session) {
  int i;
  for (i = 0; i < m.ot_cap; i++) {
    if (m.ot[i].state == OT_FREE || m.ot[i].clid != clid) continue;
    if (live_only && m.ot[i].state != OT_LIVE) continue;
    if (session >= 0 && m.ot[i].session != session) continue;
    return &m.ot[i];
  }
  return NULL;
}

static ot_entry_t *ot_alloc(void) {
  int i;
  for (i = 0; i < m.ot_cap; i++)
    if (m.ot[i].state == OT_FREE) return &m.ot[i];
  return NULL;
}

static int ot_used(void) {
  int i, n = 0;
  for (i = 0; i < m.ot_cap; i++) n += m.ot[i].state != OT_FREE;
  return n;
}

static void evt_push(int s, int kind, uint64_t clid, uint32_t leaves, uint32_t fill_qty,
                     uint64_t fill_price, int fields) {
  evt_t *e;
  if (m.evt_count == m.evt_cap) {
    m.evt_cap = m.evt_cap ? m.evt_cap * 2 : 256;
    m.evt = realloc(m.evt, sizeof(evt_t) * m.evt_cap);
  }
  e = &m.evt[m.evt_count++];
  e->session = s;
  e->kind = kind;
  e->clid = clid;
  e->leaves = leaves;
  e->fill_qty = fill_qty;
  e->fill_price = fill_price;
  e->fields = fields;
}

static void ot_record(int s, const uint8_t *msg, int len) {
  uint8_t type = msg[2];
  uint64_t clid;
  uint32_t leaves, qty;
  uint64_t price;
  ot_entry_t *e, *o;
  int i;

  if (gym_msg_sequenced(type)) {
    sess_t *ss = &m.s[s];
    ss->in_vseq++;
    if (ss->seq_log_count == ss->seq_log_cap) {
      ss->seq_log_cap = ss->seq_log_cap ? ss->seq_log_cap * 2 : 64;
      ss->seq_log = realloc(ss->seq_log, sizeof(rec_t) * ss->seq_log_cap);
    }
    memcpy(ss->seq_log[ss->seq_log_count].msg, msg, len);
    ss->seq_log[ss->seq_log_count].len = len;
    ss->seq_log_count++;
  }
  if (type == GYM_MSG_LOGIN_ACCEPT && len >= 11) {
    uint32_t next = get32(msg + 3);
    for (i = 0; i < m.ot_cap; i++) {
      e = &m.ot[i];
      if (e->state != OT_LIVE || e->session != s) continue;
      if (!seq_lt(e->vseq, next)) {
        evt_push(s, GYM_OEVT_LOST, e->clid, 0, 0, 0, 0);
        e->state = OT_FREE;
      }
    }
    m.s[s].out_vseq = next;
    return;
  }
  if (len < 11) return;
  clid = get64(msg + 3);
  e = ot_find(clid, 1, s);
  switch (type) {
    case GYM_MSG_ACK:
      leaves = get32(msg + 11);
      if (!e) {
        evt_push(s, GYM_OEVT_UNKNOWN_ID, clid, 0, 0, 0, 0);
        break;
      }
      evt_push(s, GYM_OEVT_ACK, clid, leaves, 0, 0, 1);
      e->leaves = leaves;
      if (e->kind == KIND_REPLACE) {
        o = ot_find(e->orig, 1, s);
        if (o) {
          evt_push(s, GYM_OEVT_REPLACED, o->clid, 0, 0, 0, 0);
          o->state = OT_FREE;
        }
      }
      break;
    case GYM_MSG_FILL:
      qty = get32(msg + 11);
      price = get64(msg + 15);
      leaves = get32(msg + 23);
      if (!e) {
        evt_push(s, GYM_OEVT_UNKNOWN_ID, clid, 0, 0, 0, 0);
        break;
      }
      // A fill larger than the leaves held is an overfill. The specification
      // does not say which fields the overfill event carries.
      if (qty > e->leaves) {
        evt_push(s, GYM_OEVT_OVERFILL, clid, 0, 0, 0, 0);
      } else {
        evt_push(s, GYM_OEVT_FILL, clid, leaves, qty, price, 1);
      }
      e->leaves = leaves;
      if (leaves == 0) e->state = OT_FREE;
      break;
    case GYM_MSG_REJECT:
      if (!e) {
        evt_push(s, GYM_OEVT_UNKNOWN_ID, clid, 0, 0, 0, 0);
        break;
      }
      evt_push(s, GYM_OEVT_REJECT, clid, 0, 0, 0, 0);
      if (msg[11] < 0x80) e->state = OT_FREE;
      break;
    case GYM_MSG_CANCEL_ACK:
      leaves = get32(msg + 11);
      if (!e) {
        evt_push(s, GYM_OEVT_UNKNOWN_ID, clid, 0, 0, 0, 0);
        break;
      }
      evt_push(s, GYM_OEVT_CANCEL_ACK, clid, leaves, 0, 0, 1);
      e->state = OT_FREE;
      break;
    default:
      break;
  }
}

int gym_ord_evt(int s, int kind, uint64_t clid, uint32_t leaves, uint32_t fill_qty,
                uint64_t fill_price, char *err) {
  int i, j, first;
  evt_t *e;

  // Each table bank reports on its own port, so events of different client
  // order IDs may come in any order. Those of one ID keep the model's order
  // within one receiving port. The two ports' records of one ID reach its
  // bank through separate queues, so their events may come in either order.
  first = -1;
  for (i = 0; i < m.evt_count; i++) {
    if (m.evt[i].clid != clid) continue;
    if (first < 0) first = i;
    if (m.evt[i].session == s) break;
  }
  if (first < 0)
    return ERR("unexpected order event session %d kind %d clid %llu", s, kind,
               (unsigned long long)clid);
  if (i == m.evt_count)
    return ERR("order event session %d kind %d clid %llu, model expects session %d kind %d",
               s, kind, (unsigned long long)clid, m.evt[first].session, m.evt[first].kind);
  for (j = first; j < i; j++)
    if (m.evt[j].clid == clid && m.s[m.evt[j].session].port == m.s[s].port)
      return ERR("order event session %d kind %d clid %llu, model expects session %d kind %d "
                 "first on the same port", s, kind, (unsigned long long)clid,
                 m.evt[j].session, m.evt[j].kind);
  e = &m.evt[i];

  if (e->kind != kind)
    return ERR("order event session %d kind %d clid %llu, model expects session %d kind %d",
               s, kind, (unsigned long long)clid, e->session, e->kind);

  if (e->fields && (e->leaves != leaves || (kind == GYM_OEVT_FILL &&
                    (e->fill_qty != fill_qty || e->fill_price != fill_price)))) {
    (void)ERR("order event session %d kind %d clid %llu: leaves %u fill %u@%llu, model "
        "leaves %u fill %u@%llu", s, kind, (unsigned long long)clid, leaves, fill_qty,
        (unsigned long long)fill_price, e->leaves, e->fill_qty,
        (unsigned long long)e->fill_price);
    memmove(e, e + 1, sizeof(evt_t) * (m.evt_count - i - 1));
    m.evt_count--;
    return 1;
  }

  if (i != 0) m.evt_reordered++;
  memmove(e, e + 1, sizeof(evt_t) * (m.evt_count - i - 1));
  m.evt_count--;
  return 0;
}

int gym_evt_pending(void) { return m.evt_count; }

int gym_evt_reordered(void) { return m.evt_reordered; }

int gym_evt_pending_kind(int s, int kind) {
  int i, n = 0;
  for (i = 0; i < m.evt_count; i++) n += m.evt[i].session == s && m.evt[i].kind == kind;
  return n;
}

void gym_evt_dump(char *out, int len) {
  int i, n = 0;
  out[0] = 0;
  for (i = 0; i < m.evt_count && n < len - 64; i++)
    n += snprintf(out + n, len - n, "[s%d k%d clid %llu] ", m.evt[i].session, m.evt[i].kind,
                  (unsigned long long)m.evt[i].clid);
}

// ---- Configuration --------------------------------------------------------------------

static void sess_clear_stream(sess_t *s) {
  s->stream_len = 0;
  s->committed = 0;
  s->pending = 0;
  s->end_max = 0;
  memset(&s->df_commit, 0, sizeof(gym_df_t));
  memset(&s->df_spec, 0, sizeof(gym_df_t));
  s->rec_count = 0;
  s->frame_err = 0;
}

void gym_init(int small) {
  int i;
  for (i = 0; i < GYM_SESSIONS; i++) {
    free(m.s[i].stream);
    free(m.s[i].recs);
    free(m.s[i].seq_log);
  }
  free(m.ot);
  free(m.evt);
  memset(&m, 0, sizeof(m));
  m.small = small;
  m.sessions = small ? 8 : 64;
  m.ports = small ? 1 : 2;
  m.orders = small ? 512 : 4096;
  m.ot_cap = m.orders;
  m.ot = calloc(m.ot_cap, sizeof(ot_entry_t));
  m.tick_step = GYM_TICK_STEP_RESET;
  gym_rx_init(m.small);
  for (i = 0; i < GYM_SESSIONS; i++) m.s[i].out_vseq = 1;
}

// Engine reset: sessions, streams, order table and offsets clear, templates
// are kept by the testbench and written again.
void gym_reset(void) {
  int i;
  for (i = 0; i < GYM_SESSIONS; i++) {
    sess_clear_stream(&m.s[i]);
    m.s[i].configured = 0;
    m.s[i].live = 0;
    m.s[i].undecided = 0;
    m.s[i].thr_count = 0;
    m.s[i].tcp_open = 0;
    m.s[i].in_vseq = 0;
    m.s[i].out_vseq = 1;
    m.s[i].seq_log_count = 0;
    m.s[i].rc_armed = 0;
    m.s[i].rc_first = 0;
    m.s[i].rc_max = 0;
    m.s[i].rc_last_wait = 0;
    m.s[i].cwnd_floor = 0;
  }
  memset(m.seg, 0, sizeof(m.seg));
  memset(m.ot, 0, sizeof(ot_entry_t) * m.ot_cap);
  m.evt_count = 0;
  m.evt_reordered = 0;
  memset(m.port_wait, 0, sizeof(m.port_wait));
  memset(m.off_ns, 0, sizeof(m.off_ns));
  memset(m.off_frac, 0, sizeof(m.off_frac));
  m.tick_step = GYM_TICK_STEP_RESET;
  gym_rx_init(m.small);
}

int gym_sessions(void) { return m.sessions; }
int gym_ports(void) { return m.ports; }
int gym_orders(void) { return m.orders; }

void gym_set_template(int tpl, const uint8_t *bytes, int len) {
  if (len > 256) len = 256;
  memcpy(m.tpl[tpl], bytes, len);
  m.tpl_len[tpl] = len;
}

void gym_set_session(int s, int port, int vlan, uint32_t iss, int throttle_n,
                     uint32_t throttle_w) {
  m.s[s].configured = 1;
  m.s[s].port = port;
  m.s[s].vlan = vlan;
  m.s[s].iss = iss;
  m.s[s].rc_iss = iss;
  m.s[s].throttle_n = throttle_n;
  m.s[s].throttle_w = throttle_w;
}

void gym_set_time_offset(int port, int tx, uint32_t ns, uint32_t frac) {
  m.off_ns[port][tx] = ns;
  m.off_frac[port][tx] = frac;
}

// Steps outside 1 to 3125 are ignored, as the register ignores them.
void gym_set_tick_step(uint32_t step) {
  if (step >= 1 && step <= GYM_TICK_PERIOD) m.tick_step = step;
}

// The outbound venue sequence is kept until the login accept loads it. The
// clear of the deframer state marks the next segment with cut when a
// message was open, and a mark not yet committed stays.
void gym_conn_open(int s) {
  sess_t *ss = &m.s[s];
  int cut = ss->df_commit.cut_due || (ss->df_commit.hdr != 0 && ss->df_commit.first_kept);
  sess_clear_stream(ss);
  ss->df_commit.cut_due = cut;
  ss->df_spec.cut_due = cut;
  ss->live = 0;
}

void gym_conn_close(int s) { m.s[s].live = 0; }

void gym_venue_append(int s, const uint8_t *bytes, int n) {
  sess_t *ss = &m.s[s];
  if (ss->stream_len + n > ss->stream_cap) {
    ss->stream_cap = (ss->stream_len + n) * 2 + 4096;
    ss->stream = realloc(ss->stream, ss->stream_cap);
  }
  memcpy(ss->stream + ss->stream_len, bytes, n);
  ss->stream_len += n;
}

void gym_set_live(int s, int live) { m.s[s].live = live; }

uint32_t gym_committed(int s) { return m.s[s].committed; }
uint32_t gym_venue_len(int s) { return m.s[s].stream_len; }
uint32_t gym_in_vseq(int s) { return m.s[s].in_vseq; }
uint32_t gym_out_vseq(int s) { return m.s[s].out_vseq; }
int gym_frame_err_seen(int s) { return m.s[s].frame_err; }
int gym_cut_due(int s) { return m.s[s].df_commit.cut_due; }
int gym_dup_left(int s) { return m.s[s].df_commit.dup_left; }
uint32_t gym_cuts_seen(int s) { return m.s[s].cuts_seen; }
uint32_t gym_dups_dropped(int s) { return m.s[s].dups_dropped; }

// ---- Replayed duplicates -------------------------------------------------------------

// One byte at stream offset off through the session's deframer. The venue
// appends whole messages, so a message's type is known at its first byte,
// and a sequenced message among the N - R after a LOGIN_ACCEPT with R < N is
// a duplicate in every byte. R > N is a framing error at the accept's last
// byte, which leaves the accept open, and so is the last byte of the fifth
// session message of the connection.
static int df_replay_byte(sess_t *ss, gym_df_t *d, uint32_t off, uint8_t *end_type) {
  int flags, total, length;
  uint8_t type;

  if (d->err) return 0;
  if (d->hdr == 0) {
    d->dup = 0;
    d->maybe = 0;
    d->maybe_drop = 0;
    if (d->dup_left > 0 && off + 2 < ss->stream_len) {
      type = ss->stream[off + 2];
      length = (ss->stream[off] << 8) | ss->stream[off + 1];
      total = gym_msg_total_len(type, 1);
      if (gym_msg_sequenced(type) && total == length + 2) {
        d->dup = 1;
        d->dup_left--;
      } else {
        d->maybe = 1;
      }
    }
    d->first_kept = !d->dup;
  }
  flags = gym_df_byte(d, ss->stream[off], end_type);
  if (d->dup) flags |= GYM_DF_DROP;
  if ((flags & GYM_DF_END) && *end_type == GYM_MSG_LOGIN_ACCEPT && !d->dup && d->msg_len >= 11) {
    uint32_t r = get32(d->msg + 7);
    uint32_t n = ss->in_vseq + 1;
    if (seq_gt(r, n)) {
      d->err = 1;
      d->hdr = 3;
      flags = (flags & ~GYM_DF_END) | GYM_DF_ERR;
    } else {
      d->dup_left = (int)(n - r);
    }
  }

  // fifth session message of the connection
  if ((flags & GYM_DF_END) && !d->dup &&
      (*end_type == GYM_MSG_LOGIN_ACCEPT || *end_type == GYM_MSG_LOGIN_REJECT ||
       *end_type == GYM_MSG_LOGOUT) && ++d->session_msgs >= 5) {
    d->err = 1;
    d->hdr = 3;
    flags = (flags & ~GYM_DF_END) | GYM_DF_ERR;
  }
  return flags;
}

// Whether the byte at off would be dropped, without moving the deframer
static int df_would_drop(sess_t *ss, uint32_t off) {
  gym_df_t probe = ss->df_spec;
  uint8_t type;
  if (probe.err) return 1;
  return (df_replay_byte(ss, &probe, off, &type) & (GYM_DF_DROP | GYM_DF_ERR)) != 0;
}

static void rec_push(sess_t *s, const gym_df_t *d);

// One byte at off that the deframer can have passed with its lane cleared:
// a replayed duplicate, or a session message among duplicates whose first
// byte ended a drained transfer (lane 7 of sequence space, align being the
// lane of offset 0). Advances d and returns the flags, or -1 when the byte
// must have been delivered.
static int df_skip_byte(sess_t *ss, gym_df_t *d, uint32_t off, int align, uint8_t *type) {
  gym_df_t probe = *d;
  int flags;
  if (probe.err || off >= ss->stream_len) return -1;
  flags = df_replay_byte(ss, &probe, off, type);
  if (flags & GYM_DF_ERR) return -1;
  if (probe.maybe && (flags & GYM_DF_START)) {
    if (((uint32_t)align + off) % 8 != 7) return -1;
    probe.maybe_drop = 1;
    probe.first_kept = 0;
  }
  if (probe.maybe && probe.maybe_drop) flags |= GYM_DF_DROP;
  if (!(flags & GYM_DF_DROP)) return -1;
  *d = probe;
  return flags;
}

// Passes one skipped byte through the deframer of an open segment. A
// duplicate's end is counted and a session message still makes its record.
static int df_skip(sess_t *ss, int align, int *dups) {
  uint8_t type;
  int flags = df_skip_byte(ss, &ss->df_spec, ss->committed + ss->pending, align, &type);
  if (flags < 0) return 0;
  if (flags & GYM_DF_END) {
    if (!ss->df_spec.maybe) (*dups)++;
    else if (type != GYM_MSG_HEARTBEAT) rec_push(ss, &ss->df_spec);
  }
  ss->pending++;
  return 1;
}

// First offset from the decoded position on that the deframer must have
// delivered. A session message among duplicates that starts in lane 7 may
// have been dropped, unless its first byte is wanted in that lane (lane -1
// wants none).
uint32_t gym_next_kept(int s, int align, int lane) {
  sess_t *ss = &m.s[s];
  gym_df_t probe = ss->df_spec;
  uint32_t off = ss->committed + ss->pending;
  uint8_t type;
  int flags;
  for (;; off++) {
    flags = df_skip_byte(ss, &probe, off, align, &type);
    if (flags < 0 || (lane == 7 && probe.maybe && (flags & GYM_DF_START))) return off;
  }
}

// Lanes placed by stream offset. A lane below the decoded position holds a
// trimmed byte, and every other lane must be delivered unless it falls in a
// duplicate or at or after a framing error. A mismatch is reported once and
// the model goes on decoding, so one fault does not cascade.
#define NOTE(...) \
  do { \
    if (!rc) rc = ERR(__VA_ARGS__); \
  } while (0)

// The first transfer of a drained segment placed by its first kept byte.
// The duplicates before that byte may lie in the segment or in the one
// before it, and each duplicate end inside the segment takes a zero
// element of end_type ahead of the kept ends (section 5). The leading zero
// elements tell how many, so the bytes before the segment's start are
// passed first and the start range is narrowed to match.
static void open_start(seg_t *g, sess_t *s, const gym_dec_t *t) {
  uint32_t pos = s->committed + s->pending, ends[8], from, q, off, start;
  gym_df_t probe = s->df_spec;
  uint8_t type;
  int lane, u = 0, lead = 0, flags;

  g->start_lo = t->start_lo;
  g->start_hi = t->start_hi;
  for (lane = 0; lane < 8 && !((t->keep >> lane) & 1); lane++) {
  }
  if (lane == 8 || t->lane_off[lane] < 0) return;
  q = (uint32_t)t->lane_off[lane];
  from = seq_gt(t->start_lo, pos) ? t->start_lo : pos;
  for (off = pos; seq_gt(q, off); off++) {
    flags = df_skip_byte(s, &probe, off, t->align, &type);
    if (flags < 0) return;
    if ((flags & GYM_DF_END) && !seq_gt(from, off) && u < 8) ends[u++] = off;
  }
  while (lead < 3 && t->end_type[lead] == 0) lead++;
  if (lead > u) lead = u;
  start = lead == u ? from : ends[u - lead - 1] + 1;
  if (seq_gt(start, g->start_lo)) g->start_lo = start;
  if (lead > 0 && seq_gt(g->start_hi, ends[u - lead])) g->start_hi = ends[u - lead];
  while (seq_gt(start, s->committed + s->pending))
    if (!df_skip(s, t->align, &g->dups)) break;
}

static int dec_lanes_mapped(seg_t *g, sess_t *s, const gym_dec_t *t, uint8_t *types,
                            int *n_end, char *err) {
  int lane, last_kept = 7, rc = 0;
  uint8_t type;

  if (t->tail_open) {
    for (last_kept = 7; last_kept >= 0 && !((t->keep >> last_kept) & 1); last_kept--) {
    }
    // a header can end a drained segment with an empty transfer after its first
    if (last_kept < 0 && t->commit && !t->frame_err && t->seg_first) {
      for (lane = 0; lane < 8; lane++)
        if (t->lane_off[lane] == (int64_t)(s->committed + s->pending)) break;
      if (lane == 8 || !df_would_drop(s, s->committed + s->pending))
        NOTE("session %d: drained run commits on a transfer that holds no byte", g->session);
    }
  }

  if (t->open_start && t->seg_first) open_start(g, s, t);

  for (lane = 0; lane < 8; lane++) {
    int kept = (t->keep >> lane) & 1;
    int st = (t->msg_start >> lane) & 1;
    int en = (t->msg_end >> lane) & 1;
    int64_t off = t->lane_off[lane];
    uint32_t pos = s->committed + s->pending;
    int flags, was_err, want;

    // A segment with a wrong byte is killed and decoded again, and its
    // transfers after the fault need not follow the receive lanes.
    if (g->bad) continue;

    // the masked tail of a drained run that ends in a framing error
    if (lane > last_kept && off == (int64_t)pos && off < (int64_t)s->stream_len && !kept &&
        !st && !en) {
      gym_df_t probe = s->df_spec;
      if (s->df_spec.err || (df_replay_byte(s, &probe, pos, &type) & GYM_DF_ERR)) {
        if (!s->df_spec.err) {
          (void)df_replay_byte(s, &s->df_spec, pos, &type);
          g->err_model = 1;
        }
        s->pending++;
        g->next_off = off + 1;
        continue;
      }
    }
    if (lane > last_kept || off < 0) {
      if (kept || st || en)
        NOTE("session %d lane %d: TKEEP %d msg_start %d msg_end %d on a lane that holds no byte "
             "of the segment", g->session, lane, kept, st, en);
      continue;
    }
    // transfers masked whole after a framing error need not be delivered
    if (g->next_off >= 0 && off != g->next_off && !s->df_spec.err)
      NOTE("session %d lane %d: stream offset %lld follows %lld in one segment", g->session, lane,
           (long long)off, (long long)g->next_off - 1);
    g->next_off = off + 1;
    if (off < (int64_t)pos) {
      if (kept || st || en)
        NOTE("session %d stream offset %lld lane %d: byte below the %u already decoded "
             "delivered again", g->session, (long long)off, lane, pos);
      continue;
    }

    // a segment may begin past duplicate bytes that an earlier run held
    while ((int64_t)pos < off) {
      if (!df_skip(s, t->align, &g->dups)) {
        if (!df_would_drop(s, pos)) {
          NOTE("session %d lane %d: segment starts at stream offset %lld, the next byte to "
               "decode is %u", g->session, lane, (long long)off, pos);
          break;
        }
        // masked at or after a framing error
        (void)df_replay_byte(s, &s->df_spec, pos, &type);
        s->pending++;
      }
      pos++;
    }
    if ((int64_t)pos != off) continue;
    if (off >= (int64_t)s->stream_len) {
      NOTE("session %d byte at stream offset %lld beyond the %u bytes the venue sent",
           g->session, (long long)off, s->stream_len);
      continue;
    }

    if (kept && t->data[lane] != s->stream[off] && !g->bad) {
      g->bad = 1;
      snprintf(g->bad_text, sizeof(g->bad_text),
               "session %d stream offset %lld lane %d: byte %02x, venue sent %02x", g->session,
               (long long)off, lane, t->data[lane], s->stream[off]);
    }
    was_err = s->df_spec.err;
    flags = was_err ? 0 : df_replay_byte(s, &s->df_spec, (uint32_t)off, &type);
    if (flags & GYM_DF_ERR) g->err_model = 1;
    // A session message among duplicates whose first length byte ends its
    // transfer may be dropped before its type is known (section 5). The
    // deframer's choice at that byte holds for the whole message.
    if (!was_err && s->df_spec.maybe && (flags & GYM_DF_START)) {
      if (!kept && lane != 7 && !t->last)
        NOTE("session %d stream offset %lld lane %d: session message among duplicates dropped "
             "although its length was known", g->session, (long long)off, lane);
      s->df_spec.maybe_drop = !kept;
      s->df_spec.first_kept = kept;
    }
    if (!was_err && s->df_spec.maybe && s->df_spec.maybe_drop) flags |= GYM_DF_DROP;
    want = !was_err && !(flags & (GYM_DF_DROP | GYM_DF_ERR));
    if (!g->bad && kept != want)
      NOTE("session %d stream offset %lld lane %d: TKEEP %d, model %d%s", g->session,
           (long long)off, lane, kept, want,
           (flags & GYM_DF_DROP) ? " (replayed duplicate)" :
           (flags & GYM_DF_ERR) ? " (framing error lane)" :
           was_err ? " (after a framing error)" : "");
    if (!g->bad && want) {
      if (((flags & GYM_DF_START) != 0) != st)
        NOTE("session %d stream offset %lld lane %d: msg_start %d, model %d", g->session,
             (long long)off, lane, st, (flags & GYM_DF_START) != 0);
      if (((flags & GYM_DF_END) != 0) != en)
        NOTE("session %d stream offset %lld lane %d: msg_end %d, model %d", g->session,
             (long long)off, lane, en, (flags & GYM_DF_END) != 0);
    } else if (!want && (st || en)) {
      NOTE("session %d stream offset %lld lane %d: message mark on a dropped lane", g->session,
           (long long)off, lane);
    }
    if (flags & GYM_DF_END) {
      if (*n_end < 8) types[(*n_end)++] = (flags & GYM_DF_DROP) ? 0 : type;
      if ((flags & GYM_DF_DROP) && !s->df_spec.maybe) g->dups++;
      else if (type != GYM_MSG_HEARTBEAT) rec_push(s, &s->df_spec);
    }
    s->pending++;
    g->bytes++;
  }
  if (!g->bad && t->frame_err != g->err_model)
    NOTE("session %d: frame_err %d on a transfer, model %d", g->session, t->frame_err,
         g->err_model);
  return rc;
}

#undef NOTE

// ---- Position among duplicates -------------------------------------------------------

void gym_seg_start(int port, uint32_t *lo, uint32_t *hi) {
  *lo = m.seg[port].start_lo;
  *hi = m.seg[port].start_hi;
}

uint32_t gym_end_max(int s) {
  sess_t *ss = &m.s[s];
  return seq_gt(ss->end_max, ss->committed) ? ss->end_max : ss->committed;
}

// After a drained segment, between segments: the bytes up to least are
// passed as duplicates and committed, and the deframer may be as far as most.
int gym_catch_up(int s, uint32_t least, uint32_t most, int align, char *err) {
  sess_t *ss = &m.s[s];
  int dups = 0, i, rc = 0;
  while (seq_gt(least, ss->committed + ss->pending))
    if (!df_skip(ss, align, &dups)) {
      rc = ERR("session %d: drained segment ends at or past stream offset %u, and the byte "
               "at %u is not a replayed duplicate", s, least, ss->committed + ss->pending);
      break;
    }
  ss->committed += ss->pending;
  ss->pending = 0;
  ss->df_commit = ss->df_spec;
  ss->dups_dropped += (uint32_t)dups;
  for (i = 0; i < ss->rec_count; i++) ot_record(s, ss->recs[i].msg, ss->recs[i].len);
  ss->rec_count = 0;
  ss->end_max = most;
  return rc;
}

// ---- Decoded-stream check -----------------------------------------------------------

static void rec_push(sess_t *s, const gym_df_t *d) {
  if (s->rec_count == s->rec_cap) {
    s->rec_cap = s->rec_cap ? s->rec_cap * 2 : 64;
    s->recs = realloc(s->recs, sizeof(rec_t) * s->rec_cap);
  }
  memcpy(s->recs[s->rec_count].msg, d->msg, d->msg_len);
  s->recs[s->rec_count].len = d->msg_len;
  s->rec_count++;
}

int gym_dec(int port, const gym_dec_t *t, char *err) {
  seg_t *g = &m.seg[port];
  sess_t *s;
  int lane, n_end = 0, flags, i, cut_wrong = 0;
  uint8_t types[8], type;
  char cut_text[GYM_ERR_LEN], lane_text[GYM_ERR_LEN];

  if (t->session < 0 || t->session >= m.sessions) return ERR("session %d out of range", t->session);
  if (!g->open) {
    if (!t->seg_first) return ERR("transfer outside a segment without seg_first");
    g->open = 1;
    g->session = t->session;
    g->drained = t->drained;
    g->err_flag_seen = 0;
    g->err_model = 0;
    g->bytes = 0;
    g->bad = 0;
    g->next_off = -1;
    g->cut = t->cut;
    g->dups = 0;
  } else if (t->seg_first) {
    return ERR("seg_first inside an open segment of session %d", g->session);
  }
  if (t->session != g->session)
    return ERR("session changed from %d to %d inside a segment", g->session, t->session);
  s = &m.s[g->session];
  if (t->frame_err) g->err_flag_seen = 1;
  if (t->seg_first && t->cut != s->df_spec.cut_due)
    cut_wrong = snprintf(cut_text, sizeof(cut_text),
                         "session %d: cut %d on the first transfer of a segment, model %d",
                         g->session, t->cut, s->df_spec.cut_due);
  else if (!t->seg_first && t->cut)
    cut_wrong = snprintf(cut_text, sizeof(cut_text), "session %d: cut without seg_first",
                         g->session);

  // payload bytes in lane order
  if (t->lane_map && dec_lanes_mapped(g, s, t, types, &n_end, lane_text) && !cut_wrong)
    cut_wrong = snprintf(cut_text, sizeof(cut_text), "%s", lane_text);
  for (lane = t->lane_map ? 8 : 0; lane < 8; lane++) {
    int kept = (t->keep >> lane) & 1;
    int st = (t->msg_start >> lane) & 1;
    int en = (t->msg_end >> lane) & 1;
    uint32_t off;
    if (!kept) {
      if (st || en) return ERR("message mark on empty lane %d", lane);
      continue;
    }
    off = s->committed + s->pending;
    if (off >= s->stream_len)
      return ERR("session %d byte at stream offset %u beyond the %u bytes the venue sent",
                 g->session, off, s->stream_len);
    // A wrong byte is allowed only in a segment that is then killed, so the
    // first one is kept and the marks after it are not compared.
    if (t->data[lane] != s->stream[off] && !g->bad) {
      g->bad = 1;
      snprintf(g->bad_text, sizeof(g->bad_text),
               "session %d stream offset %u lane %d: byte %02x, venue sent %02x", g->session,
               off, lane, t->data[lane], s->stream[off]);
    }
    flags = df_replay_byte(s, &s->df_spec, off, &type);
    if (flags & GYM_DF_ERR) g->err_model = 1;
    if (!g->bad && (!s->df_spec.err || (flags & GYM_DF_ERR))) {
      if (((flags & GYM_DF_START) != 0) != st)
        return ERR("session %d stream offset %u lane %d: msg_start %d, model %d", g->session,
                   off, lane, st, (flags & GYM_DF_START) != 0);
      if (((flags & GYM_DF_END) != 0) != en)
        return ERR("session %d stream offset %u lane %d: msg_end %d, model %d", g->session, off,
                   lane, en, (flags & GYM_DF_END) != 0);
    }
    if (flags & GYM_DF_END) {
      types[n_end++] = type;
      if (type != GYM_MSG_HEARTBEAT) rec_push(s, &s->df_spec);
    }
    s->pending++;
    g->bytes++;
  }
  if (n_end > 3 && !g->bad && !cut_wrong)
    cut_wrong = snprintf(cut_text, sizeof(cut_text), "%d message ends in one transfer", n_end);
  for (i = 0; i < n_end && i < 3 && !g->bad && !cut_wrong; i++)
    if (t->end_type[i] != types[i])
      cut_wrong = snprintf(cut_text, sizeof(cut_text), "session %d end_type[%d] %02x, model %02x",
                           g->session, i, t->end_type[i], types[i]);

  if (!t->last) {
    if (t->commit || t->kill) return ERR("commit or kill without tlast");
    if (cut_wrong) return ERR("%s", cut_text);
    return 0;
  }
  g->open = 0;
  if (t->commit == t->kill) return ERR("tlast with commit %d and kill %d", t->commit, t->kill);
  if (g->bad && t->commit) {
    s->df_spec = s->df_commit;
    s->pending = 0;
    s->rec_count = 0;
    return ERR("committed segment with a wrong byte: %s", g->bad_text);
  }
  if (g->err_model != g->err_flag_seen && !g->bad)
    return ERR("session %d segment frame_err %d, model %d", g->session, g->err_flag_seen,
               g->err_model);
  if (t->commit) {
    s->committed += s->pending;
    s->df_spec.cut_due = 0;
    s->df_commit = s->df_spec;
    s->cuts_seen += (uint32_t)(g->cut != 0);
    s->dups_dropped += (uint32_t)g->dups;
    if (g->err_model) s->frame_err = 1;
    for (i = 0; i < s->rec_count; i++) ot_record(g->session, s->recs[i].msg, s->recs[i].len);
  } else {
    s->df_spec = s->df_commit;
  }
  s->pending = 0;
  s->rec_count = 0;
  if (cut_wrong) return ERR("%s", cut_text);
  return 0;
}

// ---- Orders -------------------------------------------------------------------------

static int tpl_kind(int tpl) {
  if (m.tpl_len[tpl] < 3) return -1;
  switch (m.tpl[tpl][2]) {
    case GYM_MSG_NEW_ORDER: return KIND_NEW;
    case GYM_MSG_CANCEL:    return KIND_CANCEL;
    case GYM_MSG_REPLACE:   return KIND_REPLACE;
    default:                return -1;
  }
}

static int throttle_count(sess_t *s, uint64_t cycle) {
  int i, n = 0;
  for (i = 0; i < s->thr_count; i++)
    if (cycle - s->thr_cycle[i] < s->throttle_w) n++;
  return n;
}

static void throttle_prune(sess_t *s, uint64_t cycle) {
  int i, j = 0;
  for (i = 0; i < s->thr_count; i++) {
    if (cycle - s->thr_cycle[i] < s->throttle_w || s->thr_count - i <= 16) {
      s->thr_cycle[j] = s->thr_cycle[i];
      s->thr_clid[j] = s->thr_clid[i];
      j++;
    }
  }
  s->thr_count = j;
}

// The throttle window is counted in arm cycles: an admission in cycle a is
// inside the last W cycles of an arm in cycle b when b - a < W.
static void arm_predict(uint64_t cycle, int si, int tpl, uint64_t clid, uint64_t orig,
                        gym_arm_pred_t *pred);

// The prediction is made at the arm handshake and kept, because the state
// can move on before the refusal cycle.
void gym_arm_predict(uint64_t cycle, int si, int tpl, uint64_t clid, uint64_t orig,
                     gym_arm_pred_t *pred) {
  sess_t *s = &m.s[si];
  arm_predict(cycle, si, tpl, clid, orig, pred);
  s->pred = *pred;
  s->pred_cycle = cycle;
  s->pred_clid = clid;
  s->pred_valid = 1;
}

static void arm_predict(uint64_t cycle, int si, int tpl, uint64_t clid, uint64_t orig,
                        gym_arm_pred_t *pred) {
  sess_t *s = &m.s[si];
  int kind = tpl_kind(tpl);
  uint32_t len = m.tpl_len[tpl];
  uint32_t inflight = s->snd_nxt_max - s->snd_una;
  uint32_t wnd = seq_gt(s->cur_right, s->snd_una) ? s->cur_right - s->snd_una : 0;
  uint32_t limit = wnd < GYM_RING_LIMIT ? wnd : GYM_RING_LIMIT;
  ot_entry_t *o;

  int maybe_recovery = 0;

  pred->cause = GYM_REFUSE_NONE;
  pred->alt_cause = -1;
  pred->maybe_session = 0;
  if (!s->live || tx_arm_session(si, cycle, &maybe_recovery)) {
    pred->cause = GYM_REFUSE_SESSION;
    return;
  }
  pred->maybe_session = maybe_recovery;
  if (maybe_recovery) pred->alt_cause = GYM_REFUSE_SESSION;
  if (kind < 0) {
    pred->cause = GYM_REFUSE_TEMPLATE;
    return;
  }
  if (m.port_wait[s->port]) {
    pred->cause = GYM_REFUSE_PORT_BUSY;
    return;
  }
  if (s->undecided && !(s->und_fcs && cycle + 2 >= s->und_fcs)) {
    pred->cause = GYM_REFUSE_UNDECIDED;
    return;
  }
  // An order that decides by cycle 2 counts when it commits, which the
  // ports do not show until its status
  if (s->undecided && inflight + m.tpl_len[s->und_tpl] + len > limit)
    pred->alt_cause = GYM_REFUSE_SEND_LIMIT;
  if (inflight + len > limit) {
    pred->cause = GYM_REFUSE_SEND_LIMIT;
    if (gym_tx_recent_room(si, cycle, inflight + len)) pred->alt_cause = GYM_REFUSE_NONE;
    return;
  }
  // cwnd is not visible at the ports. It is taken to be at least one
  // full-sized segment, so only an arm with data in flight may see it, and
  // a test that knows a floor for cwnd makes the check exact below it.
  if (inflight > 0 && inflight + len > s->cwnd_floor) pred->alt_cause = GYM_REFUSE_SEND_LIMIT;
  if (s->throttle_n && throttle_count(s, cycle) >= s->throttle_n) {
    pred->cause = GYM_REFUSE_THROTTLE;
    return;
  }
  // A cancel carries a new client order ID of its own, checked as any other
  if (ot_find(clid, 0, -1)) {
    pred->cause = GYM_REFUSE_DUP_ID;
    return;
  }
  if (kind != KIND_NEW) {
    o = ot_find(orig, 0, si);
    if (!o) {
      pred->cause = GYM_REFUSE_UNKNOWN_ORIG;
      return;
    }
  }
  // The set mapping of the order table is not specified, so a full set can
  // refuse any arm that needs a way once a few entries are in use.
  if (kind != KIND_CANCEL && ot_used() >= 4 && pred->alt_cause < 0)
    pred->alt_cause = GYM_REFUSE_SET_FULL;
}

int gym_arm_result(uint64_t cycle, int si, int tpl, uint64_t clid, uint64_t orig, int cause,
                   char *err) {
  sess_t *s = &m.s[si];
  gym_arm_pred_t p;
  ot_entry_t *e;
  int kind = tpl_kind(tpl);

  if (s->pred_valid && s->pred_cycle == cycle && s->pred_clid == clid) p = s->pred;
  else arm_predict(cycle, si, tpl, clid, orig, &p);
  s->pred_valid = 0;
  if (cause != p.cause && cause != p.alt_cause &&
      !(cause == GYM_REFUSE_SESSION && p.maybe_session))
    return ERR("arm session %d clid %llu: cause %d, model %d", si, (unsigned long long)clid,
               cause, p.cause);
  if (cause != GYM_REFUSE_NONE) return 0;

  throttle_prune(s, cycle);
  if (s->thr_count < 64) {
    s->thr_cycle[s->thr_count] = cycle;
    s->thr_clid[s->thr_count] = clid;
    s->thr_count++;
  }
  s->undecided = 1;
  s->und_fcs = 0;
  s->und_kind = kind;
  s->und_tpl = tpl;
  s->und_clid = clid;
  s->und_orig = orig;
  m.port_wait[s->port] = 1;
  if (kind != KIND_CANCEL) {
    e = ot_alloc();
    if (!e) return ERR("model order table full");
    e->state = OT_RESERVED;
    e->session = si;
    e->kind = kind;
    e->clid = clid;
    e->orig = orig;
    e->leaves = 0;
  }
  return 0;
}

void gym_order_started(int si) { m.port_wait[m.s[si].port] = 0; }

// The FCS cycle F of the undecided order. Its decision falls in F - 1, so
// an arm whose cycle 2 is F or later finds it decided.
void gym_order_fcs(int si, uint64_t start, int lane4) {
  sess_t *s = &m.s[si];
  uint32_t n = 54 + (s->vlan ? 4 : 0) + m.tpl_len[s->und_tpl];
  s->und_fcs = start + 1 + (n + 4 * (uint32_t)lane4) / 8;
}
int gym_port_waiting(int port) { return m.port_wait[port]; }
int gym_undecided(int si) { return m.s[si].undecided; }

int gym_order_status(int si, int status, uint64_t clid, uint32_t vseq, uint32_t qty,
                     char *err) {
  sess_t *s = &m.s[si];
  ot_entry_t *e = NULL;
  int i, j;

  if (!s->undecided) return ERR("status for session %d without an undecided order", si);
  if (clid != s->und_clid)
    return ERR("status session %d clid %llu, model %llu", si, (unsigned long long)clid,
               (unsigned long long)s->und_clid);
  s->undecided = 0;
  m.port_wait[s->port] = 0;
  if (s->und_kind != KIND_CANCEL) e = ot_find(clid, 0, si);
  if (status == GYM_OSTAT_SENT) {
    if (vseq != s->out_vseq)
      return ERR("status session %d clid %llu vseq %u, model %u", si, (unsigned long long)clid,
                 vseq, s->out_vseq);
    s->out_vseq++;
    if (e) {
      e->state = OT_LIVE;
      e->leaves = qty;
      e->vseq = vseq;
    }
    return 0;
  }
  if (e && e->state == OT_RESERVED) e->state = OT_FREE;
  for (i = 0, j = 0; i < s->thr_count; i++) {
    if (s->thr_clid[i] == clid) continue;
    s->thr_cycle[j] = s->thr_cycle[i];
    s->thr_clid[j] = s->thr_clid[i];
    j++;
  }
  s->thr_count = j;
  return 0;
}

// ---- TCP ----------------------------------------------------------------------------

void gym_tcp_open(int si, uint32_t iss) {
  sess_t *s = &m.s[si];
  s->tcp_open = 1;
  s->snd_una = iss;
  s->snd_nxt_max = iss + 1;
  s->right_edge = iss + 1;
  s->cur_right = iss + 1;
}

void gym_tcp_peer_ack(int si, uint32_t ack, uint32_t right_edge) {
  sess_t *s = &m.s[si];
  if (seq_gt(ack, s->snd_una)) s->snd_una = ack;
  if (seq_gt(right_edge, s->right_edge)) s->right_edge = right_edge;
  s->cur_right = right_edge;
}

// Segments that carry new data must end inside the send limit. The engine's
// SND.UNA can lag the peer's last ACK, so the peer's ACK gives an upper bound
// on the limit, and cwnd, which is not visible, can only lower it.
int gym_tcp_engine_seg(int si, uint32_t seq, uint32_t len, int syn, int fin, int rst,
                       char *err) {
  sess_t *s = &m.s[si];
  uint32_t end = seq + len;
  uint32_t ring_edge = s->snd_una + GYM_RING_LIMIT;

  if (!s->tcp_open || syn || rst || len == 0) {
    if (fin && seq_gt(end + 1, s->snd_nxt_max)) s->snd_nxt_max = end + 1;
    return 0;
  }
  if (seq_gt(end, s->snd_nxt_max)) {
    int probe = len == 1 && s->right_edge == s->snd_una;
    if (!probe && seq_gt(end, s->right_edge))
      return ERR("session %d segment [%u,%u) beyond the peer window edge %u", si, seq, end,
                 s->right_edge);
    if (!probe && seq_gt(end, ring_edge))
      return ERR("session %d segment [%u,%u) beyond SND.UNA %u + %u", si, seq, end, s->snd_una,
                 GYM_RING_LIMIT);
    s->snd_nxt_max = end;
  }
  if (fin && seq_gt(end + 1, s->snd_nxt_max)) s->snd_nxt_max = end + 1;
  return 0;
}

void gym_tcp_state(int si, uint32_t *una, uint32_t *nxt, uint32_t *limit) {
  sess_t *s = &m.s[si];
  uint32_t wnd = s->right_edge - s->snd_una;
  *una = s->snd_una;
  *nxt = s->snd_nxt_max;
  *limit = s->snd_una + (wnd < GYM_RING_LIMIT ? wnd : GYM_RING_LIMIT);
}

int gym_tcp_ack_acceptable(int si, int has_ack, uint32_t ack) {
  sess_t *s = &m.s[si];
  if (!s->tcp_open) return 1;
  return has_ack && !seq_gt(ack, s->snd_nxt_max);
}

// ---- Send side: RTT, RTO and Reno ---------------------------------------------------------

// The engine's view of an ACK lags its arrival by the receive pipeline, so
// a new-data segment is held to the largest send limit of the last
// LIMIT_LAG cycles.
#define LIMIT_HIST 16
#define LIMIT_LAG  64

// A timeout may come this much earlier or later than the model's RTO. The
// timer counts whole microseconds and each RTT sample is cut to one, and the
// retransmission is staged after the expiry.
#define RTO_EARLY_US 4
#define RTO_LATE_US  8

typedef struct {
  int      open;
  int      established;
  uint32_t una;
  uint32_t max;
  uint32_t right;
  uint32_t wnd;
  uint32_t smss;
  uint32_t cwnd;
  uint32_t ssthresh;
  uint32_t ca_bytes;
  int      dupacks;
  int      fast_recovery;
  int      fast_rtx_due;
  int      rto_recovery;
  uint32_t recover;

  uint32_t min_rto_ms;
  int      retry_limit;
  int      have_sample;
  int64_t  srtt8;
  int64_t  rttvar4;
  int      backoff;
  int      retries;
  int      timing;
  uint32_t timed_end;
  uint64_t timed_cycle;
  int      timer_on;
  uint64_t timer_start;
  int      expiry_reported;

  uint64_t limit_cycle[LIMIT_HIST];
  uint32_t limit_value[LIMIT_HIST];
  int      limit_pos;

  int      timeouts;
  int      fast_rtx;
  int      samples;
  int      retransmits;
  int      new_segs;
  uint32_t max_in_flight;
  uint64_t last_timeout_cycles;
  uint64_t last_timeout_want;
  uint64_t recover_end;
  uint64_t fr_end;
  int      expiry_unsure;
} tx_t;

static tx_t tx[GYM_SESSIONS];
// A new ACK that reaches the engine once the timer may have expired can
// meet the expiry either way. The model keeps the state of an expiry acted
// on first beside the state of the ACK taken first, and the next
// retransmission at SND.UNA decides between them.
static tx_t tx_expired[GYM_SESSIONS];
static uint32_t rst_counts[GYM_SESSIONS][2];

static uint32_t min_u32(uint32_t a, uint32_t b) { return a < b ? a : b; }

static uint64_t tx_rto_us(const tx_t *t) {
  uint64_t rto = (uint64_t)(t->srtt8 >> 3) + (uint64_t)t->rttvar4;
  uint64_t floor_us = (uint64_t)t->min_rto_ms * 1000u;
  if (rto < floor_us) rto = floor_us;
  rto <<= t->backoff;
  return rto > GYM_RTO_MAX_US ? GYM_RTO_MAX_US : rto;
}

static uint64_t us_to_cycles(uint64_t us) { return us * GYM_TICK_PERIOD / m.tick_step; }

// Latest start of a timeout's retransmission past the RTO. The expiry is
// acted on within the build's timer latency (Interface Specification,
// section 5.3), counted in cycles whatever the tick step, and 64 cycles
// more cover the commit that started the timer, the frame build and a
// frame ahead on the port.
static uint64_t rto_late(uint64_t want) {
  return want + us_to_cycles(RTO_LATE_US) + want / 100 + (m.small ? 76 : 1842) + 64;
}

static uint32_t tx_limit(const tx_t *t) {
  return t->una + min_u32(min_u32(t->cwnd, t->wnd), GYM_RING_LIMIT);
}

static void tx_note_limit(tx_t *t, uint64_t cycle) {
  t->limit_pos = (t->limit_pos + 1) % LIMIT_HIST;
  t->limit_cycle[t->limit_pos] = cycle;
  t->limit_value[t->limit_pos] = tx_limit(t);
}

// Largest send limit in force at any time from cycle `from` on
static uint32_t tx_allowed(const tx_t *t, uint64_t from) {
  uint32_t best = tx_limit(t);
  int i, k = t->limit_pos;
  for (i = 0; i < LIMIT_HIST; i++) {
    int idx = (k - i + LIMIT_HIST) % LIMIT_HIST;
    if (t->limit_cycle[idx] == 0) break;
    if (seq_gt(t->limit_value[idx], best)) best = t->limit_value[idx];
    if (t->limit_cycle[idx] < from) break;
  }
  return best;
}

void gym_tx_config(int si, uint32_t min_rto_ms, int retry_limit) {
  tx[si].min_rto_ms = min_rto_ms ? min_rto_ms : 1;
  tx[si].retry_limit = retry_limit;
}

static void tx_open(tx_t *t, uint32_t iss) {
  uint32_t min_rto = t->min_rto_ms;
  int retry = t->retry_limit;
  memset(t, 0, sizeof(*t));
  t->min_rto_ms = min_rto ? min_rto : 1;
  t->retry_limit = retry;
  t->open = 1;
  t->una = iss;
  t->max = iss + 1;
  t->smss = 536;
  t->ssthresh = 0xFFFFFFFFu;
}

static void tx_sample(tx_t *t, uint64_t cycles) {
  int64_t r = (int64_t)(cycles * m.tick_step / GYM_TICK_PERIOD);
  int64_t err;
  t->samples++;
  if (!t->have_sample) {
    t->srtt8 = r << 3;
    t->rttvar4 = r << 1;
    t->have_sample = 1;
    return;
  }
  err = r - (t->srtt8 >> 3);
  t->srtt8 += err;
  if (err < 0) err = -err;
  t->rttvar4 += err - (t->rttvar4 >> 2);
}

// Timeout: the RTO doubles, cwnd collapses, recovery runs to SND.NXT and the
// timer starts again from `cycle`
static void tx_timeout(tx_t *t, uint64_t cycle) {
  uint32_t flight = t->max - t->una;
  t->timeouts++;
  t->ssthresh = flight / 2 > 2 * t->smss ? flight / 2 : 2 * t->smss;
  t->cwnd = t->smss;
  t->ca_bytes = 0;
  t->dupacks = 0;
  t->fast_recovery = 0;
  t->fast_rtx_due = 0;
  t->rto_recovery = 1;
  t->recover = t->max;
  t->timing = 0;
  t->retries++;
  if (t->backoff < 16) t->backoff++;
  t->timer_start = cycle;
  t->expiry_reported = 0;
  tx_note_limit(t, cycle);
}

static int tx_seg(tx_t *t, int si, uint64_t start, uint32_t seq, uint32_t len, int syn, int fin,
                  int rst, char *err) {
  uint32_t end = seq + len;
  uint32_t allowed;

  if (syn) {
    tx_open(t, seq);
    return 0;
  }
  if (!t->open) return 0;
  if (rst) {
    t->open = 0;
    return 0;
  }
  if (fin && seq_gt(end + 1, t->max)) t->max = end + 1;
  if (len == 0 || !t->established) return 0;

  // keepalive and zero-window probe
  if (len == 1 && (seq == t->una - 1 || t->wnd == 0)) {
    if (seq_gt(end, t->max)) t->max = end;
    return 0;
  }

  if (!seq_lt(seq, t->max)) {
    if (seq != t->max)
      return ERR("session %d: new data at %u leaves a gap above SND.NXT %u", si, seq, t->max);
    allowed = tx_allowed(t, start > LIMIT_LAG ? start - LIMIT_LAG : 0);
    t->new_segs++;
    t->max = end;
    if (t->max - t->una > t->max_in_flight) t->max_in_flight = t->max - t->una;
    if (!t->timing) {
      t->timing = 1;
      t->timed_end = end;
      t->timed_cycle = start;
    }
    if (!t->timer_on) {
      t->timer_on = 1;
      t->timer_start = start;
      t->expiry_reported = 0;
    }
    if (seq_gt(end, allowed))
      return ERR("session %d: new data [%u,%u) beyond SND.UNA %u + min(cwnd %u, window %u, "
                 "%u), limit %u", si, seq, end, t->una, t->cwnd, t->wnd, GYM_RING_LIMIT,
                 allowed);
    return 0;
  }

  // retransmission
  t->retransmits++;
  if (seq_gt(end, t->max))
    return ERR("session %d: retransmission [%u,%u) runs past SND.NXT %u", si, seq, end, t->max);
  if (len > (m.s[si].vlan ? GYM_RTX_SEG_TAGGED : GYM_RTX_SEG_MAX))
    return ERR("session %d: retransmission of %u bytes", si, len);
  if (t->fast_rtx_due && seq == t->una) {
    t->fast_rtx_due = 0;
    t->fast_rtx++;
    t->timing = 0;
    if (len > t->smss)
      return ERR("session %d: fast retransmission of %u bytes, SMSS %u", si, len, t->smss);
    return 0;
  }
  if (seq == t->una && t->timer_on &&
      start + us_to_cycles(RTO_EARLY_US) >= t->timer_start + us_to_cycles(tx_rto_us(t))) {
    uint64_t want = us_to_cycles(tx_rto_us(t));
    uint64_t seen = start - t->timer_start;
    tx_timeout(t, start);
    t->last_timeout_cycles = seen;
    t->last_timeout_want = want;
    if (t->have_sample && seen > rto_late(want))
      return ERR("session %d: timeout after %llu cycles, model RTO %llu cycles", si,
                 (unsigned long long)seen, (unsigned long long)want);
    if (seq_gt(end, t->una + t->smss))
      return ERR("session %d: timeout retransmission [%u,%u) beyond one SMSS %u", si, seq, end,
                 t->smss);
    return 0;
  }
  if (t->rto_recovery) {
    allowed = tx_allowed(t, start > LIMIT_LAG ? start - LIMIT_LAG : 0);
    if (seq_gt(end, allowed))
      return ERR("session %d: retransmission [%u,%u) after a timeout beyond SND.UNA %u + "
                 "cwnd %u", si, seq, end, t->una, t->cwnd);
    return 0;
  }
  if (seq == t->una && t->timer_on)
    return ERR("session %d: retransmission at SND.UNA %u after %llu cycles, neither a third "
               "duplicate ACK nor the RTO of %llu cycles", si, seq,
               (unsigned long long)(start - t->timer_start),
               (unsigned long long)us_to_cycles(tx_rto_us(t)));
  return 0;
}

// The engine's segment on the wire, with a good FCS. While the order of an
// expiry and a new ACK is open, a segment that only one of the two states
// allows decides for that state, and one that both allow leaves both open.
// A retransmission at SND.UNA before the RTO of the ACK's state, with no
// third duplicate ACK, is the timeout's.
int gym_tx_seg(int si, uint64_t start, uint32_t seq, uint32_t len, int syn, int fin, int rst,
               char *err) {
  tx_t *t = &tx[si];
  tx_t by_ack, by_expiry;
  char err_expiry[GYM_ERR_LEN];
  int bad_ack, bad_expiry;
  if (!t->open || !t->expiry_unsure || syn)
    return tx_seg(t, si, start, seq, len, syn, fin, rst, err);
  by_ack = *t;
  by_expiry = tx_expired[si];
  bad_ack = tx_seg(&by_ack, si, start, seq, len, syn, fin, rst, err);
  bad_expiry = tx_seg(&by_expiry, si, start, seq, len, syn, fin, rst, err_expiry);
  if (bad_ack && !bad_expiry) {
    *t = by_expiry;
    t->expiry_unsure = 0;
    return 0;
  }
  *t = by_ack;
  tx_expired[si] = by_expiry;
  if (bad_ack || bad_expiry || !t->open) t->expiry_unsure = 0;
  return bad_ack;
}

// A segment of the venue as it reaches the engine
static void tx_ack(tx_t *t, uint64_t cycle, uint32_t ack, uint32_t right, uint32_t pay_len,
                   int syn, int fin, int rst, int peer_mss) {
  uint32_t wnd = right - ack;
  if (!t->open) return;
  if (rst) {
    t->open = 0;
    return;
  }
  if (syn) {
    if (t->established || ack != t->una + 1) return;
    t->established = 1;
    t->una = ack;
    t->smss = peer_mss > 0 ? (uint32_t)peer_mss : 536;
    if (t->smss > GYM_SMSS_CAP) t->smss = GYM_SMSS_CAP;
    t->cwnd = 4 * t->smss;
    t->wnd = wnd;
    t->right = right;
    t->timer_on = 0;
    tx_note_limit(t, cycle);
    return;
  }
  if (!t->established) return;

  if (seq_gt(ack, t->una) && !seq_gt(ack, t->max)) {
    uint32_t acked = ack - t->una;
    t->una = ack;
    if (t->timing && !seq_lt(ack, t->timed_end)) {
      t->timing = 0;
      tx_sample(t, cycle - t->timed_cycle);
      t->backoff = 0;
    }
    if (t->fast_recovery) {
      t->cwnd = t->ssthresh;
      t->fast_recovery = 0;
      t->fast_rtx_due = 0;
      t->fr_end = cycle;
    } else if (t->cwnd < t->ssthresh) {
      t->cwnd += min_u32(acked, t->smss);
    } else {
      t->ca_bytes += acked;
      if (t->ca_bytes >= t->cwnd) {
        t->ca_bytes -= t->cwnd;
        t->cwnd += t->smss;
      }
    }
    t->dupacks = 0;
    t->retries = 0;
    if (t->rto_recovery && !seq_lt(ack, t->recover)) {
      t->rto_recovery = 0;
      t->recover_end = cycle;
    }
    if (t->una == t->max) {
      t->timer_on = 0;
    } else {
      t->timer_on = 1;
      t->timer_start = cycle;
      t->expiry_reported = 0;
    }
  } else if (ack == t->una && pay_len == 0 && !fin && t->una != t->max && wnd == t->wnd) {
    t->dupacks++;
    if (t->dupacks == 3 && !t->rto_recovery) {
      uint32_t flight = t->max - t->una;
      t->ssthresh = flight / 2 > 2 * t->smss ? flight / 2 : 2 * t->smss;
      t->cwnd = t->ssthresh + 3 * t->smss;
      t->fast_recovery = 1;
      t->fast_rtx_due = 1;
    } else if (t->dupacks > 3 && t->fast_recovery) {
      t->cwnd += t->smss;
    }
  }
  if (!seq_lt(ack, t->una)) {
    t->wnd = wnd;
    t->right = right;
  }
  tx_note_limit(t, cycle);
}

void gym_tx_ack(int si, uint64_t cycle, uint32_t ack, uint32_t right, uint32_t pay_len, int syn,
                int fin, int rst, int peer_mss) {
  tx_t *t = &tx[si];
  if (t->expiry_unsure) {
    tx_ack(&tx_expired[si], cycle, ack, right, pay_len, syn, fin, rst, peer_mss);
  } else if (t->open && t->established && !syn && !rst && t->timer_on &&
             seq_gt(ack, t->una) && !seq_gt(ack, t->max) &&
             cycle + us_to_cycles(RTO_EARLY_US) >= t->timer_start + us_to_cycles(tx_rto_us(t))) {
    tx_t *x = &tx_expired[si];
    *x = *t;
    x->last_timeout_cycles = cycle - t->timer_start;
    x->last_timeout_want = us_to_cycles(tx_rto_us(t));
    tx_timeout(x, cycle);
    tx_ack(x, cycle, ack, right, pay_len, syn, fin, rst, peer_mss);
    t->expiry_unsure = 1;
  }
  tx_ack(t, cycle, ack, right, pay_len, syn, fin, rst, peer_mss);
}

// After a timeout arms are refused until SND.UNA passes the recovery point.
// The engine learns of an expiry before its retransmission is on the wire,
// and of the recovery's end some cycles after the ACK, so both edges may
// show either cause.
static int tx_arm_session(int si, uint64_t cycle, int *maybe) {
  tx_t *t = &tx[si];
  if (!t->open || !t->established) return 0;
  if (t->expiry_unsure) *maybe = 1;
  if (t->rto_recovery) return 1;
  if (t->recover_end && cycle < t->recover_end + LIMIT_LAG) *maybe = 1;
  if (t->timer_on && t->have_sample &&
      cycle + us_to_cycles(RTO_EARLY_US) >= t->timer_start + us_to_cycles(tx_rto_us(t)))
    *maybe = 1;
  return 0;
}

// Whether a send limit of the last LIMIT_LAG cycles let SND.UNA plus
// end_offset through, for an arm that meets a shrinking limit
int gym_tx_recent_room(int si, uint64_t cycle, uint32_t end_offset) {
  tx_t *t = &tx[si];
  if (!t->open || !t->established) return 0;
  return !seq_gt(t->una + end_offset, tx_allowed(t, cycle > LIMIT_LAG ? cycle - LIMIT_LAG : 0));
}

void gym_tx_reset(void) {
  int i;
  for (i = 0; i < GYM_SESSIONS; i++) tx[i].open = 0;
  memset(rst_counts, 0, sizeof(rst_counts));
}

// RST acceptance of the specification, resets from the venue. In SYN-SENT
// the ACK must name the SYN, and in a synchronized state SEG.SEQ must lie
// in the window. The model knows a session as closed only after an RST or
// before its SYN, so a test sends no RST to a session that a timer closed.
int gym_rst_accept(int si, uint32_t seq, int has_ack, uint32_t ack) {
  tx_t *t = &tx[si];
  int accepted;
  if (!t->open) accepted = 0;
  else if (!t->established) accepted = has_ack && ack == t->una + 1;
  else accepted = gym_rx_is_open(si) && seq - gym_rx_seq_nxt(si) < (0xFFFFu << gym_rx_wscale(si));
  rst_counts[si][accepted]++;
  if (accepted) t->open = 0;
  return accepted;
}

uint32_t gym_rst_count(int si, int accepted) { return rst_counts[si][accepted != 0]; }

// Whether the timer of a state is past its latest retransmission
static int tx_overdue(const tx_t *t, uint64_t cycle) {
  if (!t->open || !t->established || !t->timer_on || !t->have_sample || t->expiry_reported ||
      t->wnd == 0)
    return 0;
  return cycle >= t->timer_start + rto_late(us_to_cycles(tx_rto_us(t)));
}

// Reports a timer that should have expired and shows nothing on the wire.
// While the order of an expiry and an ACK is open, the later of the two
// deadlines counts.
int gym_tx_tick(int si, uint64_t cycle, char *err) {
  tx_t *t = &tx[si];
  uint64_t want;
  if (!tx_overdue(t, cycle)) return 0;
  if (t->expiry_unsure && !tx_overdue(&tx_expired[si], cycle)) return 0;
  want = us_to_cycles(tx_rto_us(t));
  t->expiry_reported = 1;
  if (t->retries >= t->retry_limit && t->retry_limit > 0) return 0;
  return ERR("session %d: no retransmission %llu cycles after the timer start, model RTO %llu "
             "cycles (SRTT %lld us, RTTVAR %lld us, backoff %d)", si,
             (unsigned long long)(cycle - t->timer_start), (unsigned long long)want,
             (long long)(t->srtt8 >> 3), (long long)(t->rttvar4 >> 2), t->backoff);
}

int64_t gym_tx_query(int si, int what) {
  tx_t *t = &tx[si];
  switch (what) {
    case GYM_TX_CWND:                return t->cwnd;
    case GYM_TX_SSTHRESH:            return t->ssthresh;
    case GYM_TX_SRTT_US:             return t->srtt8 >> 3;
    case GYM_TX_RTTVAR_US:           return t->rttvar4 >> 2;
    case GYM_TX_RTO_US:              return (int64_t)tx_rto_us(t);
    case GYM_TX_TIMEOUTS:            return t->timeouts;
    case GYM_TX_FAST_RTX:            return t->fast_rtx;
    case GYM_TX_SAMPLES:             return t->samples;
    case GYM_TX_LAST_TIMEOUT_CYCLES: return (int64_t)t->last_timeout_cycles;
    case GYM_TX_LAST_TIMEOUT_WANT:   return (int64_t)t->last_timeout_want;
    case GYM_TX_RETRANSMITS:         return t->retransmits;
    case GYM_TX_NEW_SEGS:            return t->new_segs;
    case GYM_TX_IN_FLIGHT:           return t->max - t->una;
    case GYM_TX_SMSS:                return t->smss;
    case GYM_TX_MAX_IN_FLIGHT:       return t->max_in_flight;
    case GYM_TX_FR_END_CYCLE:        return (int64_t)t->fr_end;
    case GYM_TX_TIMER_DUE:
      return t->timer_on ? (int64_t)(t->timer_start + us_to_cycles(tx_rto_us(t))) : -1;
    default:                         return 0;
  }
}

void gym_set_cwnd_floor(int si, uint32_t bytes) { m.s[si].cwnd_floor = bytes; }

// ---- Reconnect ----------------------------------------------------------------------

// A commit to a CLOSED session loads the ISS. F and M of the last commit
// apply from the next wait.
void gym_recon_commit(int si, int closed, uint32_t iss, uint32_t first_ms, uint32_t max_ms) {
  sess_t *s = &m.s[si];
  if (closed) {
    s->iss = iss;
    s->rc_iss = iss;
  }
  s->rc_first = first_ms;
  s->rc_max = max_ms;
}

void gym_recon_open_cmd(int si) {
  m.s[si].rc_armed = 1;
  m.s[si].rc_last_wait = 0;
}

void gym_recon_live(int si) { m.s[si].rc_last_wait = 0; }
void gym_recon_disarm(int si) { m.s[si].rc_armed = 0; }
int gym_recon_armed(int si) { return m.s[si].rc_armed && m.s[si].rc_first != 0; }

// A lost connection reaches CLOSED: returns the wait in ms, or 0 when the
// session is not reopened. The first wait is F and each later one doubles,
// up to the larger of F and M, and every wait moves the ISS on by one step.
uint32_t gym_recon_loss(int si) {
  sess_t *s = &m.s[si];
  uint32_t cap, w;
  if (!s->rc_armed || s->rc_first == 0) return 0;
  cap = s->rc_max > s->rc_first ? s->rc_max : s->rc_first;
  w = s->rc_last_wait == 0 ? s->rc_first : 2 * s->rc_last_wait;
  if (w > cap) w = cap;
  s->rc_last_wait = w;
  s->rc_iss += GYM_RECONNECT_ISS_STEP;
  return w;
}

uint32_t gym_recon_iss(int si) { return m.s[si].rc_iss; }

// ---- Sequenced venue messages delivered since reset ----------------------------------

int gym_seq_log_count(int si) { return m.s[si].seq_log_count; }

const uint8_t *gym_seq_log_msg(int si, int k, int *len) {
  sess_t *s = &m.s[si];
  if (k < 0 || k >= s->seq_log_count) {
    *len = 0;
    return NULL;
  }
  *len = s->seq_log[k].len;
  return s->seq_log[k].msg;
}
