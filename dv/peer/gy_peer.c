// =============================================================================
// gy_peer.c : Venue TCP peer and session layer
// =============================================================================

#include "gy_peer.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define HELD_MAX 8

typedef struct {
  gyp_frame_t *f;
  int          head;
  int          tail;
  int          cap;
  gyp_frame_t  held[HELD_MAX];
  uint64_t     held_cycle[HELD_MAX];
  int          has_held;
} queue_t;

static struct {
  gy_rng_t    rng;
  gyp_hooks_t hooks;
  gyp_sess_t  s[GYP_SESSIONS];
  queue_t     q[GYP_PORTS];
  uint32_t    loss_pm;
  uint32_t    dup_pm;
  uint32_t    reorder_pm;
  uint64_t    rto;
  uint64_t    delay;
  uint64_t    answer_ready;
  uint64_t    now;
  uint64_t    next_id;
  int         reorder_depth;
  uint32_t    tx_loss_pm;
  uint32_t    tx_dup_pm;
  uint32_t    tx_reorder_pm;
  uint8_t     tx_held[GYP_PORTS][GY_FRAME_MAX];
  int         tx_held_len[GYP_PORTS];
  uint64_t    tx_held_cycle[GYP_PORTS];
} p;

// Engine data that arrives above RCV.NXT is kept, so that one lost segment
// costs one retransmission
#define OOO_SEGS  64
#define OOO_BYTES 512

typedef struct {
  int      n;
  uint32_t seq[OOO_SEGS];
  int      len[OOO_SEGS];
  uint8_t  data[OOO_SEGS][OOO_BYTES];
} ooo_t;

static void peer_error(gyp_sess_t *s, const char *fmt, ...) {
  char text[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof(text), fmt, ap);
  va_end(ap);
  if (s) s->errors++;
  if (p.hooks.error) p.hooks.error(text);
}

static int sess_index(gyp_sess_t *s) { return (int)(s - p.s); }

// ---- Output queue -----------------------------------------------------------------

static void q_put(int port, const gyp_frame_t *f) {
  queue_t *q = &p.q[port];
  if (q->tail == q->cap) {
    if (q->head > 0) {
      memmove(q->f, q->f + q->head, sizeof(gyp_frame_t) * (q->tail - q->head));
      q->tail -= q->head;
      q->head = 0;
    }
    if (q->tail == q->cap) {
      q->cap = q->cap ? q->cap * 2 : 64;
      q->f = realloc(q->f, sizeof(gyp_frame_t) * q->cap);
    }
  }
  q->f[q->tail++] = *f;
}

// Loss, duplication and reordering apply to venue data segments only, so the
// handshake and the peer's ACKs always arrive.
static void q_push(int port, gyp_frame_t *f, int impair) {
  queue_t *q = &p.q[port];
  f->id = ++p.next_id;
  f->port = port;
  if (p.answer_ready) f->ready = p.answer_ready;
  else if (f->ready < p.now + p.delay) f->ready = p.now + p.delay;
  if (impair && p.loss_pm && gy_rng_chance(&p.rng, p.loss_pm)) {
    if (f->session >= 0) p.s[f->session].rx_lost++;
    return;
  }
  if (impair && p.reorder_pm && q->has_held < p.reorder_depth &&
      gy_rng_chance(&p.rng, p.reorder_pm)) {
    if (f->session >= 0) p.s[f->session].rx_reordered++;
    q->held[q->has_held] = *f;
    q->held_cycle[q->has_held++] = p.now;
    return;
  }
  q_put(port, f);
  // a timed answer goes ahead of frames that may leave only after it
  if (p.answer_ready) {
    int i;
    if (f->session >= 0) p.s[f->session].answer_id = f->id;
    for (i = q->tail - 1; i > q->head && q->f[i - 1].ready > f->ready; i--) {
      gyp_frame_t t = q->f[i - 1];
      q->f[i - 1] = q->f[i];
      q->f[i] = t;
    }
  }
  if (impair && p.dup_pm && gy_rng_chance(&p.rng, p.dup_pm)) {
    if (f->session >= 0) p.s[f->session].rx_duplicated++;
    f->id = ++p.next_id;
    q_put(port, f);
  }
  // One held frame goes out behind each frame sent. With a deeper hold it
  // goes out half the time and is chosen at random.
  if (q->has_held && (p.reorder_depth == 1 || gy_rng_chance(&p.rng, 500))) {
    int k = q->has_held > 1 ? (int)gy_rng_range(&p.rng, 0, (uint32_t)q->has_held - 1) : 0;
    gyp_frame_t h = q->held[k];
    q->held[k] = q->held[q->has_held - 1];
    q->held_cycle[k] = q->held_cycle[q->has_held - 1];
    q->has_held--;
    h.id = ++p.next_id;
    q_put(port, &h);
  }
}

const gyp_frame_t *gyp_peek(int port, uint64_t cycle) {
  queue_t *q = &p.q[port];
  if (q->head == q->tail) return NULL;
  if (q->f[q->head].ready > cycle) return NULL;
  return &q->f[q->head];
}

void gyp_pop(int port) {
  queue_t *q = &p.q[port];
  if (q->head < q->tail) q->head++;
  if (q->head == q->tail) q->head = q->tail = 0;
}

int gyp_queued(int port) { return p.q[port].tail - p.q[port].head + p.q[port].has_held; }

void gyp_inject_raw(int port, const uint8_t *frame, int len, int bad_fcs, int err_char) {
  gyp_frame_t f;
  memset(&f, 0, sizeof(f));
  memcpy(f.data, frame, len);
  f.len = len;
  f.session = -1;
  f.bad_fcs = bad_fcs;
  f.err_char = err_char;
  q_push(port, &f, 0);
}

// ---- Segment build ----------------------------------------------------------------

static uint16_t adv_window(gyp_sess_t *s, int syn) {
  uint32_t w = s->cfg.rcv_wnd;
  if (!syn && s->cfg.wscale > 0) w >>= s->cfg.wscale;
  return w > 0xFFFF ? 0xFFFF : (uint16_t)w;
}

static void send_tcp(gyp_sess_t *s, uint32_t seq, uint8_t flags, uint32_t off, int len,
                     int bad_fcs, int bad_tcp, int err_char, int impair) {
  gy_tcp_build_t b;
  gyp_frame_t f;
  int si = sess_index(s);
  int syn = (flags & GY_TCP_SYN) != 0;

  memset(&b, 0, sizeof(b));
  memcpy(b.dst_mac, s->cfg.eng_mac, 6);
  memcpy(b.src_mac, s->cfg.ven_mac, 6);
  b.vlan = s->cfg.vlan;
  b.tci = s->cfg.tci;
  b.src_ip = s->cfg.ven_ip;
  b.dst_ip = s->cfg.eng_ip;
  b.ttl = s->cfg.ttl;
  b.ip_id = s->ip_id++;
  b.src_port = s->cfg.ven_port;
  b.dst_port = s->cfg.eng_port;
  b.seq = seq;
  b.ack = s->rcv_nxt;
  b.flags = flags;
  b.window = adv_window(s, syn);
  b.mss = syn ? s->cfg.mss : -1;
  b.wscale = syn ? s->cfg.wscale : -1;
  b.payload = len ? s->out + off : NULL;
  b.pay_len = len;
  b.bad_tcp_csum = bad_tcp;

  memset(&f, 0, sizeof(f));
  f.len = gy_build_tcp(f.data, &b);
  f.session = si;
  f.seq = seq;
  f.stream_off = off;
  f.pay_len = len;
  f.pay_off = (s->cfg.vlan ? 18 : 14) + 20 + 20 + (syn ? 8 : 0);
  f.bad_fcs = bad_fcs;
  f.bad_tcp_csum = bad_tcp;
  f.err_char = err_char;
  // wrong payload under the original checksum, so the frame fails it
  if (s->corrupt_next && len > 0) {
    int i;
    for (i = 0; i < len; i++) f.data[f.pay_off + i] ^= 0x5A;
    f.bad_tcp_csum = 1;
    s->corrupt_next = 0;
  }
  f.has_ack = (flags & GY_TCP_ACK) != 0;
  f.ack = s->rcv_nxt;
  f.right = s->rcv_nxt + ((uint32_t)b.window << (syn ? 0 : (s->cfg.wscale > 0 ? s->cfg.wscale : 0)));
  q_push(s->cfg.port, &f, impair && len > 0);
  if (flags & GY_TCP_ACK) {
    uint32_t right = s->rcv_nxt + s->cfg.rcv_wnd;
    if (p.hooks.peer_ack) p.hooks.peer_ack(si, s->rcv_nxt, right);
  }
}

static void send_ack(gyp_sess_t *s) {
  send_tcp(s, s->snd_nxt, GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
}

static uint32_t stream_base(gyp_sess_t *s) { return s->cfg.iss + 1; }

static void emit_data(gyp_sess_t *s, uint32_t seq, int len, int bad_fcs, int bad_tcp,
                      int err_char) {
  uint32_t off = seq - stream_base(s);
  uint8_t flags = GY_TCP_ACK | GY_TCP_PSH;
  send_tcp(s, seq, flags, off, len, bad_fcs, bad_tcp, err_char, 1);
}

// ---- Timed answers ----------------------------------------------------------------

static int clip(gyp_sess_t *s, uint32_t seq, int n, uint32_t limit);

// An answer armed by gyp_answer_next is queued to leave exactly answer_gap
// cycles after the end of the engine frame it answers, with its Ack moved
// by answer_ack_off. It is used once.
static uint32_t answer_begin(gyp_sess_t *s, uint64_t cycle) {
  uint32_t rcv_nxt = s->rcv_nxt;
  if (!s->answer_gap) return rcv_nxt;
  p.answer_ready = cycle + (uint64_t)s->answer_gap;
  s->answer_from = cycle;
  s->answer_at = p.answer_ready;
  s->answers++;
  s->rcv_nxt = rcv_nxt + (uint32_t)s->answer_ack_off;
  return rcv_nxt;
}

static void answer_end(gyp_sess_t *s, uint32_t rcv_nxt) {
  if (!s->answer_gap) return;
  s->rcv_nxt = rcv_nxt;
  s->answer_gap = 0;
  s->answer_ack_off = 0;
  p.answer_ready = 0;
}

// The answer to engine data carries every venue byte not yet sent that fits
// one segment, the auto reply included, in place of the pure ACK
static void answer_data(gyp_sess_t *s, uint64_t cycle) {
  uint32_t stream_end = stream_base(s) + s->out_len;
  uint32_t rcv_nxt = answer_begin(s, cycle);
  int n = 0;
  if ((s->state == GYP_ESTABLISHED || s->state == GYP_CLOSE_WAIT) && !s->fin_sent &&
      s->snd_nxt == s->snd_max)
    n = clip(s, s->snd_max, s->cfg.mss, stream_end);
  s->answer_seq = s->snd_max;
  s->answer_len = n > 0 ? n : 0;
  if (n > 0) {
    emit_data(s, s->snd_max, n, 0, 0, 0);
    if (s->snd_una == s->snd_max) s->last_progress = p.now;
    s->snd_max += n;
    s->snd_nxt = s->snd_max;
  } else {
    send_ack(s);
  }
  answer_end(s, rcv_nxt);
}

void gyp_answer_next(int si, int gap, int32_t ack_off) {
  p.s[si].answer_gap = gap > 0 ? gap : 0;
  p.s[si].answer_ack_off = ack_off;
}

// ---- Venue output stream ----------------------------------------------------------

static void stream_append(gyp_sess_t *s, const uint8_t *bytes, int n) {
  if (s->out_len + n > s->out_cap) {
    s->out_cap = (s->out_len + n) * 2 + 4096;
    s->out = realloc(s->out, s->out_cap);
  }
  memcpy(s->out + s->out_len, bytes, n);
  s->out_len += n;
  if (p.hooks.venue_append) p.hooks.venue_append(sess_index(s), bytes, n);
}

static void log_msg(gyp_sess_t *s, const uint8_t *msg, int len) {
  if (s->log_count == s->log_cap) {
    s->log_cap = s->log_cap ? s->log_cap * 2 : 64;
    s->log = realloc(s->log, sizeof(uint8_t *) * s->log_cap);
    s->log_len = realloc(s->log_len, sizeof(int) * s->log_cap);
  }
  s->log[s->log_count] = malloc(len);
  memcpy(s->log[s->log_count], msg, len);
  s->log_len[s->log_count] = len;
  s->log_count++;
}

// Sequenced messages are numbered from 1 across connections and kept for
// replay. The venue's log index k holds message number k + 1.
void gyp_venue_msg(int si, const uint8_t *msg, int len) {
  gyp_sess_t *s = &p.s[si];
  uint8_t type = len >= 3 ? msg[2] : 0;
  int seqd = type == 0x4B || type == 0x46 || type == 0x55 || type == 0x43 || type == 0x42;
  if (seqd) {
    log_msg(s, msg, len);
    s->v_out_seq++;
  }
  stream_append(s, msg, len);
}

void gyp_send_raw_stream(int si, const uint8_t *bytes, int n) { stream_append(&p.s[si], bytes, n); }

static int msg_head(uint8_t *m, uint8_t type, int total) {
  memset(m, 0, total);
  gy_put16(m, (uint16_t)(total - 2));
  m[2] = type;
  return total;
}

void gyp_send_heartbeat(int si) {
  uint8_t m[3];
  gyp_venue_msg(si, m, msg_head(m, 0x48, 3));
}

void gyp_send_logout(int si) {
  uint8_t m[3];
  gyp_venue_msg(si, m, msg_head(m, 0x4F, 3));
}

void gyp_send_ack(int si, uint64_t clid, uint32_t leaves) {
  uint8_t m[16];
  msg_head(m, 0x4B, 16);
  gy_put64(m + 3, clid);
  gy_put32(m + 11, leaves);
  gyp_venue_msg(si, m, 16);
}

void gyp_send_fill(int si, uint64_t clid, uint32_t qty, uint64_t price, uint32_t leaves) {
  uint8_t m[35];
  msg_head(m, 0x46, 35);
  gy_put64(m + 3, clid);
  gy_put32(m + 11, qty);
  gy_put64(m + 15, price);
  gy_put32(m + 23, leaves);
  gy_put64(m + 27, 0xE0000000ull + p.s[si].v_out_seq);
  gyp_venue_msg(si, m, 35);
}

void gyp_send_reject(int si, uint64_t clid, uint8_t reason) {
  uint8_t m[12];
  msg_head(m, 0x55, 12);
  gy_put64(m + 3, clid);
  m[11] = reason;
  gyp_venue_msg(si, m, 12);
}

void gyp_send_cancel_ack(int si, uint64_t clid, uint32_t leaves, uint32_t cancelled) {
  uint8_t m[19];
  msg_head(m, 0x43, 19);
  gy_put64(m + 3, clid);
  gy_put32(m + 11, leaves);
  gy_put32(m + 15, cancelled);
  gyp_venue_msg(si, m, 19);
}

void gyp_send_bulletin(int si, uint8_t fill) {
  uint8_t m[512];
  int i;
  msg_head(m, 0x42, 512);
  for (i = 3; i < 512; i++) m[i] = (uint8_t)(fill + i);
  gyp_venue_msg(si, m, 512);
}

// ---- Venue input (messages from the engine) ----------------------------------------

static gyp_order_t *order_add(gyp_sess_t *s) {
  if (s->order_count == s->order_cap) {
    s->order_cap = s->order_cap ? s->order_cap * 2 : 64;
    s->orders = realloc(s->orders, sizeof(gyp_order_t) * s->order_cap);
  }
  memset(&s->orders[s->order_count], 0, sizeof(gyp_order_t));
  return &s->orders[s->order_count++];
}

static gyp_order_t *order_find(gyp_sess_t *s, uint64_t clid) {
  int i;
  for (i = s->order_count - 1; i >= 0; i--)
    if (s->orders[i].clid == clid && s->orders[i].type != 0x58) return &s->orders[i];
  return NULL;
}

static void venue_login(gyp_sess_t *s, const uint8_t *m) {
  uint8_t a[11];
  uint64_t user = gy_get64(m + 3);
  uint32_t next_in = gy_get32(m + 11);
  uint32_t figure, replay_from, k;
  int si = sess_index(s);

  if (user != s->cfg.user)
    peer_error(s, "peer %d: login user %016llx, configured %016llx", si,
               (unsigned long long)user, (unsigned long long)s->cfg.user);
  s->login_count++;
  s->login_next_in = next_in;
  figure = s->accept_override >= 0 ? (uint32_t)s->accept_override : s->v_in_expect;
  s->v_in_expect = figure;

  // R is the requested number unless a test moves it
  replay_from = next_in + (uint32_t)s->replay_offset;
  s->replay_from = replay_from;
  msg_head(a, 0x41, 11);
  gy_put32(a + 3, figure);
  gy_put32(a + 7, replay_from);
  stream_append(s, a, 11);
  s->logged_in = 1;

  // replay from R, with a heartbeat among the replayed messages if asked
  if (replay_from >= 1 && replay_from <= s->log_count)
    for (k = replay_from; k <= s->log_count; k++) {
      stream_append(s, s->log[k - 1], s->log_len[k - 1]);
      if (s->replay_heartbeat > 0 && k - replay_from + 1 == (uint32_t)s->replay_heartbeat) {
        msg_head(a, 0x48, 3);
        stream_append(s, a, 3);
      }
    }
}

static void venue_parse(gyp_sess_t *s) {
  int si = sess_index(s);
  while (s->in_len - s->in_parsed >= 3) {
    const uint8_t *m = s->in + s->in_parsed;
    int total = gy_get16(m) + 2;
    uint8_t type = m[2];
    gyp_order_t *o, *orig;
    if (s->in_len - s->in_parsed < (uint32_t)total) break;
    s->in_parsed += total;
    switch (type) {
      case 0x4C:
        if (total != 15) peer_error(s, "peer %d: login of %d bytes", si, total);
        else venue_login(s, m);
        break;
      case 0x48:
        if (total != 3) peer_error(s, "peer %d: heartbeat of %d bytes", si, total);
        if (s->heartbeats_rx) {
          uint64_t gap = p.now - s->hb_last;
          if (!s->hb_gap_min || gap < s->hb_gap_min) s->hb_gap_min = gap;
          if (gap > s->hb_gap_max) s->hb_gap_max = gap;
        }
        s->hb_last = p.now;
        s->heartbeats_rx++;
        break;
      case 0x4F:
        s->logouts_rx++;
        if (s->logged_in) {
          s->logged_in = 0;
          if (!s->logout_reply_off) gyp_send_logout(si);
        }
        break;
      case 0x4E:
      case 0x58:
      case 0x52:
        if ((type == 0x4E && total != 41) || (type == 0x58 && total != 19) ||
            (type == 0x52 && total != 31)) {
          peer_error(s, "peer %d: order type %02x of %d bytes", si, type, total);
          break;
        }
        if (!s->logged_in) peer_error(s, "peer %d: order before login", si);
        o = order_add(s);
        o->type = type;
        o->clid = gy_get64(m + 3);
        o->vseq = s->v_in_expect++;
        o->cycle = p.now;
        o->len = total < 64 ? total : 64;
        memcpy(o->msg, m, o->len);
        if (type == 0x4E) {
          o->price = gy_get64(m + 29);
          o->qty = gy_get32(m + 37);
        } else {
          o->orig = gy_get64(m + 11);
          if (type == 0x52) {
            o->price = gy_get64(m + 19);
            o->qty = gy_get32(m + 27);
          }
        }
        if (!s->auto_reply) break;
        if (type == 0x4E) {
          gyp_send_ack(si, o->clid, o->qty);
        } else if (type == 0x52) {
          gyp_send_ack(si, o->clid, o->qty);
        } else {
          orig = order_find(s, o->orig);
          gyp_send_cancel_ack(si, o->orig, 0, orig ? orig->qty : 0);
        }
        break;
      default:
        peer_error(s, "peer %d: unknown message type %02x length %d", si, type, total);
        break;
    }
  }
}

// ---- Receive from the engine --------------------------------------------------------

static gyp_sess_t *match(int port, const gy_parsed_t *f) {
  int i;
  for (i = 0; i < GYP_SESSIONS; i++) {
    gyp_sess_t *s = &p.s[i];
    if (!s->configured || s->cfg.port != port) continue;
    if (f->src_ip == s->cfg.eng_ip && f->dst_ip == s->cfg.ven_ip &&
        f->src_port == s->cfg.eng_port && f->dst_port == s->cfg.ven_port)
      return s;
  }
  return NULL;
}

static void new_connection(gyp_sess_t *s, const gy_parsed_t *f) {
  int si = sess_index(s);
  s->state = GYP_SYN_RCVD;
  s->eng_iss = f->seq;
  s->rcv_nxt = f->seq + 1;
  s->snd_una = s->cfg.iss;
  s->snd_nxt = s->cfg.iss + 1;
  s->snd_max = s->cfg.iss + 1;
  s->eng_ws = (f->wscale >= 0 && s->cfg.wscale >= 0) ? f->wscale : 0;
  s->eng_right = s->cfg.iss + 1 + f->window;
  s->fin_rcvd = 0;
  s->fin_sent = 0;
  s->out_len = 0;
  s->in_len = 0;
  s->in_parsed = 0;
  s->logged_in = 0;
  s->dupacks = 0;
  s->last_progress = p.now;
  if (s->ooo) ((ooo_t *)s->ooo)->n = 0;
  s->eng_data_seen = 0;
  s->conns++;
  if (p.hooks.conn_open) p.hooks.conn_open(si);
}

static void check_headers(gyp_sess_t *s, const gy_parsed_t *f) {
  int si = sess_index(s);
  if (!f->ip_csum_ok) peer_error(s, "peer %d: engine frame with a bad IP checksum", si);
  if (!f->tcp_csum_ok) peer_error(s, "peer %d: engine frame with a bad TCP checksum", si);
  if (memcmp(f->dst_mac, s->cfg.ven_mac, 6) || memcmp(f->src_mac, s->cfg.eng_mac, 6))
    peer_error(s, "peer %d: engine frame MAC addresses differ from the template", si);
  if (f->vlan != s->cfg.vlan || (f->vlan && f->tci != s->cfg.tci))
    peer_error(s, "peer %d: engine frame VLAN %d tci %04x, template %d %04x", si, f->vlan,
               f->tci, s->cfg.vlan, s->cfg.tci);
  if (f->ttl != s->cfg.ttl) peer_error(s, "peer %d: engine TTL %d, template %d", si, f->ttl,
                                       s->cfg.ttl);
  if (f->ip_options || f->ip_fragment)
    peer_error(s, "peer %d: engine frame with IP options or fragment bits", si);
  if (f->other_options) peer_error(s, "peer %d: engine frame with an unsupported option", si);
}

// ---- Engine data above RCV.NXT -------------------------------------------------------

static void in_append(gyp_sess_t *s, const uint8_t *bytes, uint32_t n) {
  if (s->in_len + n > s->in_cap) {
    s->in_cap = (s->in_len + n) * 2 + 4096;
    s->in = realloc(s->in, s->in_cap);
  }
  memcpy(s->in + s->in_len, bytes, n);
  s->in_len += n;
}

static void ooo_store(gyp_sess_t *s, uint32_t seq, const uint8_t *bytes, int len) {
  ooo_t *o;
  if (!s->ooo) s->ooo = calloc(1, sizeof(ooo_t));
  o = s->ooo;
  if (len > OOO_BYTES || o->n == OOO_SEGS) return;
  o->seq[o->n] = seq;
  o->len[o->n] = len;
  memcpy(o->data[o->n], bytes, len);
  o->n++;
}

static void ooo_remove(ooo_t *o, int i) {
  o->n--;
  if (i == o->n) return;
  o->seq[i] = o->seq[o->n];
  o->len[i] = o->len[o->n];
  memcpy(o->data[i], o->data[o->n], o->len[o->n]);
}

static void ooo_drain(gyp_sess_t *s) {
  ooo_t *o = s->ooo;
  int i, moved = 1;
  if (!o) return;
  while (moved) {
    moved = 0;
    for (i = 0; i < o->n; i++) {
      uint32_t end = o->seq[i] + (uint32_t)o->len[i];
      if (gy_seq_le(end, s->rcv_nxt)) {
        ooo_remove(o, i);
        moved = 1;
        break;
      }
      if (gy_seq_le(o->seq[i], s->rcv_nxt)) {
        uint32_t skip = s->rcv_nxt - o->seq[i];
        in_append(s, o->data[i] + skip, end - s->rcv_nxt);
        s->rcv_nxt = end;
        ooo_remove(o, i);
        moved = 1;
        break;
      }
    }
  }
}

static void engine_frame(gyp_sess_t *s, const gy_parsed_t *fp, const uint8_t *frame,
                         uint64_t cycle);

// The right edge RCV.NXT + RCV.WND that the engine advertises must never
// move left within a connection (RFC 9293, section 3.8.6). It is checked as
// the frame leaves the engine, before the link impairs it, so a frame that
// the link reorders does not count.
static void adv_edge_check(gyp_sess_t *s, const gy_parsed_t *f, uint64_t cycle) {
  uint32_t right = f->ack + ((uint32_t)f->window << s->eng_ws);
  s->adv_checked++;
  if (s->adv_seen && gy_seq_lt(right, s->adv_right)) {
    s->adv_shrinks++;
    peer_error(s, "peer %d: engine ACK %u window %u at cycle %llu moves the right edge left "
               "by %u to %u", sess_index(s), f->ack, f->window, (unsigned long long)cycle,
               s->adv_right - right, right);
  }
  if (!s->adv_seen || gy_seq_gt(right, s->adv_right)) s->adv_right = right;
  s->adv_seen = 1;
}

// Loss, duplication and reordering of the engine's frames apply to data
// segments and pure ACKs. SYN, FIN and RST always arrive, so that every
// test opens and closes its connections.
void gyp_rx_frame(int port, const uint8_t *frame, int len, uint64_t cycle) {
  gy_parsed_t f;
  gyp_sess_t *s;
  int si, fin, syn, rst, impairable;

  p.now = cycle;
  if (gy_parse(frame, len, &f) <= 0 || !f.is_tcp) return;
  s = match(port, &f);
  if (!s) return;
  si = sess_index(s);
  check_headers(s, &f);
  syn = (f.flags & GY_TCP_SYN) != 0;
  fin = (f.flags & GY_TCP_FIN) != 0;
  rst = (f.flags & GY_TCP_RST) != 0;
  if (syn) s->adv_seen = 0;
  else if (!rst && (f.flags & GY_TCP_ACK)) adv_edge_check(s, &f, cycle);
  if (p.hooks.engine_seg) p.hooks.engine_seg(si, f.seq, (uint32_t)f.pay_len, syn, fin, rst);

  impairable = !syn && !fin && !rst && s->state != GYP_CLOSED;
  if (impairable && f.pay_len > 0 && s->tx_drop_count > 0) {
    if (s->tx_drop_skip > 0) {
      s->tx_drop_skip--;
    } else {
      s->tx_drop_count--;
      s->tx_dropped++;
      s->tx_impaired = 1;
      return;
    }
  }
  // new data is lost while retransmissions pass
  if (impairable && f.pay_len > 0 && s->tx_drop_new &&
      (!s->eng_data_seen || !gy_seq_lt(f.seq, s->eng_data_end))) {
    s->eng_data_end = f.seq + (uint32_t)f.pay_len;
    s->eng_data_seen = 1;
    s->tx_dropped++;
    s->tx_impaired = 1;
    return;
  }
  if (impairable && f.pay_len == 0 && s->tx_ack_drop_count > 0) {
    s->tx_ack_drop_count--;
    s->tx_dropped++;
    return;
  }
  if (impairable && p.tx_loss_pm && gy_rng_chance(&p.rng, p.tx_loss_pm)) {
    s->tx_dropped++;
    s->tx_impaired = 1;
    return;
  }
  if (impairable && p.tx_reorder_pm && !p.tx_held_len[port] &&
      gy_rng_chance(&p.rng, p.tx_reorder_pm)) {
    memcpy(p.tx_held[port], frame, len);
    p.tx_held_len[port] = len;
    p.tx_held_cycle[port] = cycle;
    s->tx_reordered++;
    s->tx_impaired = 1;
    return;
  }
  engine_frame(s, &f, frame, cycle);
  if (impairable && p.tx_dup_pm && gy_rng_chance(&p.rng, p.tx_dup_pm)) {
    s->tx_duplicated++;
    s->tx_impaired = 1;
    if (s->state != GYP_CLOSED) engine_frame(s, &f, frame, cycle);
  }
  if (p.tx_held_len[port]) {
    int held = p.tx_held_len[port];
    p.tx_held_len[port] = 0;
    if (gy_parse(p.tx_held[port], held, &f) > 0 && (s = match(port, &f)) != NULL &&
        s->state != GYP_CLOSED)
      engine_frame(s, &f, p.tx_held[port], cycle);
  }
}

static void engine_frame(gyp_sess_t *s, const gy_parsed_t *fp, const uint8_t *frame,
                         uint64_t cycle) {
  gy_parsed_t f = *fp;
  int si = sess_index(s);
  int fin, syn, rst, ack, answer_fin;
  uint32_t seg_end, rcv_nxt;

  syn = (f.flags & GY_TCP_SYN) != 0;
  fin = (f.flags & GY_TCP_FIN) != 0;
  rst = (f.flags & GY_TCP_RST) != 0;
  ack = (f.flags & GY_TCP_ACK) != 0;

  if (rst) {
    s->rst_rx++;
    if (ack || f.ack != 0)
      peer_error(s, "peer %d: engine RST with flags %02x and Ack %08x, want RST alone and Ack 0", si,
                 f.flags, f.ack);
    if (s->state != GYP_CLOSED) {
      s->closed_at = cycle;
      s->closes++;
    }
    s->state = GYP_CLOSED;
    s->logged_in = 0;
    return;
  }
  if (syn) {
    s->syn_count++;
    s->syn_at = cycle;
    s->last_syn_seq = f.seq;
    // A refusing venue answers with RST and ACK of the SYN, as a closed
    // port. A silent one (mode 2) leaves the SYN unanswered.
    if (s->refuse_syn) {
      s->state = GYP_CLOSED;
      s->rcv_nxt = f.seq + 1;
      if (s->refuse_syn == 2) return;
      s->refusals++;
      s->closed_at = cycle;
      send_tcp(s, 0, GY_TCP_RST | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
      return;
    }
    if (ack) peer_error(s, "peer %d: engine sent SYN-ACK", si);
    if (f.mss != s->cfg.eng_mss)
      peer_error(s, "peer %d: SYN MSS %d, configured %d", si, f.mss, s->cfg.eng_mss);
    if (f.wscale != s->cfg.eng_wscale)
      peer_error(s, "peer %d: SYN window scale %d, configured %d", si, f.wscale,
                 s->cfg.eng_wscale);
    if (s->state != GYP_SYN_RCVD || f.seq != s->eng_iss) new_connection(s, &f);
    if (s->answer_gap) {
      s->answer_seq = s->cfg.iss;
      s->answer_len = 0;
    }
    rcv_nxt = answer_begin(s, cycle);
    send_tcp(s, s->cfg.iss, GY_TCP_SYN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
    answer_end(s, rcv_nxt);
    return;
  }
  if (s->state == GYP_CLOSED) return;

  // retransmissions of engine data, counted before a deaf venue drops them
  if (f.pay_len > 0 && !fin) {
    uint32_t end = f.seq + (uint32_t)f.pay_len;
    int keepalive = f.pay_len == 1 && s->eng_data_seen && end == s->eng_data_end;
    if (s->eng_data_seen && gy_seq_lt(f.seq, s->eng_data_end) && !keepalive) {
      if (!s->rtx_segs) s->rtx_len_first = f.pay_len;
      if (f.pay_len > s->rtx_len_max) s->rtx_len_max = f.pay_len;
      s->rtx_segs++;
    }
    if (!s->eng_data_seen || gy_seq_gt(end, s->eng_data_end)) s->eng_data_end = end;
    s->eng_data_seen = 1;
  }

  // a deaf venue loses the engine's data, as if the link dropped it
  if (s->deaf && (f.pay_len > 0 || fin)) return;
  if (f.mss >= 0 || f.wscale >= 0) peer_error(s, "peer %d: option on a non-SYN segment", si);

  s->eng_wnd_raw = f.window;
  s->eng_ack_raw = f.ack;
  if (ack && f.pay_len == 0 && !fin) {
    s->eng_acks_rx++;
    if (f.ack == s->snd_una && s->snd_una != s->snd_max) s->dup_acks_rx++;
  }

  // ACK processing
  if (ack) {
    if (s->state == GYP_SYN_RCVD && f.ack == s->cfg.iss + 1) {
      s->state = GYP_ESTABLISHED;
      s->snd_una = f.ack;
      s->last_ack = f.ack;
      s->last_progress = cycle;
    }
    if (gy_seq_gt(f.ack, s->snd_max)) {
      peer_error(s, "peer %d: ACK %u above SND.MAX %u", si, f.ack, s->snd_max);
    } else if (gy_seq_gt(f.ack, s->snd_una)) {
      s->snd_una = f.ack;
      if (gy_seq_lt(s->snd_nxt, s->snd_una)) s->snd_nxt = s->snd_una;
      s->dupacks = 0;
      s->last_progress = cycle;
    } else if (f.ack == s->snd_una && f.pay_len == 0 && !fin && s->snd_una != s->snd_max &&
               (uint32_t)f.window << s->eng_ws == s->last_wnd) {
      if (++s->dupacks == 3 && !s->no_fast_rtx) {
        uint32_t n = (s->fin_sent ? s->fin_seq : s->snd_max) - s->snd_una;
        if (n > s->cfg.mss) n = s->cfg.mss;
        if (n > 0) {
          emit_data(s, s->snd_una, (int)n, 0, 0, 0);
          s->retransmits++;
        }
      }
    }
    if (gy_seq_ge(f.ack, s->snd_una)) {
      s->eng_right = f.ack + ((uint32_t)f.window << s->eng_ws);
      s->last_wnd = (uint32_t)f.window << s->eng_ws;
    }
    if (s->state == GYP_LAST_ACK && s->fin_sent && f.ack == s->fin_seq + 1) {
      s->state = GYP_CLOSED;
      s->fin_ack_at = cycle;
      s->closed_at = cycle;
      s->closes++;
      return;
    }
  }

  // keepalive: at most one byte just below RCV.NXT
  if (!fin && f.pay_len <= 1 && f.seq + 1 == s->rcv_nxt &&
      (s->state == GYP_ESTABLISHED || s->state == GYP_CLOSE_WAIT)) {
    if (s->keepalives_rx) {
      uint64_t gap = cycle - s->ka_last;
      if (!s->ka_gap_min || gap < s->ka_gap_min) s->ka_gap_min = gap;
      if (gap > s->ka_gap_max) s->ka_gap_max = gap;
    }
    s->ka_last = cycle;
    s->keepalives_rx++;
    if (!s->ignore_keepalive && !s->hold_acks) send_ack(s);
    return;
  }

  // data
  seg_end = f.seq + (uint32_t)f.pay_len;
  if (f.pay_len > 0) {
    s->data_rx_segs++;
    if (gy_seq_gt(f.seq, s->rcv_nxt)) {
      s->ooo_rx++;
      s->dupacks_sent++;
      ooo_store(s, f.seq, frame + f.pay_off, f.pay_len);
    } else if (gy_seq_gt(seg_end, s->rcv_nxt)) {
      uint32_t skip = s->rcv_nxt - f.seq;
      in_append(s, frame + f.pay_off + skip, seg_end - s->rcv_nxt);
      s->rcv_nxt = seg_end;
      ooo_drain(s);
      venue_parse(s);
    }
  }
  if (fin && f.seq + (uint32_t)f.pay_len == s->rcv_nxt && !s->fin_rcvd) {
    s->fin_rcvd = 1;
    s->fin_rx_at = cycle;
    s->rcv_nxt++;
    s->state = s->state == GYP_FIN_WAIT ? GYP_CLOSED : GYP_CLOSE_WAIT;
    if (s->state == GYP_CLOSED) {
      s->closed_at = cycle;
      s->closes++;
    }
  }
  // With fin_with_ack the venue's own FIN is the only reply to the engine's
  // FIN, so one segment acknowledges it and closes the venue side. A venue
  // that holds its ACKs takes the data and acknowledges it only in the pure
  // ACKs that a test sends.
  answer_fin = s->state == GYP_CLOSE_WAIT && !s->fin_sent && !s->hold_fin;
  if ((f.pay_len > 0 || fin) && !(answer_fin && s->fin_with_ack) && !s->hold_acks) {
    if (s->answer_gap && f.pay_len > 0) answer_data(s, cycle);
    else send_ack(s);
  }
  if (answer_fin) {
    s->fin_sent = 1;
    s->fin_seq = s->snd_max;
    send_tcp(s, s->snd_max, GY_TCP_FIN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
    s->snd_max++;
    s->snd_nxt = s->snd_max;
    s->last_progress = cycle;
    s->state = GYP_LAST_ACK;
  }
}

// ---- Transmit scheduling -----------------------------------------------------------

static int next_size(gyp_sess_t *s) {
  if (s->seg_script_len) return s->seg_script[s->seg_script_pos];
  return (int)gy_rng_range(&p.rng, (uint32_t)s->seg_min, (uint32_t)s->seg_max);
}

static void size_used(gyp_sess_t *s) {
  if (s->seg_script_len) s->seg_script_pos = (s->seg_script_pos + 1) % s->seg_script_len;
}

static int window_room(gyp_sess_t *s, uint32_t seq) {
  int32_t room = (int32_t)(s->eng_right - seq);
  return room < 0 ? 0 : room;
}

static int clip(gyp_sess_t *s, uint32_t seq, int n, uint32_t limit) {
  int room = window_room(s, seq);
  uint32_t avail = limit - seq;
  if ((uint32_t)n > avail) n = (int)avail;
  if (n > s->cfg.mss) n = s->cfg.mss;
  // A scripted length waits for window room rather than being cut, so a
  // length sweep sends every length it names.
  if (n > room) n = s->seg_script_len ? 0 : room;
  return n;
}

void gyp_tick(uint64_t cycle) {
  int i, port, n;
  p.now = cycle;
  for (i = 0; i < GYP_SESSIONS; i++) {
    gyp_sess_t *s = &p.s[i];
    uint32_t stream_end, data_end;
    if (!s->configured) continue;
    if (s->state != GYP_ESTABLISHED && s->state != GYP_CLOSE_WAIT && s->state != GYP_LAST_ACK)
      continue;
    stream_end = stream_base(s) + s->out_len;
    data_end = s->fin_sent ? s->fin_seq : s->snd_max;

    // retransmission timeout goes back to SND.UNA
    if (s->snd_una != s->snd_max && cycle - s->last_progress > p.rto) {
      s->snd_nxt = s->snd_una;
      s->last_progress = cycle;
      s->retransmits++;
    }
    while (gy_seq_lt(s->snd_nxt, data_end)) {
      n = clip(s, s->snd_nxt, next_size(s), data_end);
      if (n <= 0) break;
      size_used(s);
      emit_data(s, s->snd_nxt, n, 0, 0, 0);
      s->snd_nxt += n;
    }

    // The FIN's sequence number carries no byte, so it is resent as a FIN
    // once the data before it has gone again.
    if (s->fin_sent && s->snd_nxt == s->fin_seq && gy_seq_lt(s->snd_una, s->snd_max)) {
      send_tcp(s, s->fin_seq, GY_TCP_FIN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
      s->snd_nxt = s->snd_max;
    }
    if (!s->seg_auto || s->fin_sent) continue;
    while (gy_seq_lt(s->snd_max, stream_end) && s->snd_nxt == s->snd_max) {
      n = clip(s, s->snd_max, next_size(s), stream_end);
      if (n <= 0) break;
      size_used(s);
      emit_data(s, s->snd_max, n, 0, 0, 0);
      s->snd_max += n;
      s->snd_nxt = s->snd_max;
      s->last_progress = cycle;
    }
  }
  for (port = 0; port < GYP_PORTS; port++) {
    queue_t *q = &p.q[port];
    if (p.tx_held_len[port] && cycle - p.tx_held_cycle[port] > 200) {
      gy_parsed_t f;
      gyp_sess_t *s;
      int held = p.tx_held_len[port];
      p.tx_held_len[port] = 0;
      if (gy_parse(p.tx_held[port], held, &f) > 0 && (s = match(port, &f)) != NULL &&
          s->state != GYP_CLOSED)
        engine_frame(s, &f, p.tx_held[port], cycle);
    }
    int k = 0;
    while (k < q->has_held) {
      gyp_frame_t h;
      if (cycle - q->held_cycle[k] <= 200) {
        k++;
        continue;
      }
      h = q->held[k];
      q->held[k] = q->held[q->has_held - 1];
      q->held_cycle[k] = q->held_cycle[q->has_held - 1];
      q->has_held--;
      h.id = ++p.next_id;
      h.ready = cycle;
      q_put(port, &h);
    }
  }
}

int gyp_push_segment(int si, int len, int bad_fcs, int bad_tcp, int err_char) {
  gyp_sess_t *s = &p.s[si];
  uint32_t stream_end = stream_base(s) + s->out_len;
  int n;
  if (s->state != GYP_ESTABLISHED && s->state != GYP_CLOSE_WAIT) return 0;
  if (s->snd_nxt != s->snd_max) return 0;
  n = clip(s, s->snd_max, len, stream_end);
  if (n <= 0) return 0;
  emit_data(s, s->snd_max, n, bad_fcs, bad_tcp, err_char);
  if (s->snd_una == s->snd_max) s->last_progress = p.now;
  s->snd_max += n;
  s->snd_nxt = s->snd_max;
  return n;
}

int gyp_send_range(int si, uint32_t off, int len, int bad_fcs, int bad_tcp) {
  gyp_sess_t *s = &p.s[si];
  uint32_t seq = stream_base(s) + off;
  if (gy_seq_gt(seq + len, s->snd_max)) return 0;
  emit_data(s, seq, len, bad_fcs, bad_tcp, 0);
  return len;
}

// New bytes with the given TCP flags and an Ack field ack_off past RCV.NXT,
// for the acceptance checks that a synchronized receiver applies to data
int gyp_push_flags(int si, int len, uint8_t flags, int32_t ack_off) {
  gyp_sess_t *s = &p.s[si];
  uint32_t stream_end = stream_base(s) + s->out_len;
  uint32_t rcv_nxt = s->rcv_nxt;
  int n;
  if (s->state != GYP_ESTABLISHED && s->state != GYP_CLOSE_WAIT) return 0;
  if (s->snd_nxt != s->snd_max) return 0;
  n = clip(s, s->snd_max, len, stream_end);
  if (n <= 0) return 0;
  s->rcv_nxt = rcv_nxt + (uint32_t)ack_off;
  send_tcp(s, s->snd_max, flags, s->snd_max - stream_base(s), n, 0, 0, 0, 0);
  s->rcv_nxt = rcv_nxt;
  if (s->snd_una == s->snd_max) s->last_progress = p.now;
  s->snd_max += n;
  s->snd_nxt = s->snd_max;
  return n;
}

// One pure ACK of RCV.NXT with the window now set
void gyp_send_pure_ack(int si) {
  gyp_sess_t *s = &p.s[si];
  if (s->state == GYP_CLOSED || s->state == GYP_SYN_RCVD) return;
  send_ack(s);
}

void gyp_send_rst(int si) {
  gyp_sess_t *s = &p.s[si];
  send_tcp(s, s->snd_max, GY_TCP_RST | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
  if (s->state != GYP_CLOSED) {
    s->closed_at = p.now;
    s->closes++;
  }
  s->state = GYP_CLOSED;
}

// RST at SND.NXT plus seq_off, with the ACK flag and RCV.NXT plus ack_off
// when with_ack is set. The venue keeps its connection unless close is set,
// so a test can send an RST that the engine must ignore.
void gyp_send_rst_at(int si, int32_t seq_off, int with_ack, int32_t ack_off, int close) {
  gyp_sess_t *s = &p.s[si];
  uint32_t rcv_nxt = s->rcv_nxt;
  s->rcv_nxt = rcv_nxt + (uint32_t)ack_off;
  send_tcp(s, s->snd_max + (uint32_t)seq_off, GY_TCP_RST | (with_ack ? GY_TCP_ACK : 0), 0, 0, 0,
           0, 0, 0);
  s->rcv_nxt = rcv_nxt;
  if (!close) return;
  s->closed_at = p.now;
  if (s->state != GYP_CLOSED) s->closes++;
  s->state = GYP_CLOSED;
}

// SYN-ACK from the venue's ISS whose ACK is RCV.NXT plus ack_off, sent
// without a SYN to answer, so that a test can offer one the engine must drop
void gyp_send_synack_at(int si, int32_t ack_off) {
  gyp_sess_t *s = &p.s[si];
  uint32_t rcv_nxt = s->rcv_nxt;
  s->rcv_nxt = rcv_nxt + (uint32_t)ack_off;
  send_tcp(s, s->cfg.iss, GY_TCP_SYN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
  s->rcv_nxt = rcv_nxt;
}

// Venue FIN: an active close from ESTABLISHED, or the FIN held back in
// CLOSE-WAIT
void gyp_send_fin(int si) {
  gyp_sess_t *s = &p.s[si];
  if ((s->state != GYP_ESTABLISHED && s->state != GYP_CLOSE_WAIT) || s->fin_sent) return;
  s->fin_sent = 1;
  s->fin_seq = s->snd_max;
  send_tcp(s, s->snd_max, GY_TCP_FIN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
  s->snd_max++;
  s->snd_nxt = s->snd_max;
  s->last_progress = p.now;
  s->state = s->state == GYP_ESTABLISHED ? GYP_FIN_WAIT : GYP_LAST_ACK;
}

// The same FIN again, as if its ACK had been lost
void gyp_resend_fin(int si) {
  gyp_sess_t *s = &p.s[si];
  if (!s->fin_sent) return;
  send_tcp(s, s->fin_seq, GY_TCP_FIN | GY_TCP_ACK, 0, 0, 0, 0, 0, 0);
}

int gyp_unsent(int si) {
  gyp_sess_t *s = &p.s[si];
  return (int)(stream_base(s) + s->out_len - s->snd_max);
}

int gyp_unacked(int si) {
  gyp_sess_t *s = &p.s[si];
  return (int)(s->snd_max - s->snd_una);
}

uint32_t gyp_stream_len(int si) { return p.s[si].out_len; }

// ---- Control --------------------------------------------------------------------

void gyp_init(uint64_t seed, const gyp_hooks_t *hooks) {
  int i;
  for (i = 0; i < GYP_SESSIONS; i++) {
    uint32_t k;
    free(p.s[i].out);
    free(p.s[i].in);
    free(p.s[i].orders);
    for (k = 0; k < p.s[i].log_count; k++) free(p.s[i].log[k]);
    free(p.s[i].log);
    free(p.s[i].log_len);
    free(p.s[i].seg_script);
    free(p.s[i].ooo);
  }
  for (i = 0; i < GYP_PORTS; i++) free(p.q[i].f);
  memset(&p, 0, sizeof(p));
  gy_rng_seed(&p.rng, seed);
  if (hooks) p.hooks = *hooks;
  p.reorder_depth = 1;
  // The venue's timeout stays well above the engine's delayed ACK, which the
  // specification leaves open, so that only lost segments are retransmitted.
  p.rto = 50000;
  p.delay = 16;
}

// The engine lost every connection: the peer drops its connections and
// queued frames but keeps the venue's sequence log for replay.
void gyp_reset(void) {
  int i;
  for (i = 0; i < GYP_SESSIONS; i++) {
    p.s[i].state = GYP_CLOSED;
    p.s[i].logged_in = 0;
    p.s[i].answer_gap = 0;
  }
  p.answer_ready = 0;
  for (i = 0; i < GYP_PORTS; i++) {
    p.q[i].head = p.q[i].tail = 0;
    p.q[i].has_held = 0;
    p.tx_held_len[i] = 0;
  }
}

void gyp_config(int si, const gyp_cfg_t *cfg) {
  gyp_sess_t *s = &p.s[si];
  // The venue keeps its sequence numbers and replay log when the engine
  // configures a session again after a reset.
  if (!s->configured) {
    s->v_out_seq = 1;
    s->v_in_expect = 1;
  }
  s->configured = 1;
  s->cfg = *cfg;
  s->state = GYP_CLOSED;
  s->accept_override = -1;
  s->auto_reply = 1;
  s->seg_auto = 1;
  s->seg_min = 1;
  s->seg_max = cfg->mss;
}

gyp_sess_t *gyp_sess(int si) { return &p.s[si]; }

// Rates are per mille. A larger figure would make every draw hit, so it is
// reported rather than taken.
static int rates_valid(uint32_t loss_pm, uint32_t dup_pm, uint32_t reorder_pm) {
  if (loss_pm <= 1000 && dup_pm <= 1000 && reorder_pm <= 1000) return 1;
  peer_error(NULL, "peer: impairment rates %u %u %u per mille, at most 1000 allowed", loss_pm,
             dup_pm, reorder_pm);
  return 0;
}

void gyp_set_impair(uint32_t loss_pm, uint32_t dup_pm, uint32_t reorder_pm) {
  if (!rates_valid(loss_pm, dup_pm, reorder_pm)) return;
  p.loss_pm = loss_pm;
  p.dup_pm = dup_pm;
  p.reorder_pm = reorder_pm;
}

void gyp_set_rto(uint64_t cycles) { p.rto = cycles; }
void gyp_set_delay(uint64_t cycles) { p.delay = cycles; }

void gyp_set_segmentation(int si, int automatic, int min, int max) {
  p.s[si].seg_auto = automatic;
  p.s[si].seg_min = min < 1 ? 1 : min;
  p.s[si].seg_max = max < p.s[si].seg_min ? p.s[si].seg_min : max;
}

void gyp_set_seg_script(int si, const int *sizes, int n) {
  gyp_sess_t *s = &p.s[si];
  free(s->seg_script);
  s->seg_script = NULL;
  s->seg_script_len = 0;
  s->seg_script_pos = 0;
  if (n <= 0) return;
  s->seg_script = malloc(sizeof(int) * n);
  memcpy(s->seg_script, sizes, sizeof(int) * n);
  s->seg_script_len = n;
}

void gyp_set_accept_figure(int si, int64_t figure) { p.s[si].accept_override = figure; }
void gyp_set_replay_offset(int si, int32_t offset) { p.s[si].replay_offset = offset; }
void gyp_set_replay_heartbeat(int si, int after) { p.s[si].replay_heartbeat = after; }
void gyp_set_auto_reply(int si, int on) { p.s[si].auto_reply = on; }
void gyp_set_window(int si, uint32_t bytes) { p.s[si].cfg.rcv_wnd = bytes; }
void gyp_set_deaf(int si, int on) { p.s[si].deaf = on; }
void gyp_set_fast_rtx(int si, int on) { p.s[si].no_fast_rtx = !on; }
void gyp_corrupt_next(int si) { p.s[si].corrupt_next = 1; }

void gyp_set_reorder_depth(int depth) {
  p.reorder_depth = depth < 1 ? 1 : depth > HELD_MAX ? HELD_MAX : depth;
}

void gyp_set_tx_impair(uint32_t loss_pm, uint32_t dup_pm, uint32_t reorder_pm) {
  if (!rates_valid(loss_pm, dup_pm, reorder_pm)) return;
  p.tx_loss_pm = loss_pm;
  p.tx_dup_pm = dup_pm;
  p.tx_reorder_pm = reorder_pm;
}

void gyp_drop_tx(int si, int skip, int count) {
  p.s[si].tx_drop_skip = skip;
  p.s[si].tx_drop_count = count;
}

void gyp_drop_tx_acks(int si, int count) { p.s[si].tx_ack_drop_count = count; }
void gyp_drop_tx_new(int si, int on) { p.s[si].tx_drop_new = on; }
void gyp_set_refuse_syn(int si, int on) { p.s[si].refuse_syn = on; }
void gyp_set_ignore_keepalive(int si, int on) { p.s[si].ignore_keepalive = on; }
void gyp_set_hold_fin(int si, int on) { p.s[si].hold_fin = on; }
void gyp_set_fin_with_ack(int si, int on) { p.s[si].fin_with_ack = on; }
void gyp_set_logout_reply(int si, int on) { p.s[si].logout_reply_off = !on; }
void gyp_set_hold_acks(int si, int on) { p.s[si].hold_acks = on; }
