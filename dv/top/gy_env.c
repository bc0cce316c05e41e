// =============================================================================
// gy_env.c : Testbench environment over DPI-C
// =============================================================================

#define _GNU_SOURCE
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gy_model.h"
#include "gy_net.h"
#include "gy_pcs.h"
#include "gy_peer.h"
#include "gy_strategy.h"

// ---- Command and query codes, shared with tb_dpi.svh ---------------------------------

typedef enum {
#include "gy_env_peer_cmd.def"
  PEER_CMD_COUNT
} gy_env_peer_cmd_t;

typedef enum {
#include "gy_env_peer_query.def"
  PEER_QUERY_COUNT
} gy_env_peer_query_t;

typedef enum {
#include "gy_env_model_query.def"
  MODEL_QUERY_COUNT
} gy_env_model_query_t;

typedef enum {
#include "gy_env_seg_flag.def"
  SEG_FLAG_END
} gy_env_seg_flag_t;

#define HIST        64
#define RX_LATENCY  5
#define COMMIT_MAX  8
#define MAX_ALLOWED 16
#define DRAIN_SEG_MAX 1464

typedef long long          sv_long;
typedef unsigned long long sv_ulong;

// ---- State ------------------------------------------------------------------------

typedef struct {
  int      valid;
  int      port;
  int      session;
  uint32_t stream_off;
  int      pay_off;
  int      pay_len;
  int      corrupt;
  int      mac_fault;
  int      csum_bad;
  int      discard;
  int      conn;
  uint64_t start_cycle;
  int      start_lane;
  uint64_t term_cycle;
  int      terminated;
  int      pcap_index;
  int      seg_delivered;
  int      has_ack;
  uint32_t ack;
  uint32_t right;
  uint32_t seq;
  int      tcp_flags;
  int      bad_ip;
  uint64_t first_cycle;
} frame_meta_t;

// Store model events, replayed in cycle order once every observation they
// need (the live delivery of a frame, the end of a drained run) is in
typedef enum { EV_BEGIN = 0, EV_BYTES, EV_OTHER } ev_rank_t;
typedef enum {
  EV_K_BEGIN = 0, EV_K_BYTES, EV_K_VERDICT, EV_K_DRAIN_START, EV_K_DRAIN_END, EV_K_OPEN,
  EV_K_RESET
} ev_kind_t;

typedef struct {
  uint64_t stamp;
  int      rank;
  uint64_t order;
  int      kind;
  int      session;
  uint64_t id;
  uint32_t a;
  uint32_t b;
  uint32_t a_max;      // ranges of a drained segment end among duplicates
  uint32_t b_max;
  int      flag;
} store_ev_t;

// Longest frame (1,522 bytes, 191 cycles) and its mark 8 cycles after the
// terminate, with room to spare
#define STORE_LAG 256

// First bytes the engine sent at each sequence number of a session, for
// the check of every later retransmission
#define SENT_RING 16384

typedef struct {
  int      open;
  uint32_t hi;
  uint8_t  byte[SENT_RING];
  int      fin;
  int      compared;
  int      killed_frames;
} sent_t;

typedef struct {
  uint64_t cycle;
  gypcs_rx_beat_t beat;
} hist_t;

typedef struct {
  int      open;
  int      drained;
  uint64_t frame_id;
  int      bytes;
  int      transfers;
  int      placed;      // a drained segment's lanes are known
  int64_t  group_off;   // stream offset of lane 0 of the next drained transfer
  uint32_t start_min;   // where a drained segment may start
  uint32_t start_max;
  uint32_t anchor;      // stream offset of the byte that placed it
} dec_seg_t;

// Drained segments since the last known position of a session, whose end
// events still wait for the store model, oldest first. A kept byte that
// places a later segment narrows where each of them ended.
#define DRAIN_CHAIN 32

typedef struct {
  uint64_t order;
  int      transfers;
  int      placed;
} drain_link_t;

typedef struct {
  int      port;
  int      session;
  uint64_t clid;
  uint64_t start_cycle;
  int      start_lane;
  int      killed;
  int      vlan;
  int      msg_len;
  uint8_t  msg[256];
} tx_order_t;

typedef struct {
  uint8_t  data[GY_FRAME_MAX];
  int      len;
  int      port;
  int      reason;
} host_frame_t;

typedef struct {
  char     outcome[16];
  int      reason;
  uint8_t  data[GY_FRAME_MAX];
  int      len;
} rx_case_t;

static struct {
  int          small;
  int          ports;
  uint64_t     seed;
  char         test[96];
  char         outdir[512];
  int          errors;
  int          max_errors_printed;
  uint64_t     cycle;
  gym_ts_t     time0;
  int          in_reset;
  uint64_t     ready_cycle;

  hist_t       hist[GYPCS_PORTS][HIST];
  frame_meta_t *frames;
  uint64_t     frame_cap;
  dec_seg_t    seg[GYPCS_PORTS];
  drain_link_t chain[GYM_SESSIONS][DRAIN_CHAIN];
  int          chain_count[GYM_SESSIONS];

  tx_order_t  *orders;
  int          order_count;
  int          order_cap;
  uint64_t     last_tx_start[GYPCS_PORTS];
  int          last_tx_lane[GYPCS_PORTS];
  int          tx_good[GYPCS_PORTS];
  int          tx_killed[GYPCS_PORTS];

  host_frame_t host_tx[64];
  int          host_tx_head;
  int          host_tx_tail;
  int          host_tx_pos;
  int          host_tx_valid;
  host_frame_t host_wire[64];
  int          host_wire_count;
  host_frame_t host_rx_expect[64];
  int          host_rx_expect_count;
  uint8_t      host_rx_buf[GY_FRAME_MAX + 16];
  int          host_rx_len;
  int          host_rx_frames;

  rx_case_t   *cases;
  int          case_count;

  FILE        *pcap;
  int          pcap_count;
  // received frame waiting for its terminate, per port
  uint8_t      pcap_rx_data[GYPCS_PORTS][GY_FRAME_MAX];
  int          pcap_rx_len[GYPCS_PORTS];
  uint64_t     pcap_rx_id[GYPCS_PORTS];
  int          pcap_rx_bad[GYPCS_PORTS];
  uint64_t     pcap_rx_cycle[GYPCS_PORTS];
  int          pcap_bad[4096];
  int          pcap_bad_count;

  // measurements
  int          lat_min;
  int          lat_max;
  uint64_t     lat_bytes;
  int          commit_min;
  int          commit_max;
  int          commit_count;
  int          kill_count;
  int          ts_checked;
  int          three_ends;
  int          rx_good_sent[GYPCS_PORTS];
  int          rx_fcs_sent[GYPCS_PORTS];
  int          rx_err_sent[GYPCS_PORTS];
  int          drained_bytes;
  int          drained_runs;
  int          drain_anchors;
  int          no_drain;
  int          dec_segments;
  int          rx_trace;
  uint64_t     seg_start_at[GYM_SESSIONS];
  uint64_t     seg_term_at[GYM_SESSIONS];

  sent_t      *sent[GYM_SESSIONS];

  store_ev_t  *ev;
  int          ev_count;
  int          ev_cap;
  uint64_t     ev_order;
  uint64_t    *verdict_due;
  int          verdict_count;
  int          verdict_cap;
} env;

// ---- Errors -----------------------------------------------------------------------

void gy_env_error(const char *text) {
  env.errors++;
  if (env.max_errors_printed++ < 40)
    printf("ERROR [cycle %llu] %s\n", (unsigned long long)env.cycle, text);
}

static void env_errf(const char *fmt, ...) {
  char text[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof(text), fmt, ap);
  va_end(ap);
  gy_env_error(text);
}

int gy_env_errors(void) { return env.errors; }

// ---- Time -------------------------------------------------------------------------

// 2.56 ns per cycle is 167772.16 units of 2^-16 ns, so the time of a cycle is
// computed from the cycle number and never accumulates rounding.
static void time_at(uint64_t cycle, gym_ts_t *t) {
  uint64_t units = cycle * 16777216ull / 100ull;
  gym_ts_add(&env.time0, (uint32_t)(units >> 16) % 1000000000u, (uint32_t)(units & 0xFFFF), t);
  t->sec += (units >> 16) / 1000000000u;
}

void gy_env_time(sv_long cycle, sv_long *sec, int *ns, int *frac) {
  gym_ts_t t;
  time_at((uint64_t)cycle, &t);
  *sec = (sv_long)t.sec;
  *ns = (int)t.ns;
  *frac = (int)t.frac;
}

// ---- Frame table ------------------------------------------------------------------

static frame_meta_t *meta(uint64_t id) {
  if (id >= env.frame_cap) {
    uint64_t cap = env.frame_cap ? env.frame_cap : 1024;
    while (cap <= id) cap *= 2;
    env.frames = realloc(env.frames, sizeof(frame_meta_t) * cap);
    memset(env.frames + env.frame_cap, 0, sizeof(frame_meta_t) * (cap - env.frame_cap));
    env.frame_cap = cap;
  }
  return &env.frames[id];
}

// ---- Store model events --------------------------------------------------------------

static store_ev_t *ev_push(uint64_t stamp, int rank, int kind, int session, uint64_t id,
                           uint32_t a, uint32_t b, int flag) {
  store_ev_t e;
  int i;
  if (env.ev_count == env.ev_cap) {
    env.ev_cap = env.ev_cap ? env.ev_cap * 2 : 1024;
    env.ev = realloc(env.ev, sizeof(store_ev_t) * (size_t)env.ev_cap);
  }
  e.stamp = stamp;
  e.rank = rank;
  e.order = env.ev_order++;
  e.kind = kind;
  e.session = session;
  e.id = id;
  e.a = a;
  e.b = b;
  e.a_max = a;
  e.b_max = b;
  e.flag = flag;
  for (i = env.ev_count; i > 0; i--) {
    store_ev_t *q = &env.ev[i - 1];
    if (q->stamp < stamp || (q->stamp == stamp && q->rank <= rank)) break;
  }
  memmove(env.ev + i + 1, env.ev + i, sizeof(store_ev_t) * (size_t)(env.ev_count - i));
  env.ev[i] = e;
  env.ev_count++;
  return &env.ev[i];
}

static void ev_run(const store_ev_t *e) {
  char err[GYM_ERR_LEN];
  frame_meta_t *fm;
  int outcome;
  switch (e->kind) {
    case EV_K_OPEN:
      gym_rx_port(e->session, e->flag);
      gym_rx_open(e->session, e->a, (int)e->b);
      break;
    case EV_K_RESET:
      gym_rx_reset(e->session, e->stamp);
      break;
    case EV_K_BEGIN:
      fm = meta(e->id);
      if (gym_rx_begin(fm->session, e->id, fm->start_cycle, fm->first_cycle, fm->stream_off,
                       (uint32_t)fm->pay_len, fm->seg_delivered, fm->bad_ip, err))
        gy_env_error(err);
      break;
    case EV_K_BYTES:
      gym_rx_bytes(e->id, e->stamp, e->a, e->b);
      break;
    case EV_K_VERDICT:
      fm = meta(e->id);
      outcome = gym_rx_verdict(e->id, fm->session, e->stamp, fm->stream_off,
                               (uint32_t)fm->pay_len, fm->seg_delivered, fm->mac_fault,
                               fm->csum_bad);
      // GY_RX_TRACE in the environment lists every segment as the model takes it
      if (env.rx_trace)
        printf("RXSEG port %d start %llu lane %d term %llu session %d offset %u length %d "
               "model_rcv_nxt %u outcome %d runs %d held %u blocks %d outcomes %d\n",
               fm->port, (unsigned long long)fm->start_cycle, fm->start_lane,
               (unsigned long long)fm->term_cycle, fm->session, fm->stream_off, fm->pay_len,
               gym_rx_nxt(fm->session), outcome, gym_rx_runs(fm->session),
               gym_rx_held(fm->session), gym_rx_blocks_used(), gym_rx_outcomes());
      break;
    case EV_K_DRAIN_START:
      if (env.rx_trace)
        printf("RXDRAIN session %d under way from %llu\n", e->session,
               (unsigned long long)e->stamp);
      gym_rx_drain_start(e->session, e->stamp);
      break;
    case EV_K_DRAIN_END:
      if (env.rx_trace)
        printf("RXDRAIN session %d offsets %u-%u to %u-%u last transfer %llu%s\n", e->session,
               e->a, e->a_max, e->b, e->b_max, (unsigned long long)e->id,
               e->flag ? " killed" : "");
      if (gym_rx_drain_range(e->session, e->a, e->a_max, e->b, e->b_max, e->id, e->flag, err))
        gy_env_error(err);
      break;
    default:
      break;
  }
}

// Frames whose live delivery is known become BEGIN and VERDICT events, and
// events old enough are replayed. A flush replays all.
static void ev_step(uint64_t cycle, int flush) {
  int i, k = 0;
  for (i = 0; i < env.verdict_count; i++) {
    frame_meta_t *fm = meta(env.verdict_due[i]);
    if (!flush && cycle < fm->term_cycle + 9) {
      env.verdict_due[k++] = env.verdict_due[i];
      continue;
    }
    ev_push(fm->first_cycle ? fm->first_cycle : fm->term_cycle, EV_BEGIN, EV_K_BEGIN,
            fm->session, env.verdict_due[i], 0, 0, 0);
    ev_push(fm->term_cycle + 3, EV_OTHER, EV_K_VERDICT, fm->session, env.verdict_due[i], 0, 0, 0);
  }
  env.verdict_count = k;
  for (k = 0; k < env.ev_count && (flush || env.ev[k].stamp + STORE_LAG <= cycle); k++)
    ev_run(&env.ev[k]);
  if (cycle > STORE_LAG) gym_rx_advance(flush ? cycle : cycle - STORE_LAG);
  if (k) {
    memmove(env.ev, env.ev + k, sizeof(store_ev_t) * (size_t)(env.ev_count - k));
    env.ev_count -= k;
  }
}

void gy_env_store_flush(void) { ev_step(env.cycle, 1); }

static int session_of(int port, const gy_parsed_t *p, int from_engine) {
  int i;
  for (i = 0; i < GYP_SESSIONS; i++) {
    gyp_sess_t *s = gyp_sess(i);
    if (!s->configured || s->cfg.port != port) continue;
    if (from_engine && p->src_ip == s->cfg.eng_ip && p->dst_ip == s->cfg.ven_ip &&
        p->src_port == s->cfg.eng_port && p->dst_port == s->cfg.ven_port)
      return i;
    if (!from_engine && p->dst_ip == s->cfg.eng_ip && p->src_ip == s->cfg.ven_ip &&
        p->dst_port == s->cfg.eng_port && p->src_port == s->cfg.ven_port)
      return i;
  }
  return -1;
}

// ---- Hooks from the peer ----------------------------------------------------------

static void hook_conn_open(int s) {
  gyp_sess_t *p = gyp_sess(s);
  env.chain_count[s] = 0;
  gym_conn_open(s);
  gym_rx_accept_open(s, p->cfg.iss + 1, p->cfg.eng_wscale);
  ev_push(env.cycle, EV_OTHER, EV_K_RESET, s, 0, 0, 0, 0);
  ev_push(env.cycle, EV_OTHER, EV_K_OPEN, s, 0, p->cfg.iss + 1, (uint32_t)p->cfg.eng_wscale,
          p->cfg.port);
}

static void hook_venue_append(int s, const uint8_t *b, int n) { gym_venue_append(s, b, n); }


static void hook_engine_seg(int s, uint32_t seq, uint32_t len, int syn, int fin, int rst) {
  char err[GYM_ERR_LEN];
  if (syn) {
    gym_tcp_open(s, seq);
    return;
  }
  if (gym_tcp_engine_seg(s, seq, len, syn, fin, rst, err)) gy_env_error(err);
}

// ---- Transmit frames from the engine ------------------------------------------------

static void log_order(int port, int s, const gypcs_tx_frame_t *w, const gy_parsed_t *p) {
  tx_order_t *o;
  const uint8_t *m = w->data + p->pay_off;
  if (p->pay_len < 11) return;
  if (m[2] != GYM_MSG_NEW_ORDER && m[2] != GYM_MSG_CANCEL && m[2] != GYM_MSG_REPLACE) return;
  if (env.order_count == env.order_cap) {
    env.order_cap = env.order_cap ? env.order_cap * 2 : 128;
    env.orders = realloc(env.orders, sizeof(tx_order_t) * env.order_cap);
  }
  o = &env.orders[env.order_count++];
  o->port = port;
  o->session = s;
  o->clid = gy_get64(m + 3);
  o->start_cycle = w->start_cycle;
  o->start_lane = w->start_lane;
  o->killed = w->killed;
  o->vlan = p->vlan;
  o->msg_len = p->pay_len < 256 ? p->pay_len : 256;
  memcpy(o->msg, m, o->msg_len);
}

// Send-side invariants on every good frame of a session: the model checks
// the send limit and the timers, and every byte sent again must equal the
// byte first sent at its sequence number, so an aborted frame that reached
// the retransmit store shows up in the retransmission that reads it.
static void tx_invariants(int s, const gypcs_tx_frame_t *w, const gy_parsed_t *p) {
  char err[GYM_ERR_LEN];
  sent_t *t;
  const uint8_t *pay = w->data + p->pay_off;
  int syn = (p->flags & GY_TCP_SYN) != 0;
  int rst = (p->flags & GY_TCP_RST) != 0;
  int fin = (p->flags & GY_TCP_FIN) != 0;
  int i;

  if (gym_tx_seg(s, w->start_cycle, p->seq, (uint32_t)p->pay_len, syn, fin, rst, err))
    gy_env_error(err);
  if (!env.sent[s]) env.sent[s] = calloc(1, sizeof(sent_t));
  t = env.sent[s];
  if (syn) {
    t->open = 1;
    t->fin = 0;
    t->hi = p->seq + 1;
    return;
  }
  if (fin) t->fin = 1;
  // a pure ACK carries SND.NXT, so an aborted frame that consumed sequence
  // space shows here; a keepalive sits one below
  if (t->open && !rst && !fin && !t->fin && p->pay_len == 0 && p->seq != t->hi &&
      p->seq != t->hi - 1)
    env_errf("session %d: pure ACK at sequence %u, %u sent so far", s, p->seq, t->hi);
  if (!t->open || rst || p->pay_len == 0) return;
  // keepalive and zero-window probe bytes are not data
  if (p->pay_len == 1 && gy_seq_lt(p->seq, t->hi)) return;
  if (gy_seq_gt(p->seq, t->hi)) {
    env_errf("session %d: segment at %u leaves a gap after %u", s, p->seq, t->hi);
    t->hi = p->seq;
  }
  for (i = 0; i < p->pay_len; i++) {
    uint32_t q = p->seq + (uint32_t)i;
    if (gy_seq_lt(q, t->hi)) {
      if ((uint32_t)(t->hi - q) > SENT_RING) continue;
      t->compared++;
      if (t->byte[q % SENT_RING] != pay[i]) {
        env_errf("session %d: byte at sequence %u sent again as %02x, first sent as %02x", s, q,
                 pay[i], t->byte[q % SENT_RING]);
        return;
      }
    } else {
      t->byte[q % SENT_RING] = pay[i];
      t->hi = q + 1;
    }
  }
}

static void on_tx_frame(int port, const gypcs_tx_frame_t *w) {
  gy_parsed_t p;
  int s = -1, len = w->len - 4, i;

  env.last_tx_start[port] = w->start_cycle;
  env.last_tx_lane[port] = w->start_lane;
  if (!w->preamble_ok) env_errf("port %d: transmit preamble wrong at cycle %llu", port,
                                (unsigned long long)w->start_cycle);
  if (env.in_reset) return;
  if (len > 0 && gy_parse(w->data, len, &p) > 0 && p.is_tcp) s = session_of(port, &p, 1);

  if (w->killed) {
    env.tx_killed[port]++;
    if (s >= 0) {
      log_order(port, s, w, &p);
      if (env.sent[s]) env.sent[s]->killed_frames++;
    }
    return;
  }
  env.tx_good[port]++;
  if (!w->fcs_ok) env_errf("port %d: transmit frame at cycle %llu has a bad FCS", port,
                           (unsigned long long)w->start_cycle);
  if (w->len < 64) env_errf("port %d: transmit frame of %d bytes", port, w->len);
  if (env.pcap) {
    gypcs_pcap_write(env.pcap, w->start_cycle, w->data, len);
    env.pcap_count++;
  }

  // host frames leave unchanged
  for (i = 0; i < env.host_wire_count; i++) {
    host_frame_t *h = &env.host_wire[i];
    int want = h->len < 60 ? 60 : h->len;
    if (h->port != port) continue;
    if (len == want && memcmp(w->data, h->data, h->len) == 0) {
      memmove(h, h + 1, sizeof(host_frame_t) * (env.host_wire_count - i - 1));
      env.host_wire_count--;
      return;
    }
  }
  if (s >= 0) log_order(port, s, w, &p);
  if (s >= 0) tx_invariants(s, w, &p);
  gyp_rx_frame(port, w->data, len, env.cycle);
}

// ---- Init and reset ---------------------------------------------------------------

void gy_env_init(int small, int seed, const char *test, const char *outdir) {
  gyp_hooks_t h;
  char path[700];
  memset(&env, 0, sizeof(env));
  env.rx_trace = getenv("GY_RX_TRACE") != NULL;
  env.small = small;
  env.ports = small ? 1 : 2;
  env.seed = (uint64_t)seed;
  snprintf(env.test, sizeof(env.test), "%s", test);
  snprintf(env.outdir, sizeof(env.outdir), "%s", outdir);
  env.time0.sec = 0x123456789Aull;
  env.time0.ns = 999990000u;
  env.time0.frac = 0x8000;
  env.lat_min = 1 << 30;
  env.commit_min = 1 << 30;
  env.commit_max = -1;
  env.lat_max = -1;

  memset(&h, 0, sizeof(h));
  h.conn_open = hook_conn_open;
  h.venue_append = hook_venue_append;
  h.engine_seg = hook_engine_seg;
  h.error = gy_env_error;
  gym_init(small);
  gyp_init((uint64_t)seed, &h);
  gys_init(gy_env_error);
  gypcs_init((uint64_t)seed, on_tx_frame, gy_env_error);
  snprintf(path, sizeof(path), "%s/%s.pcap", outdir, test);
  env.pcap = gypcs_pcap_open(path);
  if (!env.pcap) env_errf("cannot open %s", path);
}

// rst_n asserted: the engine loses every connection and the frames it holds
void gy_env_reset(sv_long cycle, int asserted) {
  env.cycle = (uint64_t)cycle;
  env.in_reset = asserted;
  if (!asserted) return;
  env.ready_cycle = 0;
  gym_reset();
  gym_tx_reset();
  for (int i = 0; i < GYM_SESSIONS; i++)
    if (env.sent[i]) env.sent[i]->open = 0;
  gyp_reset();
  gys_reset();
  gypcs_reset();
  memset(env.seg, 0, sizeof(env.seg));
  env.ev_count = 0;
  env.verdict_count = 0;
  env.host_tx_head = env.host_tx_tail = env.host_tx_pos = 0;
  env.host_tx_valid = 0;
  env.host_wire_count = 0;
  env.host_rx_len = 0;
}

void gy_env_ready(sv_long cycle) { env.ready_cycle = (uint64_t)cycle; }

void gy_env_no_drain(int on) { env.no_drain = on; }

// ---- Per-cycle XGMII ----------------------------------------------------------------

void gy_env_tick(sv_long cycle) {
  char err[GYM_ERR_LEN];
  int s;
  env.cycle = (uint64_t)cycle;
  gyp_tick((uint64_t)cycle);
  if (env.in_reset) return;
  ev_step((uint64_t)cycle, 0);
  for (s = 0; s < gym_sessions(); s++)
    if (gym_tx_tick(s, (uint64_t)cycle, err)) gy_env_error(err);
}

// Writes the received frame of a port that waits for the capture
static void pcap_rx_flush(int port) {
  frame_meta_t *fm;
  if (!env.pcap || env.pcap_rx_len[port] == 0) return;
  gypcs_pcap_write(env.pcap, env.pcap_rx_cycle[port], env.pcap_rx_data[port],
                   env.pcap_rx_len[port]);
  fm = meta(env.pcap_rx_id[port]);
  fm->pcap_index = ++env.pcap_count;
  if (env.pcap_rx_bad[port] && env.pcap_bad_count < 4096)
    env.pcap_bad[env.pcap_bad_count++] = fm->pcap_index;
  env.pcap_rx_len[port] = 0;
}

void gy_env_rx(int port, sv_long cycle, sv_ulong *data, int *ctrl) {
  hist_t *h = &env.hist[port][(uint64_t)cycle % HIST];
  gypcs_rx_beat_t *b = &h->beat;
  frame_meta_t *fm;
  gypcs_rx_beat(port, (uint64_t)cycle, b);
  h->cycle = (uint64_t)cycle;
  if (b->start_lane >= 0) {
    const gyp_frame_t *f = gypcs_rx_frame(port);
    fm = meta(b->start_id);
    memset(fm, 0, sizeof(*fm));
    fm->valid = 1;
    fm->port = port;
    fm->session = f->session;
    fm->stream_off = f->stream_off;
    fm->pay_off = f->pay_off;
    fm->pay_len = f->pay_len;
    fm->corrupt = f->bad_fcs || f->bad_tcp_csum || f->err_char || f->bad_ip_csum;
    fm->mac_fault = f->bad_fcs || f->err_char;
    fm->csum_bad = f->bad_tcp_csum || f->bad_ip_csum;
    fm->bad_ip = f->bad_ip_csum;
    fm->has_ack = f->has_ack;
    fm->ack = f->ack;
    fm->right = f->right;
    fm->seq = f->seq;
    {
      gy_parsed_t hp;
      fm->tcp_flags = (gy_parse(f->data, f->len, &hp) > 0 && hp.is_tcp) ? hp.flags : 0;
    }
    // Data that fails the ACK check of RFC 9293, section 3.10.7.4, must be
    // dropped, so the model takes it as a frame with a MAC fault.
    if (f->session >= 0 && f->pay_len > 0 && !(fm->tcp_flags & (GY_TCP_SYN | GY_TCP_RST)) &&
        !gym_tcp_ack_acceptable(f->session, f->has_ack, f->ack)) {
      fm->corrupt = 1;
      fm->mac_fault = 1;
    }
    fm->discard = env.in_reset || env.ready_cycle == 0;
    fm->start_cycle = (uint64_t)cycle;
    fm->start_lane = b->start_lane;
    if (f->session >= 0) env.seg_start_at[f->session] = (uint64_t)cycle;
    fm->conn = f->session >= 0 ? gyp_sess(f->session)->conns : 0;
    if (!fm->discard) {
      if (f->err_char) env.rx_err_sent[port]++;
      else if (f->bad_fcs) env.rx_fcs_sent[port]++;
      else env.rx_good_sent[port]++;
    }
    // A received frame goes into the capture once it has fully arrived, with
    // the time of its start, as a transmitted frame does. An ACK that the
    // engine sends while a segment is still arriving then precedes it, as
    // it must, because the engine cannot have acted on that segment.
    if (env.pcap) {
      // the previous frame's terminate can share this beat
      pcap_rx_flush(port);
      memcpy(env.pcap_rx_data[port], f->data, (size_t)f->len);
      env.pcap_rx_len[port] = f->len;
      env.pcap_rx_id[port] = b->start_id;
      env.pcap_rx_cycle[port] = (uint64_t)cycle;
      // frames outside the sessions are the test's own malformed cases
      env.pcap_rx_bad[port] = f->bad_tcp_csum || f->bad_ip_csum || f->session < 0;
    }
  }
  // payload bytes of the beat, per frame, for the store's block takes
  {
    int lane, k;
    for (lane = 0; lane < 8; lane++) {
      uint64_t id = b->lane_id[lane];
      int idx = b->lane_idx[lane], lo = 1 << 30, hi = -1;
      if (!id || idx < 0) continue;
      for (k = 0; k < lane; k++)
        if (b->lane_id[k] == id && b->lane_idx[k] >= 0) break;
      if (k < lane) continue;
      fm = meta(id);
      if (!fm->valid || fm->session < 0 || fm->discard) continue;
      for (k = lane; k < 8; k++) {
        int x = b->lane_idx[k] - fm->pay_off;
        if (b->lane_id[k] != id || b->lane_idx[k] < 0 || x < 0 || x >= fm->pay_len) continue;
        if (x < lo) lo = x;
        if (x > hi) hi = x;
      }
      if (hi < 0) continue;
      if (!fm->first_cycle) fm->first_cycle = (uint64_t)cycle;
      ev_push((uint64_t)cycle, EV_BYTES, EV_K_BYTES, fm->session, id, fm->stream_off + (uint32_t)lo,
              fm->stream_off + (uint32_t)hi + 1, 0);
    }
  }
  if (b->term_lane >= 0) {
    int taken;
    fm = meta(b->term_id);
    fm->term_cycle = (uint64_t)cycle;
    fm->terminated = 1;
    if (fm->valid && fm->session >= 0) env.seg_term_at[fm->session] = (uint64_t)cycle;
    if (env.pcap_rx_id[port] == b->term_id) pcap_rx_flush(port);
    taken = fm->valid && fm->session >= 0 && !fm->corrupt && !fm->discard;
    // An RST that the model does not accept is ignored whole, its ACK and
    // window included.
    if (taken && (fm->tcp_flags & GY_TCP_RST))
      taken = gym_rst_accept(fm->session, fm->seq, (fm->tcp_flags & GY_TCP_ACK) != 0, fm->ack);
    // the model takes the venue's ACK and window once the frame has reached
    // the engine, not when the peer builds it
    if (taken && fm->has_ack && !(fm->tcp_flags & GY_TCP_RST))
      gym_tcp_peer_ack(fm->session, fm->ack, fm->right);
    if (fm->valid && fm->session >= 0 && !fm->discard &&
        fm->conn == gyp_sess(fm->session)->conns) {
      if (!fm->corrupt) gym_rx_accept_seg(fm->session, fm->stream_off, (uint32_t)fm->pay_len);
      if (env.verdict_count == env.verdict_cap) {
        env.verdict_cap = env.verdict_cap ? env.verdict_cap * 2 : 64;
        env.verdict_due = realloc(env.verdict_due, sizeof(uint64_t) * (size_t)env.verdict_cap);
      }
      env.verdict_due[env.verdict_count++] = b->term_id;
    }
    if (taken && (fm->tcp_flags & GY_TCP_FIN))
      gym_rx_fin(fm->session, fm->seq + (uint32_t)fm->pay_len);
    if (taken && fm->has_ack)
      gym_tx_ack(fm->session, (uint64_t)cycle, fm->ack, fm->right, (uint32_t)fm->pay_len,
                 (fm->tcp_flags & GY_TCP_SYN) != 0, (fm->tcp_flags & GY_TCP_FIN) != 0,
                 (fm->tcp_flags & GY_TCP_RST) != 0, gyp_sess(fm->session)->cfg.mss);
  }
  *data = b->data;
  *ctrl = b->ctrl;
}

void gy_env_tx(int port, sv_long cycle, sv_ulong data, int ctrl) {
  env.cycle = (uint64_t)cycle;
  gypcs_tx_beat(port, (uint64_t)cycle, data, (uint8_t)ctrl);
}

// ---- Decoded stream -----------------------------------------------------------------

// Cycles back to the most recent receive beat in which a lane carried a
// payload byte of the session, for the report of a misplaced byte
static int find_rx(int port, uint64_t cycle, int lane, int session) {
  int k;
  for (k = 1; k < HIST; k++) {
    hist_t *h;
    frame_meta_t *fm;
    uint64_t id;
    int idx;
    if (cycle < (uint64_t)k) break;
    h = &env.hist[port][(cycle - k) % HIST];
    if (h->cycle != cycle - k) break;
    id = h->beat.lane_id[lane];
    idx = h->beat.lane_idx[lane];
    if (!id || idx < 0) continue;
    fm = meta(id);
    if (!fm->valid || fm->session != session) continue;
    if (idx < fm->pay_off || idx >= fm->pay_off + fm->pay_len) continue;
    return k;
  }
  return -1;
}

// A drained transfer is selected 4 cycles before it is decoded, and only in
// a free cycle (Interface Specification, section 4.9.2), so never while a
// matched frame holds the port. The frame holds it up to its verdict, 3
// cycles after its terminate, and from at latest 11 cycles after its start.
static void drain_free_check(int port, uint64_t cycle, int session) {
  int k;
  for (k = 15; k < HIST && (uint64_t)k <= cycle; k++) {
    hist_t *h = &env.hist[port][(cycle - k) % HIST];
    frame_meta_t *fm;
    if (h->cycle != cycle - k) break;
    if (h->beat.start_lane >= 0) {
      fm = meta(h->beat.start_id);
      if (fm->valid && fm->session >= 0 && !fm->discard &&
          (!fm->terminated || fm->term_cycle + 3 >= cycle - 4))
        env_errf("port %d session %d: drained transfer selected while a frame of session %d "
                 "holds the port", port, session, fm->session);
    }
  }
}

// Drained transfers hold one 8-byte group of sequence space, each byte in
// lane SEQ mod 8, and close on a data transfer unless a session reset kills
// the run, whose mark then comes on a null transfer.
// A replayed duplicate clears its lanes anywhere in a run, so the model
// checks TKEEP lane by lane.
static void drained_transfer_check(int port, int session, sv_long ts_sec, int ts_ns,
                                   int ts_frac) {
  if (ts_sec || ts_ns || ts_frac)
    env_errf("port %d session %d: drained transfer with a timestamp", port, session);
}

// Stream offset of lane 0 of the 8-byte group of sequence space that holds
// an offset, align being the lane of offset 0
static int64_t group_of(int align, int64_t off) { return off - ((align + off) & 7); }

// Among replayed duplicates a drained segment's start is not seen at the
// ports. Its first kept byte must be the next byte the deframer delivers,
// which places the segment, and the segment must then start in the range.
static void drained_anchor(int port, int session, dec_seg_t *g, int keep, int align) {
  uint32_t next;
  int64_t first;
  int lane = 0;
  while (!((keep >> lane) & 1)) lane++;
  next = gym_next_kept(session, align, lane);
  if ((int)((align + next) & 7) != lane)
    env_errf("port %d session %d: drained transfer keeps lane %d first, the next byte to "
             "deliver (stream offset %u) belongs in lane %d", port, session, lane, next,
             (int)((align + next) & 7));
  g->group_off = group_of(align, next);
  g->placed = 1;
  g->anchor = next;
  env.drain_anchors++;
  first = g->group_off - 8 * (int64_t)g->transfers;
  if (first < group_of(align, g->start_min) || first > group_of(align, g->start_max)) {
    env_errf("port %d session %d: drained segment placed by its kept byte at stream offset %u "
             "starts in the group at %lld, outside stream offsets %u to %u", port, session,
             next, (long long)first, g->start_min, g->start_max);
    return;
  }
  if (first > (int64_t)g->start_min) g->start_min = (uint32_t)first;
  if (first + 7 < (int64_t)g->start_max) g->start_max = (uint32_t)(first + 7);
}

static store_ev_t *ev_find(uint64_t order) {
  int i;
  for (i = 0; i < env.ev_count; i++)
    if (env.ev[i].order == order) return &env.ev[i];
  return NULL;
}

// The segment before the open one ended where the open one starts, in
// [lo, hi]. Each earlier segment that no kept byte placed started within
// one transfer's reach of where its N transfers can have ended, so the
// narrowing goes back until a placed segment or an end the store model has
// already taken.
static void drain_narrow(int port, int session, int align, int64_t lo, int64_t hi) {
  int k;
  for (k = env.chain_count[session] - 1; k >= 0; k--) {
    drain_link_t *l = &env.chain[session][k];
    store_ev_t *e = ev_find(l->order);
    int64_t n = l->transfers, a_lo, a_hi;
    if (!e) break;
    if (lo < (int64_t)e->b) lo = e->b;
    if (hi > (int64_t)e->b_max) hi = e->b_max;
    if (lo > hi) {
      env_errf("port %d session %d: no place among replayed duplicates fits the drained "
               "segments that end from %u to %u and the kept byte after them", port, session,
               e->b, e->b_max);
      return;
    }
    e->b = (uint32_t)lo;
    e->b_max = (uint32_t)hi;
    if (l->placed) break;
    a_lo = group_of(align, lo - 8 * n + 7);
    a_hi = n == 1 ? hi - 1 : group_of(align, hi - 8 * (n - 1)) + 7;
    lo = a_lo > (int64_t)e->a ? a_lo : (int64_t)e->a;
    hi = a_hi < (int64_t)e->a_max ? a_hi : (int64_t)e->a_max;
    e->a = (uint32_t)lo;
    e->a_max = (uint32_t)hi;
  }
}

// Where a committed drained segment ends. Its last transfer holds its group
// up to the end of the run, which only the store model knows, and among
// replayed duplicates no kept lane shows that end, nor whether a header
// ended the segment with a transfer of TKEEP zero (section 4.9.2). The
// deframer is moved over the bytes the segment certainly held, and the range
// up to the most it can have held is kept for the next segment.
static void drained_end_range(int port, int session, dec_seg_t *g, int align, uint32_t *least,
                              uint32_t *most) {
  char err[GYM_ERR_LEN];
  uint32_t next;
  int64_t lo, hi, done = gym_committed(session);
  if (g->placed) {
    lo = done;
    hi = g->group_off;
  } else {
    lo = group_of(align, g->start_min) + 8 * (int64_t)(g->transfers - 1);
    hi = group_of(align, g->start_max) + 8 * (int64_t)g->transfers;
  }
  // the first transfer of a segment is always selected, so it holds a byte
  if (g->transfers == 1 && lo < (int64_t)g->start_min + 1) lo = (int64_t)g->start_min + 1;
  if (lo < done) lo = done;
  next = gym_next_kept(session, align, -1);
  if (hi > (int64_t)next) hi = next;
  if (lo > hi) {
    env_errf("port %d session %d: drained segment of %d transfers reaches stream offset %lld, "
             "past the next byte to deliver at %u", port, session, g->transfers, (long long)lo,
             next);
    lo = hi;
  }
  if (gym_catch_up(session, (uint32_t)lo, (uint32_t)hi, align, err))
    env_errf("port %d: %s", port, err);
  *least = (uint32_t)lo;
  *most = (uint32_t)hi;
}

// Stream offset of the byte each lane of a live transfer holds, read from
// the receive lanes RX_LATENCY cycles earlier
static void live_lane_offsets(int port, uint64_t cycle, int session, int64_t *lane_off,
                              uint64_t *lane_frame) {
  hist_t *h;
  int lane;
  for (lane = 0; lane < 8; lane++) {
    lane_off[lane] = -1;
    lane_frame[lane] = 0;
  }
  if (cycle < RX_LATENCY) return;
  h = &env.hist[port][(cycle - RX_LATENCY) % HIST];
  if (h->cycle != cycle - RX_LATENCY) return;
  for (lane = 0; lane < 8; lane++) {
    uint64_t id = h->beat.lane_id[lane];
    int idx = h->beat.lane_idx[lane];
    frame_meta_t *fm;
    if (!id || idx < 0) continue;
    fm = meta(id);
    if (!fm->valid || fm->session != session || fm->discard) continue;
    if (fm->conn != gyp_sess(session)->conns) continue;
    if (idx < fm->pay_off || idx >= fm->pay_off + fm->pay_len) continue;
    lane_off[lane] = (int64_t)fm->stream_off + (idx - fm->pay_off);
    lane_frame[lane] = id;
  }
}

void gy_env_dec(int port, sv_long cycle, int valid, sv_ulong data, int keep, int last,
                int session, int seg_first, int cut, int msg_start, int msg_end, int end_type,
                int commit, int kill, int drained, int frame_err, sv_long ts_sec, int ts_ns,
                int ts_frac) {
  gym_dec_t t;
  dec_seg_t *g = &env.seg[port];
  char err[GYM_ERR_LEN];
  int lane, k;
  uint64_t lane_frame[8];

  if (!valid) return;
  env.cycle = (uint64_t)cycle;
  memset(&t, 0, sizeof(t));
  t.session = session;
  t.seg_first = seg_first;
  t.cut = cut;
  t.last = last;
  t.commit = commit;
  t.kill = kill;
  t.drained = drained;
  t.frame_err = frame_err;
  t.keep = (uint8_t)keep;
  t.msg_start = (uint8_t)msg_start;
  t.msg_end = (uint8_t)msg_end;
  for (k = 0; k < 3; k++) t.end_type[k] = (uint8_t)(end_type >> (8 * k));
  for (lane = 0; lane < 8; lane++) t.data[lane] = (uint8_t)(data >> (8 * lane));

  if (session < 0 || session >= gym_sessions()) {
    env_errf("port %d: decoded transfer for session %d", port, session);
    return;
  }
  if (seg_first) {
    if (g->open) env_errf("port %d: seg_first inside an open segment", port);
    g->open = 1;
    g->drained = drained;
    g->frame_id = 0;
    g->bytes = 0;
    env.dec_segments++;
    if (drained) {
      env.drained_runs++;
      // A run starts at least 7 cycles before its first transfer and can be
      // cut into several drained segments. The store model tells the first
      // segment of a run from a later one.
      ev_push((uint64_t)cycle - 6, EV_OTHER, EV_K_DRAIN_START, session, 0, 0, 0, 0);
    }
  }
  if (g->open && drained != g->drained)
    env_errf("port %d session %d: drained flag %d inside a segment that began with %d", port,
             session, drained, g->drained);

  // lane placement: drained lanes by 8-byte group of sequence space, live
  // lanes from the receive history
  t.lane_map = 1;
  t.tail_open = drained && last;
  t.align = (int)((gyp_sess(session)->cfg.iss + 1) & 7);
  if (drained) {
    drained_transfer_check(port, session, ts_sec, ts_ns, ts_frac);
    drain_free_check(port, (uint64_t)cycle, session);
    // A segment starts where the deframer stands, which among replayed
    // duplicates is known only as a range until a kept byte places it.
    if (seg_first) {
      g->transfers = 0;
      g->start_min = gym_committed(session);
      g->start_max = gym_end_max(session);
      g->placed = g->start_min == g->start_max;
      g->group_off = group_of(t.align, g->start_min);
    }
    if (!g->placed && keep) {
      drained_anchor(port, session, g, keep, t.align);
      if (g->transfers == 0) {
        t.open_start = 1;
        t.start_lo = g->start_min;
        t.start_hi = g->start_max < g->anchor ? g->start_max : g->anchor;
      } else {
        drain_narrow(port, session, t.align, g->start_min, g->start_max);
      }
    }
    if (!g->placed) t.tail_open = 0;
    for (lane = 0; lane < 8; lane++) {
      t.lane_off[lane] = g->placed && g->group_off + lane >= 0 ? g->group_off + lane : -1;
      if (!((keep >> lane) & 1)) continue;
      if (env.no_drain && env.drained_bytes == 0)
        env_errf("port %d session %d: bytes drained from the out-of-order store in a test "
                 "that sends every segment in order", port, session);
      env.drained_bytes++;
      g->bytes++;
    }
    if (g->placed) g->group_off += 8;
    g->transfers++;
    if (last && g->bytes > DRAIN_SEG_MAX)
      env_errf("port %d session %d: drained segment of %d bytes", port, session, g->bytes);
  } else {
    live_lane_offsets(port, (uint64_t)cycle, session, t.lane_off, lane_frame);
    for (lane = 0; lane < 8; lane++) {
      uint64_t id = lane_frame[lane];
      frame_meta_t *fm;
      if (!id) {
        if ((keep >> lane) & 1)
          env_errf("port %d session %d: decoded byte in lane %d was not on xgmii_rx in that "
                   "lane %d cycles earlier (a payload byte of the session was there %d cycles "
                   "earlier)", port, session, lane, RX_LATENCY,
                   find_rx(port, (uint64_t)cycle, lane, session));
        continue;
      }
      // a replayed duplicate clears its lanes but was still delivered live
      fm = meta(id);
      fm->seg_delivered = 1;
      if ((keep >> lane) & 1) {
        if (RX_LATENCY < env.lat_min) env.lat_min = RX_LATENCY;
        if (RX_LATENCY > env.lat_max) env.lat_max = RX_LATENCY;
        env.lat_bytes++;
      }
      if (g->frame_id && g->frame_id != id)
        env_errf("port %d: one segment carries bytes of two frames", port);
      if (!g->frame_id && seg_first) {
        gym_ts_t at, want;
        time_at(fm->start_cycle, &at);
        gym_ts_frame(&at, fm->start_lane == 4, port, 0, &want);
        env.ts_checked++;
        if (want.sec != (uint64_t)ts_sec || want.ns != (uint32_t)ts_ns ||
            want.frac != (uint32_t)ts_frac)
          env_errf("port %d session %d: receive timestamp %llu.%09u+%u, model %llu.%09u+%u",
                   port, session, (unsigned long long)ts_sec, ts_ns, ts_frac,
                   (unsigned long long)want.sec, want.ns, want.frac);
      }
      g->frame_id = id;
    }
  }

  {
    int ends = 0;
    for (lane = 0; lane < 8; lane++) ends += (msg_end >> lane) & 1;
    if (ends == 3) env.three_ends++;
  }
  // GY_RX_TRACE also lists every decoded transfer with the stream offsets of
  // its first and last lanes
  if (env.rx_trace)
    printf("DEC port %d cycle %lld session %d first %d cut %d keep %02x last %d commit %d "
           "kill %d drained %d frame_err %d offsets %lld to %lld\n", port, (long long)cycle,
           session, seg_first, cut, keep, last, commit, kill, drained, frame_err,
           (long long)t.lane_off[0], (long long)t.lane_off[7]);
  if (gym_dec(port, &t, err)) env_errf("port %d: %s", port, err);
  if (t.open_start) {
    gym_seg_start(port, &g->start_min, &g->start_max);
    drain_narrow(port, session, t.align, g->start_min, g->start_max);
  }
  if (!drained && last && commit) env.chain_count[session] = 0;
  if (drained && last) {
    uint32_t least = gym_committed(session), most = least;
    store_ev_t *e;
    if (commit && !kill) drained_end_range(port, session, g, t.align, &least, &most);
    // Stamped with its release request in the cycle before (section
    // 4.9.1) and ranked before the bytes of that cycle, so a take from
    // that cycle on sees the release.
    e = ev_push((uint64_t)cycle - 1, EV_BEGIN, EV_K_DRAIN_END, session, (uint64_t)cycle,
                g->start_min, least, kill || !commit);
    e->a_max = g->start_max;
    e->b_max = most;
    if (commit) gym_rx_accept_drained(session, most);
    if (!commit || kill || least == most) {
      env.chain_count[session] = 0;
    } else {
      drain_link_t *l;
      if (env.chain_count[session] == DRAIN_CHAIN) {
        memmove(env.chain[session], env.chain[session] + 1,
                sizeof(drain_link_t) * (DRAIN_CHAIN - 1));
        env.chain_count[session]--;
      }
      l = &env.chain[session][env.chain_count[session]++];
      l->order = e->order;
      l->transfers = g->transfers;
      l->placed = g->placed;
    }
  }
  gys_transfer(port, session, (uint64_t)data, keep, last, seg_first, cut, msg_start, msg_end,
               commit, kill);

  if (last) {
    if (!g->drained && g->frame_id) {
      frame_meta_t *fm = meta(g->frame_id);
      int delay = fm->terminated ? (int)((uint64_t)cycle - fm->term_cycle) : -1;
      if (!fm->terminated || delay > COMMIT_MAX)
        env_errf("port %d session %d: commit or kill mark %d cycles after the terminate", port,
                 session, delay);
      if (delay >= 0 && delay < env.commit_min) env.commit_min = delay;
      if (delay > env.commit_max) env.commit_max = delay;
      env.commit_count++;
      if (fm->corrupt && !kill)
        env_errf("port %d session %d: corrupted frame committed", port, session);
      if (!fm->corrupt && kill)
        env_errf("port %d session %d: good frame killed", port, session);
    }
    if (kill) env.kill_count++;
    g->open = 0;
  }
}

// ---- Host queues --------------------------------------------------------------------

int gy_env_host_send(int port, int len, int kind) {
  host_frame_t *h;
  int i;
  if (env.host_tx_tail - env.host_tx_head >= 64 || env.host_wire_count >= 64) return 0;
  h = &env.host_tx[env.host_tx_tail % 64];
  memset(h, 0, sizeof(*h));
  h->port = port;
  h->len = len;
  memset(h->data, 0xFF, 6);
  memcpy(h->data + 6, "\x02\x00\x00\x00\xAA\x01", 6);
  if (kind == 0) {
    gy_put16(h->data + 12, 0x0806);
    for (i = 14; i < len; i++) h->data[i] = (uint8_t)(i * 7 + env.host_tx_tail);
  } else {
    gy_put16(h->data + 12, 0x88B5);
    for (i = 14; i < len; i++) h->data[i] = (uint8_t)(i + kind);
  }
  env.host_tx_tail++;
  env.host_wire[env.host_wire_count++] = *h;
  return 1;
}

// Called once a cycle with the ready sampled at this edge, returns the beat
// to drive in the next cycle.
void gy_env_host_tx(int ready, int *valid, sv_ulong *data, int *keep, int *last, int *port) {
  host_frame_t *h;
  int i, n;
  if (env.host_tx_valid && ready) {
    env.host_tx_pos += 8;
    h = &env.host_tx[env.host_tx_head % 64];
    if (env.host_tx_pos >= h->len) {
      env.host_tx_head++;
      env.host_tx_pos = 0;
    }
  }
  *valid = 0;
  *data = 0;
  *keep = 0;
  *last = 0;
  *port = 0;
  env.host_tx_valid = 0;
  if (env.in_reset || env.host_tx_head == env.host_tx_tail) return;
  h = &env.host_tx[env.host_tx_head % 64];
  n = h->len - env.host_tx_pos;
  if (n > 8) n = 8;
  for (i = 0; i < n; i++) *data |= (sv_ulong)h->data[env.host_tx_pos + i] << (8 * i);
  *keep = (1 << n) - 1;
  *last = env.host_tx_pos + 8 >= h->len;
  *port = h->port;
  *valid = 1;
  env.host_tx_valid = 1;
}

int gy_env_host_pending(void) { return env.host_wire_count; }

void gy_env_host_expect(int port, int len) {
  uint8_t f[GY_FRAME_MAX];
  host_frame_t *h;
  int i;
  memset(f, 0xFF, 6);
  memcpy(f + 6, "\x02\x00\x00\x00\xBB\x02", 6);
  gy_put16(f + 12, 0x0806);
  for (i = 14; i < len; i++) f[i] = (uint8_t)(i * 3 + env.host_rx_expect_count);
  gyp_inject_raw(port, f, len, 0, 0);
  if (env.host_rx_expect_count < 64) {
    h = &env.host_rx_expect[env.host_rx_expect_count++];
    memcpy(h->data, f, len);
    h->len = len;
    h->port = port;
    h->reason = 1;
  }
}

// ---- Receive cases built by scapy ----------------------------------------------------

int gy_env_case_load(const char *path) {
  FILE *f = fopen(path, "r");
  char line[8192], a[16], b[16], hex[8192];
  if (!f) {
    env_errf("cannot open %s", path);
    return 0;
  }
  while (fgets(line, sizeof(line), f)) {
    rx_case_t *c;
    int i, n;
    if (sscanf(line, "%15s %15s %8191s", a, b, hex) != 3) continue;
    env.cases = realloc(env.cases, sizeof(rx_case_t) * (env.case_count + 1));
    c = &env.cases[env.case_count++];
    memset(c, 0, sizeof(*c));
    if (!strcmp(a, "host")) {
      snprintf(c->outcome, sizeof(c->outcome), "host");
      c->reason = atoi(b);
    } else {
      snprintf(c->outcome, sizeof(c->outcome), "%s", b);
    }
    n = (int)strlen(hex) / 2;
    for (i = 0; i < n && i < GY_FRAME_MAX; i++) {
      unsigned v;
      sscanf(hex + 2 * i, "%2x", &v);
      c->data[i] = (uint8_t)v;
    }
    c->len = i;
  }
  fclose(f);
  return env.case_count;
}

int gy_env_case_find(const char *outcome) {
  int i;
  for (i = 0; i < env.case_count; i++)
    if (!strcmp(env.cases[i].outcome, outcome)) return i;
  return -1;
}

// Injects a case on a port. Returns 0 for a host frame, 1 runt, 2 oversize,
// 3 bad IP checksum, and -1 for an unknown case.
int gy_env_case_inject(int idx, int port) {
  rx_case_t *c;
  host_frame_t *h;
  if (idx < 0 || idx >= env.case_count) return -1;
  c = &env.cases[idx];
  gyp_inject_raw(port, c->data, c->len, 0, 0);
  if (!strcmp(c->outcome, "host")) {
    if (env.host_rx_expect_count < 64) {
      h = &env.host_rx_expect[env.host_rx_expect_count++];
      memcpy(h->data, c->data, c->len);
      h->len = c->len;
      h->port = port;
      h->reason = c->reason;
    }
    return 0;
  }
  if (!strcmp(c->outcome, "runt")) return 1;
  if (!strcmp(c->outcome, "oversize")) return 2;
  if (!strcmp(c->outcome, "ipcsum")) return 3;
  return -1;
}

void gy_env_host_rx(int valid, int ready, sv_ulong data, int keep, int last, int port,
                    int reason) {
  int i;
  host_frame_t *h;
  if (!valid || !ready) return;
  for (i = 0; i < 8; i++)
    if ((keep >> i) & 1 && env.host_rx_len < GY_FRAME_MAX + 16)
      env.host_rx_buf[env.host_rx_len++] = (uint8_t)(data >> (8 * i));
  if (!last) return;
  env.host_rx_frames++;
  if (env.host_rx_expect_count == 0) {
    env_errf("host receive frame of %d bytes not expected", env.host_rx_len);
  } else {
    h = &env.host_rx_expect[0];
    // The queue may keep the FCS or strip it; both lengths are accepted.
    if ((env.host_rx_len != h->len && env.host_rx_len != h->len + 4) ||
        memcmp(env.host_rx_buf, h->data, h->len) || port != h->port)
      env_errf("host receive frame of %d bytes on port %d differs from the %d-byte frame sent "
               "on port %d", env.host_rx_len, port, h->len, h->port);
    if (reason == 0) env_errf("host receive frame with reason 0");
    else if (h->reason && reason != h->reason)
      env_errf("host receive frame with reason %d, expected %d", reason, h->reason);
    memmove(h, h + 1, sizeof(host_frame_t) * (env.host_rx_expect_count - 1));
    env.host_rx_expect_count--;
  }
  env.host_rx_len = 0;
}

int gy_env_host_rx_outstanding(void) { return env.host_rx_expect_count; }

// ---- Session configuration ---------------------------------------------------------

static void sess_addr(int s, gyp_cfg_t *c) {
  memset(c, 0, sizeof(*c));
  memcpy(c->eng_mac, "\x02\x00\x5E\x10\x00\x00", 6);
  c->eng_mac[5] = (uint8_t)s;
  memcpy(c->ven_mac, "\x02\x00\x5E\x20\x00\x00", 6);
  c->ven_mac[5] = (uint8_t)(0x80 + s);
  c->eng_ip = 0x0A000100u + (uint32_t)s;
  c->ven_ip = 0xC0A80000u + 7;
  c->eng_port = (uint16_t)(40000 + s);
  c->ven_port = (uint16_t)(9000 + (s & 3));
  c->ttl = 64;
}

void gy_env_session(int s, int port, int vlan, int iss, int venue_iss, int throttle_n,
                    int throttle_w) {
  gyp_cfg_t c;
  sess_addr(s, &c);
  c.port = port;
  c.vlan = vlan;
  c.tci = vlan ? (uint16_t)(0x2000 | (100 + s)) : 0;
  c.iss = (uint32_t)venue_iss;
  c.mss = 1460;
  c.wscale = 7;
  c.rcv_wnd = 1 << 20;
  c.user = 0x4759555345523030ull + (uint64_t)s;
  c.eng_mss = 1460;
  c.eng_wscale = 3;
  gyp_config(s, &c);
  gym_set_session(s, port, vlan, (uint32_t)iss, throttle_n, (uint32_t)throttle_w);
}

// Register value for a session, by register offset of the specification
int gy_env_cfg(int s, int reg) {
  gyp_sess_t *p = gyp_sess(s);
  gyp_cfg_t *c = &p->cfg;
  switch (reg) {
    case 0x40: return c->port;
    case 0x48: return c->eng_mss | (c->eng_wscale << 16);
    case 0x4C: return (int)(c->user >> 32);
    case 0x50: return (int)c->user;
    case 0x80: return (int)c->ven_ip;
    case 0x84: return (int)c->eng_ip;
    case 0x88: return (c->ven_port << 16) | c->eng_port;
    default:   return 0;
  }
}

// Header template word, layout of the architecture's configuration writes
int gy_env_tpl_word(int s, int w) {
  gyp_cfg_t *c = &gyp_sess(s)->cfg;
  switch (w) {
    case 0:  return (c->ven_mac[0] << 24) | (c->ven_mac[1] << 16) | (c->ven_mac[2] << 8) |
                    c->ven_mac[3];
    case 1:  return (c->ven_mac[4] << 24) | (c->ven_mac[5] << 16) | (c->eng_mac[0] << 8) |
                    c->eng_mac[1];
    case 2:  return (c->eng_mac[2] << 24) | (c->eng_mac[3] << 16) | (c->eng_mac[4] << 8) |
                    c->eng_mac[5];
    case 3:  return (c->vlan ? (int)0x80000000 : 0) | c->tci;
    case 4:  return (int)c->eng_ip;
    case 5:  return (int)c->ven_ip;
    case 6:  return (c->eng_port << 16) | c->ven_port;
    case 7:  return c->ttl;
    case 8:  return (int)(c->user >> 32);
    case 9:  return (int)c->user;
    case 10: return c->eng_mss | (c->eng_wscale << 16);
    default: return 0;
  }
}

// Message templates: 0 new order, 1 cancel, 2 replace, 3 a heartbeat, which
// the arm check refuses as a template of the wrong type.
static void mtpl_bytes(int tpl, uint8_t *b, int *len) {
  static const uint8_t types[4] = {0x4E, 0x58, 0x52, 0x48};
  static const int lens[4] = {41, 19, 31, 3};
  int i;
  *len = tpl < 4 ? lens[tpl] : 0;
  if (!*len) return;
  memset(b, 0, *len);
  gy_put16(b, (uint16_t)(*len - 2));
  b[2] = types[tpl];
  for (i = 3; i < *len; i++) b[i] = (uint8_t)(0xA0 + i);
  if (tpl == 0) {
    memcpy(b + 11, "GYTESTSY", 8);
    b[19] = 'B';
    b[20] = '0';
  }
}

int gy_env_mtpl_len(int tpl) {
  uint8_t b[64];
  int len;
  mtpl_bytes(tpl, b, &len);
  return len;
}

int gy_env_mtpl_word(int tpl, int w) {
  uint8_t b[64];
  int len, i, v = 0;
  mtpl_bytes(tpl, b, &len);
  for (i = 0; i < 4; i++) v |= (4 * w + i < len ? b[4 * w + i] : 0) << (24 - 8 * i);
  return v;
}

void gy_env_mtpl_commit(int tpl) {
  uint8_t b[64];
  int len;
  mtpl_bytes(tpl, b, &len);
  gym_set_template(tpl, b, len);
}

void gy_env_time_offset(int port, int tx, int ns, int frac) {
  gym_set_time_offset(port, tx, (uint32_t)ns, (uint32_t)frac);
}

// ---- Peer control -------------------------------------------------------------------

void gy_env_peer(int s, int what, sv_long a, sv_long b, sv_long c) {
  switch (what) {
    case PEER_SEND_HEARTBEAT: gyp_send_heartbeat(s); break;
    case PEER_SEND_ACK: gyp_send_ack(s, (uint64_t)a, (uint32_t)b); break;
    case PEER_SEND_FILL: gyp_send_fill(s, (uint64_t)a, (uint32_t)b, (uint64_t)c, 0); break;
    case PEER_SEND_BULLETIN: gyp_send_bulletin(s, (uint8_t)a); break;
    case PEER_SEND_REJECT: gyp_send_reject(s, (uint64_t)a, (uint8_t)b); break;
    case PEER_SEND_CANCEL_ACK: gyp_send_cancel_ack(s, (uint64_t)a, (uint32_t)b, (uint32_t)c); break;
    case PEER_SET_SEGMENTATION: gyp_set_segmentation(s, (int)a, (int)b, (int)c); break;
    case PEER_SET_IMPAIR: gyp_set_impair((uint32_t)a, (uint32_t)b, (uint32_t)c); break;
    case PEER_SET_RTO: gyp_set_rto((uint64_t)a); break;
    case PEER_SET_AUTO_REPLY: gyp_set_auto_reply(s, (int)a); break;
    case PEER_SET_WINDOW: gyp_set_window(s, (uint32_t)a); break;
    case PEER_SET_ACCEPT_FIGURE: gyp_set_accept_figure(s, a); break;
    case PEER_SEND_LOGOUT: gyp_send_logout(s); break;
    case PEER_SEND_RST: gyp_send_rst(s); break;
    case PEER_SET_DELAY: gyp_set_delay((uint64_t)a); break;
    case PEER_SET_SEG_SCRIPT: {
      int one = (int)a;
      gyp_set_seg_script(s, a > 0 ? &one : NULL, a > 0 ? 1 : 0);
      break;
    }
    case PEER_SET_RX_GAP: {
      gypcs_rx_policy_t pol;
      pol.gap_min = (int)a;
      pol.gap_max = (int)b;
      pol.lane4_pm = (uint32_t)c;
      pol.enabled = 1;
      gypcs_rx_policy(s, &pol);
      break;
    }
    case PEER_SEND_FILL_LEAVES: {
      // fill with a given leaves figure: a clid, b qty, c leaves
      gyp_send_fill(s, (uint64_t)a, (uint32_t)b, 1000000ull + (uint64_t)b, (uint32_t)c);
      break;
    }
    case PEER_SET_DEAF: gyp_set_deaf(s, (int)a); break;
    case PEER_SET_FAST_RTX: gyp_set_fast_rtx(s, (int)a); break;
    case PEER_SET_REORDER_DEPTH: gyp_set_reorder_depth((int)a); break;
    case PEER_CORRUPT_NEXT: gyp_corrupt_next(s); break;
    case PEER_SET_TX_IMPAIR: gyp_set_tx_impair((uint32_t)a, (uint32_t)b, (uint32_t)c); break;
    case PEER_DROP_TX_DATA: gyp_drop_tx(s, (int)b, (int)a); break;
    case PEER_DROP_TX_ACKS: gyp_drop_tx_acks(s, (int)a); break;
    case PEER_DROP_TX_NEW: gyp_drop_tx_new(s, (int)a); break;
    case PEER_SET_REFUSE_SYN: gyp_set_refuse_syn(s, (int)a); break;
    case PEER_SET_IGNORE_KA: gyp_set_ignore_keepalive(s, (int)a); break;
    case PEER_SET_HOLD_FIN: gyp_set_hold_fin(s, (int)a); break;
    case PEER_SET_FIN_WITH_ACK: gyp_set_fin_with_ack(s, (int)a); break;
    case PEER_SET_LOGOUT_REPLY: gyp_set_logout_reply(s, (int)a); break;
    case PEER_SEND_FIN: gyp_send_fin(s); break;
    case PEER_RESEND_FIN: gyp_resend_fin(s); break;
    case PEER_SET_WSCALE: gyp_sess(s)->cfg.wscale = (int)a; break;
    case PEER_SEND_RST_AT:
      gyp_send_rst_at(s, (int32_t)a, (int)(b & 1), (int32_t)c, (int)((b >> 1) & 1));
      break;
    case PEER_SEND_SYNACK_AT: gyp_send_synack_at(s, (int32_t)a); break;
    case PEER_SET_TICK_STEP: gym_set_tick_step((uint32_t)a); break;
    case PEER_SET_REPLAY_OFFSET: gyp_set_replay_offset(s, (int32_t)a); break;
    case PEER_SET_REPLAY_HB: gyp_set_replay_heartbeat(s, (int)a); break;
    case PEER_PUSH_FLAGS: gyp_push_flags(s, (int)a, (uint8_t)b, (int32_t)c); break;
    case PEER_SET_HOLD_ACKS: gyp_set_hold_acks(s, (int)a); break;
    case PEER_SEND_PURE_ACK: gyp_send_pure_ack(s); break;
    case PEER_ANSWER_NEXT: gyp_answer_next(s, (int)a, (int32_t)b); break;
    case PEER_SET_SEG_CYCLE: {
      int sizes[3];
      sizes[0] = (int)a;
      sizes[1] = (int)b;
      sizes[2] = (int)c;
      gyp_set_seg_script(s, sizes, 3);
      break;
    }
    case PEER_SEND_FOREIGN_FRAME: {
      // frame outside every session on port s, a bytes long
      uint8_t f[GY_FRAME_MAX];
      int i;
      memset(f, 0xFF, 6);
      memcpy(f + 6, "\x02\x00\x00\x00\xCC\x03", 6);
      gy_put16(f + 12, 0x0806);
      for (i = 14; i < (int)a; i++) f[i] = (uint8_t)i;
      gyp_inject_raw(s, f, (int)a, 0, 0);
      break;
    }
    default: break;
  }
}

// Sends one segment of new bytes with the faults in flags
int gy_env_peer_segment(int s, int len, int flags) {
  return gyp_push_segment(s, len, (flags & SEG_BAD_FCS) != 0, (flags & SEG_BAD_TCP_CSUM) != 0,
                          (flags & SEG_ERROR_CHAR) != 0);
}

int gy_env_peer_range(int s, int off, int len, int flags) {
  return gyp_send_range(s, (uint32_t)off, len, (flags & SEG_BAD_FCS) != 0,
                        (flags & SEG_BAD_TCP_CSUM) != 0);
}

sv_long gy_env_peer_query(int s, int what) {
  gyp_sess_t *p = gyp_sess(s);
  switch (what) {
    case PEER_STATE: return p->state;
    case PEER_LOGINS: return p->login_count;
    case PEER_ORDERS: return p->order_count;
    case PEER_HEARTBEATS_RX: return p->heartbeats_rx;
    case PEER_UNACKED: return gyp_unacked(s);
    case PEER_UNSENT: return gyp_unsent(s);
    case PEER_RST_RX: return p->rst_rx;
    case PEER_SND_UNA: return p->snd_una;
    case PEER_RCV_NXT: return p->rcv_nxt;
    case PEER_ENGINE_ISS: return p->eng_iss;
    case PEER_SYNS: return p->syn_count;
    case PEER_LOGIN_NEXT_IN: return p->login_next_in;
    case PEER_LOGOUTS_RX: return p->logouts_rx;
    case PEER_FIN_RCVD: return p->fin_rcvd;
    case PEER_RETRANSMITS: return p->retransmits;
    case PEER_QUEUED: return gyp_queued(p->cfg.port);
    case PEER_CONNECTIONS: return p->conns;
    case PEER_OUT_LEN: return p->out_len;
    case PEER_HB_GAP_MIN: return (sv_long)p->hb_gap_min;
    case PEER_HB_GAP_MAX: return (sv_long)p->hb_gap_max;
    case PEER_ENG_WINDOW: return p->eng_wnd_raw;
    case PEER_ENG_ACK_FIELD: return p->eng_ack_raw;
    case PEER_ENG_ACKS: return p->eng_acks_rx;
    case PEER_DUP_ACKS: return p->dup_acks_rx;
    case PEER_SEG_START_AT: return (sv_long)env.seg_start_at[s];
    case PEER_TX_DROPPED: return p->tx_dropped;
    case PEER_DUPACKS_SENT: return p->dupacks_sent;
    case PEER_TX_DUPLICATED: return p->tx_duplicated;
    case PEER_TX_REORDERED: return p->tx_reordered;
    case PEER_SYN_AT: return (sv_long)p->syn_at;
    case PEER_LAST_SYN_SEQ: return p->last_syn_seq;
    case PEER_REFUSALS: return p->refusals;
    case PEER_CLOSED_AT: return (sv_long)p->closed_at;
    case PEER_CLOSES: return p->closes;
    case PEER_KEEPALIVES_RX: return p->keepalives_rx;
    case PEER_KA_GAP_MIN: return (sv_long)p->ka_gap_min;
    case PEER_KA_GAP_MAX: return (sv_long)p->ka_gap_max;
    case PEER_KA_LAST: return (sv_long)p->ka_last;
    case PEER_FIN_RX_AT: return (sv_long)p->fin_rx_at;
    case PEER_FIN_ACK_AT: return (sv_long)p->fin_ack_at;
    case PEER_RTX_SEGS: return p->rtx_segs;
    case PEER_RTX_LEN_FIRST: return p->rtx_len_first;
    case PEER_RTX_LEN_MAX: return p->rtx_len_max;
    case PEER_TCP_STATE: return p->state;
    case PEER_RX_LOST: return p->rx_lost;
    case PEER_RX_DUPLICATED: return p->rx_duplicated;
    case PEER_RX_REORDERED: return p->rx_reordered;
    case PEER_ADV_CHECKED: return p->adv_checked;
    case PEER_ADV_SHRINKS: return p->adv_shrinks;
    case PEER_REPLAY_FROM: return p->replay_from;
    case PEER_VENUE_SEQUENCED: return p->log_count;
    case PEER_ANSWERS: return p->answers;
    case PEER_ANSWER_FROM: return (sv_long)p->answer_from;
    case PEER_ANSWER_AT: return (sv_long)p->answer_at;
    case PEER_ANSWER_SEQ: return p->answer_seq;
    case PEER_ANSWER_LEN: return p->answer_len;
    case PEER_ANSWER_START:
      return p->answer_id && meta(p->answer_id)->valid ? (sv_long)meta(p->answer_id)->start_cycle : -1;
    case PEER_ANSWER_TERM:
      return p->answer_id && meta(p->answer_id)->terminated ? (sv_long)meta(p->answer_id)->term_cycle
                                                              : -1;
    default: return 0;
  }
}

sv_long gy_env_model_query(int s, int what) {
  uint32_t una, nxt, limit;
  gym_tcp_state(s, &una, &nxt, &limit);
  switch (what) {
    case MODEL_COMMITTED: return gym_committed(s);
    case MODEL_VENUE_LEN: return gym_venue_len(s);
    case MODEL_IN_VSEQ: return gym_in_vseq(s);
    case MODEL_OUT_VSEQ: return gym_out_vseq(s);
    case MODEL_SND_UNA: return una;
    case MODEL_SND_NXT: return nxt;
    case MODEL_SEND_LIMIT: return limit;
    case MODEL_EVT_PENDING: return gym_evt_pending();
    case MODEL_FRAME_ERR: return gym_frame_err_seen(s);
    case MODEL_UNDECIDED: return gym_undecided(s);
    case MODEL_RX_GOOD_SENT_0: return env.rx_good_sent[0];
    case MODEL_RX_GOOD_SENT_1: return env.rx_good_sent[1];
    case MODEL_RX_FCS_SENT_0: return env.rx_fcs_sent[0];
    case MODEL_RX_FCS_SENT_1: return env.rx_fcs_sent[1];
    case MODEL_RX_ERR_SENT_0: return env.rx_err_sent[0];
    case MODEL_RX_ERR_SENT_1: return env.rx_err_sent[1];
    case MODEL_TX_GOOD_0: return env.tx_good[0];
    case MODEL_TX_GOOD_1: return env.tx_good[1];
    case MODEL_TX_KILLED_0: return env.tx_killed[0];
    case MODEL_TX_KILLED_1: return env.tx_killed[1];
    case MODEL_DRAINED_BYTES: return env.drained_bytes;
    case MODEL_CSUM_ERR: return gym_rx_csum_errors(s);
    case MODEL_RX_DROPS: return gym_rx_drops(s);
    case MODEL_RX_HELD: return gym_rx_held(s);
    case MODEL_RX_RUNS: return gym_rx_runs(s);
    case MODEL_RX_WINDOW: return gym_rx_window(s);
    case MODEL_RX_BLOCKS: return gym_rx_blocks_used();
    case MODEL_RX_STORED: return gym_rx_stored(s);
    case MODEL_DRAINED_RUNS: return env.drained_runs;
    case MODEL_DRAIN_PLACED_BY_KEPT: return env.drain_anchors;
    case MODEL_RX_DRAIN_DUE: return gym_rx_drain_due(s);
    case MODEL_SEG_TERM_AT: return (sv_long)env.seg_term_at[s];
    case MODEL_TX_CWND:
    case MODEL_TX_SSTHRESH:
    case MODEL_TX_SRTT_US:
    case MODEL_TX_RTTVAR_US:
    case MODEL_TX_RTO_US:
    case MODEL_TX_TIMEOUTS:
    case MODEL_TX_FAST_RTX:
    case MODEL_TX_SAMPLES:
    case MODEL_TX_LAST_TIMEOUT:
    case MODEL_TX_TIMEOUT_WANT:
    case MODEL_TX_RETRANSMITS:
    case MODEL_TX_NEW_SEGS:
    case MODEL_TX_IN_FLIGHT:
    case MODEL_TX_SMSS:
    case MODEL_TX_MAX_IN_FLIGHT:
    case MODEL_TX_TIMER_DUE:
    case MODEL_TX_FR_END: return gym_tx_query(s, what - MODEL_TX_CWND);
    case MODEL_RECON_ISS: return gym_recon_iss(s);
    case MODEL_SEQ_LOG_COUNT: return gym_seq_log_count(s);
    case MODEL_RECON_ARMED: return gym_recon_armed(s);
    case MODEL_LOST_PENDING: return gym_evt_pending_kind(s, GYM_OEVT_LOST);
    case MODEL_RST_ACCEPTED: return gym_rst_count(s, 1);
    case MODEL_RST_IGNORED: return gym_rst_count(s, 0);
    case MODEL_RCV_NXT: return gym_rx_seq_nxt(s);
    case MODEL_EVT_REORDERED: return gym_evt_reordered();
    case MODEL_CUTS_SEEN: return gym_cuts_seen(s);
    case MODEL_DUPS_DROPPED: return gym_dups_dropped(s);
    case MODEL_CUT_DUE: return gym_cut_due(s);
    case MODEL_STRATEGY_PARTIALS: return gys_partials_dropped(s);
    case MODEL_STRATEGY_SEQUENCED: return gys_sequenced(s);
    case MODEL_STRATEGY_CUT_MARKS: return gys_cut_marks(s);
    default: return 0;
  }
}

void gy_env_set_live(int s, int live) { gym_set_live(s, live); }

// SHADOW_RTO as written: minimum RTO in ms and the retry limit
void gy_env_tx_config(int s, int shadow_rto) {
  gym_tx_config(s, (uint32_t)shadow_rto & 0xFFFF, (shadow_rto >> 16) & 0xF);
}

// ---- Reconnect --------------------------------------------------------------------

void gy_env_recon_commit(int s, int closed, int iss, int first_ms, int max_ms) {
  gym_recon_commit(s, closed, (uint32_t)iss, (uint32_t)first_ms, (uint32_t)max_ms);
}

void gy_env_recon_open(int s) { gym_recon_open_cmd(s); }
void gy_env_recon_live(int s) { gym_recon_live(s); }
void gy_env_recon_disarm(int s) { gym_recon_disarm(s); }
int gy_env_recon_loss(int s) { return (int)gym_recon_loss(s); }
void gy_env_set_cwnd_floor(int s, int bytes) { gym_set_cwnd_floor(s, (uint32_t)bytes); }

// Every sequenced message the venue logged must be on the decoded stream
// once, in venue order, over all connections since reset. Returns the
// number of messages checked.
int gy_env_replay_check(int s) {
  gyp_sess_t *p = gyp_sess(s);
  int n = gym_seq_log_count(s), k, len;
  const uint8_t *msg;
  if ((uint32_t)n != p->log_count)
    env_errf("session %d: %d sequenced venue messages decoded, the venue sent %u", s, n,
             p->log_count);
  for (k = 0; k < n && (uint32_t)k < p->log_count; k++) {
    msg = gym_seq_log_msg(s, k, &len);
    if (len != p->log_len[k] || memcmp(msg, p->log[k], len)) {
      env_errf("session %d: decoded sequenced message %d differs from venue message %d "
               "(type %02x, venue %02x)", s, k + 1, k + 1, len > 2 ? msg[2] : 0,
               p->log_len[k] > 2 ? p->log[k][2] : 0);
      break;
    }
  }
  return n;
}

// A configuration commit to a live session changes its throttle in the
// model from the cycle the commit is seen to complete.
void gy_env_set_throttle(int s, int iss, int throttle_n, int throttle_w) {
  gyp_sess_t *p = gyp_sess(s);
  gym_set_session(s, p->cfg.port, p->cfg.vlan, (uint32_t)iss, throttle_n, (uint32_t)throttle_w);
}

// Segment sizes from lo to hi in turn, for the automatic segmentation
void gy_env_peer_sweep(int s, int lo, int hi) {
  int n = hi - lo + 1;
  int *sizes;
  int i;
  if (n <= 0) return;
  sizes = malloc(sizeof(int) * (size_t)n);
  for (i = 0; i < n; i++) sizes[i] = lo + i;
  gyp_set_seg_script(s, sizes, n);
  free(sizes);
}

// ---- Orders -------------------------------------------------------------------------

void gy_env_arm_predict(sv_long cycle, int s, int tpl, sv_ulong clid, sv_ulong orig, int *cause,
                        int *alt) {
  gym_arm_pred_t p;
  gym_arm_predict((uint64_t)cycle, s, tpl, clid, orig, &p);
  *cause = p.cause;
  *alt = p.alt_cause;
}

void gy_env_arm_result(sv_long cycle, int s, int tpl, sv_ulong clid, sv_ulong orig, int cause) {
  char err[GYM_ERR_LEN];
  if (gym_arm_result((uint64_t)cycle, s, tpl, clid, orig, cause, err)) gy_env_error(err);
}

// ord_start in cycle s + 1: the transmit decoder must have seen the start
// character in cycle s, and the timestamp must match the model.
void gy_env_order_start(int s, sv_long start, int port, int lane4, sv_long sec, int ns,
                        int frac) {
  gym_ts_t at, want;
  gym_order_started(s);
  gym_order_fcs(s, (uint64_t)start, lane4);
  time_at((uint64_t)start, &at);
  gym_ts_frame(&at, lane4, port, 1, &want);
  env.ts_checked++;
  if (want.sec != (uint64_t)sec || want.ns != (uint32_t)ns || want.frac != (uint32_t)frac)
    env_errf("session %d: ord_start timestamp %llu.%09u+%u, model %llu.%09u+%u", s,
             (unsigned long long)sec, ns, frac, (unsigned long long)want.sec, want.ns,
             want.frac);
}

void gy_env_order_status(int s, int status, sv_ulong clid, int vseq, int qty) {
  char err[GYM_ERR_LEN];
  if (gym_order_status(s, status, clid, (uint32_t)vseq, (uint32_t)qty, err)) gy_env_error(err);
}

// Checks the wire frame of an order against the model's message. Returns the
// start cycle of the frame, or -1 when none was seen.
sv_long gy_env_order_frame(int s, sv_ulong clid, int tpl, sv_ulong orig, sv_ulong price, int qty,
                           int want_killed) {
  uint8_t want[256];
  int n, i, k;
  n = gym_order_msg(tpl, clid, orig, price, (uint32_t)qty, want);
  for (i = env.order_count - 1; i >= 0; i--) {
    tx_order_t *o = &env.orders[i];
    if (o->session != s || o->clid != clid) continue;
    if (o->killed != want_killed)
      env_errf("session %d clid %llu: frame %s, expected %s", s, (unsigned long long)clid,
               o->killed ? "killed" : "sent", want_killed ? "killed" : "sent");
    if (!want_killed) {
      if (o->msg_len != n || memcmp(o->msg, want, n)) {
        for (k = 0; k < n && k < o->msg_len && o->msg[k] == want[k]; k++) {
        }
        env_errf("session %d clid %llu: order payload differs from the model at byte %d "
                 "(%d bytes, model %d)", s, (unsigned long long)clid, k, o->msg_len, n);
      }
    }
    return (sv_long)o->start_cycle;
  }
  env_errf("session %d clid %llu: no order frame on the wire", s, (unsigned long long)clid);
  return -1;
}

int gy_env_peer_has_order(int s, sv_ulong clid) {
  gyp_sess_t *p = gyp_sess(s);
  int i;
  for (i = 0; i < p->order_count; i++)
    if (p->orders[i].clid == clid) return 1;
  return 0;
}

void gy_env_ord_evt(int s, int kind, sv_ulong clid, int leaves, int fill_qty, sv_ulong price) {
  char err[GYM_ERR_LEN];
  if (gym_ord_evt(s, kind, clid, (uint32_t)leaves, (uint32_t)fill_qty, price, err))
    gy_env_error(err);
}

// ---- Finish -------------------------------------------------------------------------

static int allowed(const char *msg, const char *list) {
  char buf[512], *tok, *save = NULL;
  snprintf(buf, sizeof(buf), "%s", list);
  for (tok = strtok_r(buf, ",", &save); tok; tok = strtok_r(NULL, ",", &save))
    if (*tok && strcasestr(msg, tok)) return 1;
  return 0;
}

static int pcap_bad(int index) {
  int i;
  for (i = 0; i < env.pcap_bad_count; i++)
    if (env.pcap_bad[i] == index) return 1;
  return 0;
}

// tshark reads the capture with checksum checks on. Every expert item listed
// must be one the test caused. Window updates are ordinary receiver
// behaviour, and SYNs without SACK-permitted follow the engine's TCP subset.
static void run_tshark(const char *allow) {
  char cmd[1400], line[2048], path[700];
  FILE *f;
  int rc = -1, flagged = 0, shown = 0;
  snprintf(path, sizeof(path), "%s/%s.pcap", env.outdir, env.test);
  snprintf(cmd, sizeof(cmd),
           "tshark -r '%s' -o tcp.check_checksum:TRUE -o ip.check_checksum:TRUE "
           "-o tcp.analyze_sequence_numbers:TRUE "
           "-Y 'tcp.analysis.flags || tcp.checksum.status==0 || ip.checksum.status==0' "
           "-T fields -E separator='|' -e frame.number -e _ws.expert.message "
           "2>/dev/null; echo TSHARK_RC=$?",
           path);
  f = popen(cmd, "r");
  if (!f) {
    env_errf("tshark could not be started");
    return;
  }
  while (fgets(line, sizeof(line), f)) {
    char *num, *msgs, *save = NULL, *m, *save2 = NULL;
    int frame;
    line[strcspn(line, "\n")] = 0;
    if (!strncmp(line, "TSHARK_RC=", 10)) {
      rc = atoi(line + 10);
      continue;
    }
    num = strtok_r(line, "|", &save);
    msgs = strtok_r(NULL, "|", &save);
    if (!num) continue;
    frame = atoi(num);
    shown++;
    if (!msgs || pcap_bad(frame)) continue;
    for (m = strtok_r(msgs, ",", &save2); m; m = strtok_r(NULL, ",", &save2)) {
      if (strstr(m, "Connection establish") || strstr(m, "Connection finish") ||
          strstr(m, "Connection reset") || strcasestr(m, "Window update") ||
          strstr(m, "SACK PERM") || strstr(m, "connection closing")) continue;
      if (allowed(m, allow)) continue;
      if (flagged++ < 10) env_errf("tshark frame %d: %s", frame, m);
    }
  }
  pclose(f);
  if (rc != 0) env_errf("tshark did not run cleanly (exit status %d)", rc);
  printf("MEASURE %s tshark frames=%d listed=%d flagged=%d\n", env.test, env.pcap_count, shown,
         flagged);
}

int gy_env_finish(const char *allow, int check_streams) {
  int s, port, min_gap, count;
  double mean_gap;
  char buf[2048];
  ev_step(env.cycle, 1);
  if (env.pcap) {
    for (port = 0; port < GYPCS_PORTS; port++) pcap_rx_flush(port);
    fclose(env.pcap);
    env.pcap = NULL;
  }
  for (s = 0; s < GYP_SESSIONS; s++)
    if (gyp_sess(s)->configured && gyp_sess(s)->ooo_rx && !gyp_sess(s)->tx_impaired)
      env_errf("session %d: the engine sent %d segments above the venue's RCV.NXT", s,
               gyp_sess(s)->ooo_rx);
  if (check_streams) {
    for (s = 0; s < gym_sessions(); s++) {
      if (!gyp_sess(s)->configured || gym_frame_err_seen(s)) continue;
      if (gym_committed(s) != gym_venue_len(s))
        env_errf("session %d: %u of %u venue bytes committed on the decoded stream", s,
                 gym_committed(s), gym_venue_len(s));
    }
    gys_finish(gym_sessions());
    if (gym_evt_pending()) {
      gym_evt_dump(buf, sizeof(buf));
      env_errf("%d order events expected and not seen: %s", gym_evt_pending(), buf);
    }
    if (env.host_wire_count)
      env_errf("%d host transmit frames not seen on the wire", env.host_wire_count);
    if (env.host_rx_expect_count)
      env_errf("%d host receive frames not delivered", env.host_rx_expect_count);
  }
  run_tshark(allow);
  if (env.lat_bytes)
    printf("MEASURE %s rx_latency_cycles min=%d max=%d bytes=%llu\n", env.test, env.lat_min,
           env.lat_max, (unsigned long long)env.lat_bytes);
  if (env.commit_count)
    printf("MEASURE %s commit_kill_after_terminate_stream_cycles min=%d max=%d segments=%d "
           "kills=%d\n", env.test, env.commit_min, env.commit_max, env.commit_count,
           env.kill_count);
  if (env.drained_bytes)
    printf("MEASURE %s drained_bytes=%d\n", env.test, env.drained_bytes);
  if (gym_rx_overflow())
    env_errf("the store model kept more outcomes than it can, so some were left undecided");
  if (gym_rx_outcomes_peak() > 1 || gym_rx_splits())
    printf("MEASURE %s store_model outcomes_kept_peak=%d outcomes_at_end=%d splits=%d\n",
           env.test, gym_rx_outcomes_peak(), gym_rx_outcomes(), gym_rx_splits());
  for (s = 0; s < gym_sessions(); s++)
    if (gym_tx_query(s, GYM_TX_RETRANSMITS) || gyp_sess(s)->tx_dropped)
      printf("MEASURE %s session%d tx_new_segments=%lld retransmits=%lld timeouts=%lld "
             "fast_retransmits=%lld rtt_samples=%lld engine_frames_lost=%d bytes_compared=%d\n",
             env.test, s, (long long)gym_tx_query(s, GYM_TX_NEW_SEGS),
             (long long)gym_tx_query(s, GYM_TX_RETRANSMITS),
             (long long)gym_tx_query(s, GYM_TX_TIMEOUTS),
             (long long)gym_tx_query(s, GYM_TX_FAST_RTX),
             (long long)gym_tx_query(s, GYM_TX_SAMPLES), gyp_sess(s)->tx_dropped,
             env.sent[s] ? env.sent[s]->compared : 0);
  {
    int checked = 0, shrinks = 0;
    for (s = 0; s < GYP_SESSIONS; s++) {
      checked += gyp_sess(s)->adv_checked;
      shrinks += gyp_sess(s)->adv_shrinks;
    }
    if (checked)
      printf("MEASURE %s advertised_right_edge acks_checked=%d moved_left=%d\n", env.test, checked,
             shrinks);
  }
  if (env.three_ends)
    printf("MEASURE %s transfers_with_three_message_ends=%d\n", env.test, env.three_ends);
  for (s = 0; s < gym_sessions(); s++)
    if (gym_cuts_seen(s) || gym_dups_dropped(s) || gys_partials_dropped(s))
      printf("MEASURE %s session%d strategy_messages=%u sequenced=%u cuts=%u "
             "partials_dropped=%u duplicates_dropped=%u\n", env.test, s, gys_messages(s),
             gys_sequenced(s), gym_cuts_seen(s), gys_partials_dropped(s), gym_dups_dropped(s));
  if (env.ts_checked)
    printf("MEASURE %s timestamps_checked_against_model=%d\n", env.test, env.ts_checked);
  for (port = 0; port < env.ports; port++) {
    gypcs_tx_gap_stats(port, &min_gap, &mean_gap, &count);
    if (count)
      printf("MEASURE %s port%d tx_gap_bytes min=%d mean=%.2f gaps=%d good=%d killed=%d\n",
             env.test, port, min_gap, mean_gap, count, env.tx_good[port], env.tx_killed[port]);
  }
  return env.errors;
}
