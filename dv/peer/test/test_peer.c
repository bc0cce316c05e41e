// =============================================================================
// test_peer.c : Self-test of the venue peer and the PCS models
// =============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gy_net.h"
#include "gy_pcs.h"
#include "gy_peer.h"

static int failures;

#define CHECK(cond, ...)                 \
  do {                                   \
    if (!(cond)) {                       \
      printf("  check failed: ");        \
      printf(__VA_ARGS__);               \
      printf("\n");                      \
      failures++;                        \
    }                                    \
  } while (0)

// ---- A small engine stand-in ------------------------------------------------------

static struct {
  gyp_cfg_t cfg;
  uint32_t  iss;
  uint32_t  snd_nxt;
  uint32_t  rcv_nxt;
  int       established;
  uint8_t   rx[1 << 16];
  uint32_t  rx_len;
  int       frames;
  int       fcs_bad;
  int       csum_bad;
  int       bad_start;
  int       min_gap;
  int       syn_ack_ok;
  uint64_t  now;
  uint16_t  ip_id;
  int       fins;
  int       fin_bytes;
  uint16_t  window;
  int       pure_acks;
  uint32_t  last_pure_ack;
  uint16_t  last_window;
  uint64_t  last_start;
  uint8_t   last_flags;
  uint32_t  last_ack;
  int       last_pay;
  uint8_t   last_type;
  uint64_t  start_log[64];  // start cycle and payload of good frames, by count
  int       pay_log[64];
  int       good;
} e;

static void on_error(const char *text) {
  printf("  error: %s\n", text);
  failures++;
}

static void engine_send(uint8_t flags, const uint8_t *pay, int len, int syn) {
  gy_tcp_build_t b;
  uint8_t f[GY_FRAME_MAX];
  int n;
  memset(&b, 0, sizeof(b));
  memcpy(b.dst_mac, e.cfg.ven_mac, 6);
  memcpy(b.src_mac, e.cfg.eng_mac, 6);
  b.vlan = e.cfg.vlan;
  b.tci = e.cfg.tci;
  b.src_ip = e.cfg.eng_ip;
  b.dst_ip = e.cfg.ven_ip;
  b.ttl = e.cfg.ttl;
  b.ip_id = e.ip_id++;
  b.src_port = e.cfg.eng_port;
  b.dst_port = e.cfg.ven_port;
  b.seq = syn ? e.iss : e.snd_nxt;
  b.ack = e.rcv_nxt;
  b.flags = flags;
  b.window = e.window;
  b.mss = syn ? e.cfg.eng_mss : -1;
  b.wscale = syn ? e.cfg.eng_wscale : -1;
  b.payload = pay;
  b.pay_len = len;
  n = gy_build_tcp(f, &b);
  if (!syn) e.snd_nxt += len;
  gyp_rx_frame(e.cfg.port, f, n, e.now);
}

// Frames from the peer reach this stand-in through the receive encoder and
// the transmit decoder, so both PCS halves and the FCS are exercised.
static void on_wire_frame(int port, const gypcs_tx_frame_t *w) {
  gy_parsed_t p;
  (void)port;
  e.frames++;
  if (!w->fcs_ok) {
    e.fcs_bad++;
    return;
  }
  if (!w->preamble_ok || (w->start_lane != 0 && w->start_lane != 4)) e.bad_start++;
  if (w->gap >= 0 && w->gap < e.min_gap) e.min_gap = w->gap;
  if (gy_parse(w->data, w->len - 4, &p) <= 0 || !p.is_tcp) return;
  if (!p.ip_csum_ok || !p.tcp_csum_ok) {
    e.csum_bad++;
    return;
  }
  e.start_log[e.good % 64] = w->start_cycle;
  e.pay_log[e.good % 64] = p.pay_len;
  e.good++;
  e.last_start = w->start_cycle;
  e.last_flags = p.flags;
  e.last_ack = p.ack;
  e.last_pay = p.pay_len;
  e.last_type = p.pay_len >= 3 ? w->data[p.pay_off + 2] : 0;
  if (p.flags & GY_TCP_FIN) e.fins++;
  if ((p.flags & GY_TCP_ACK) && !(p.flags & (GY_TCP_SYN | GY_TCP_FIN | GY_TCP_RST)) &&
      p.pay_len == 0) {
    e.pure_acks++;
    e.last_pure_ack = p.ack;
    e.last_window = p.window;
  }
  if (gyp_sess(0)->fin_sent && p.pay_len > 0 && gy_seq_ge(p.seq + p.pay_len, gyp_sess(0)->fin_seq + 1))
    e.fin_bytes++;
  if (p.flags & GY_TCP_SYN) {
    e.syn_ack_ok = (p.flags & GY_TCP_ACK) && p.mss == e.cfg.mss && p.wscale == e.cfg.wscale &&
                   p.ack == e.iss + 1;
    e.rcv_nxt = p.seq + 1;
    e.established = 1;
    engine_send(GY_TCP_ACK, NULL, 0, 0);
    return;
  }
  if (p.pay_len > 0) {
    if (p.seq == e.rcv_nxt) {
      memcpy(e.rx + e.rx_len, w->data + p.pay_off, p.pay_len);
      e.rx_len += p.pay_len;
      e.rcv_nxt += p.pay_len;
    } else if (gy_seq_lt(p.seq, e.rcv_nxt) && gy_seq_gt(p.seq + p.pay_len, e.rcv_nxt)) {
      uint32_t skip = e.rcv_nxt - p.seq;
      memcpy(e.rx + e.rx_len, w->data + p.pay_off + skip, p.pay_len - skip);
      e.rx_len += p.pay_len - skip;
      e.rcv_nxt += p.pay_len - skip;
    }
    engine_send(GY_TCP_ACK, NULL, 0, 0);
  }
}

static void run(int cycles) {
  int i;
  gypcs_rx_beat_t beat;
  for (i = 0; i < cycles; i++) {
    e.now++;
    gyp_tick(e.now);
    gypcs_rx_beat(0, e.now, &beat);
    gypcs_tx_beat(0, e.now, beat.data, beat.ctrl);
  }
}

static void setup(uint64_t seed, uint32_t venue_iss, uint32_t engine_iss) {
  gyp_hooks_t h;
  memset(&e, 0, sizeof(e));
  memset(&h, 0, sizeof(h));
  h.error = on_error;
  gyp_init(seed, &h);
  gypcs_init(seed, on_wire_frame, on_error);
  e.cfg.port = 0;
  memcpy(e.cfg.eng_mac, "\x02\x00\x00\x00\x00\x01", 6);
  memcpy(e.cfg.ven_mac, "\x02\x00\x00\x00\x00\x02", 6);
  e.cfg.eng_ip = 0x0A000001;
  e.cfg.ven_ip = 0x0A000002;
  e.cfg.eng_port = 40000;
  e.cfg.ven_port = 9000;
  e.cfg.ttl = 64;
  e.cfg.iss = venue_iss;
  e.cfg.mss = 1460;
  e.cfg.wscale = 7;
  e.cfg.rcv_wnd = 1 << 20;
  e.cfg.user = 0x5553455230303031ull;
  e.cfg.eng_mss = 1460;
  e.cfg.eng_wscale = 2;
  gyp_config(0, &e.cfg);
  e.iss = engine_iss;
  e.snd_nxt = engine_iss + 1;
  e.min_gap = 1 << 30;
  e.window = 0xFFFF;
}

static void send_login(uint32_t next_in) {
  uint8_t m[15];
  memset(m, 0, sizeof(m));
  gy_put16(m, 13);
  m[2] = 0x4C;
  gy_put64(m + 3, e.cfg.user);
  gy_put32(m + 11, next_in);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 15, 0);
  run(400);
}

static void login_from(uint32_t next_in) {
  engine_send(GY_TCP_SYN, NULL, 0, 1);
  run(200);
  send_login(next_in);
}

static void login(void) { login_from(1); }

// ---- Tests ------------------------------------------------------------------------

static void test_handshake(void) {
  gyp_sess_t *s;
  setup(1, 1000, 5000);
  login();
  s = gyp_sess(0);
  CHECK(e.syn_ack_ok, "SYN-ACK options or ACK number wrong");
  CHECK(s->state == GYP_ESTABLISHED, "peer state %d", s->state);
  CHECK(s->login_count == 1, "logins %d", s->login_count);
  CHECK(e.rx_len == 11 && e.rx[2] == 0x41 && gy_get32(e.rx + 3) == 1 && gy_get32(e.rx + 7) == 1,
        "login accept %u bytes", e.rx_len);
  CHECK(e.fcs_bad == 0 && e.csum_bad == 0 && e.bad_start == 0, "wire errors");
}

static void test_order_reply(void) {
  uint8_t m[41];
  setup(2, 77, 0xFFFFFFF0u);
  login();
  memset(m, 0, sizeof(m));
  gy_put16(m, 39);
  m[2] = 0x4E;
  gy_put64(m + 3, 4242);
  gy_put64(m + 29, 100);
  gy_put32(m + 37, 250);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 41, 0);
  run(400);
  CHECK(gyp_sess(0)->order_count == 1 && gyp_sess(0)->orders[0].vseq == 1, "order not logged");
  CHECK(e.rx_len == 27 && e.rx[13] == 0x4B && gy_get64(e.rx + 14) == 4242 &&
            gy_get32(e.rx + 22) == 250,
        "ack of the order: %u bytes", e.rx_len);
}

static void test_split_and_impair(void) {
  int one[1] = {1};
  int i;
  setup(3, 0xFFFFFF00u, 10);
  login();
  gyp_set_seg_script(0, one, 1);
  gyp_send_heartbeat(0);
  gyp_send_ack(0, 1, 2);
  run(600);
  gyp_set_seg_script(0, NULL, 0);
  gyp_set_segmentation(0, 1, 1, 300);
  gyp_set_impair(100, 100, 100);
  gyp_set_rto(1500);
  for (i = 0; i < 20; i++) {
    gyp_send_bulletin(0, (uint8_t)i);
    gyp_send_heartbeat(0);
    gyp_send_heartbeat(0);
    gyp_send_heartbeat(0);
  }
  run(200000);
  CHECK(e.rx_len == gyp_stream_len(0), "received %u of %u bytes", e.rx_len, gyp_stream_len(0));
  CHECK(memcmp(e.rx, gyp_sess(0)->out, e.rx_len) == 0, "stream content differs");
  CHECK(gyp_sess(0)->retransmits > 0, "no retransmission under loss");
  CHECK(e.min_gap >= 5, "receive gap %d under 5 bytes", e.min_gap);
  CHECK(e.fcs_bad == 0 && e.csum_bad == 0 && e.bad_start == 0, "wire errors");
}

static void test_bad_fcs(void) {
  setup(4, 5, 6);
  gyp_set_rto(1500);
  login();
  gyp_set_segmentation(0, 0, 1, 1460);
  gyp_send_bulletin(0, 3);
  CHECK(gyp_push_segment(0, 100, 1, 0, 0) == 100, "segment not sent");
  CHECK(gyp_push_segment(0, 100, 0, 1, 0) == 100, "segment not sent");
  run(300);
  CHECK(e.fcs_bad == 1, "bad FCS frames %d", e.fcs_bad);
  CHECK(e.csum_bad == 1, "bad checksum frames %d", e.csum_bad);
  run(20000);
  CHECK(e.rx_len == 11 + 200, "retransmission delivered %u bytes", e.rx_len);
}

// The first of four engine heartbeats is lost. The three behind it are kept
// above RCV.NXT and answered by duplicate ACKs, and the retransmission
// releases all four in order.
static void test_engine_loss(void) {
  uint8_t hb[3] = {0, 1, 0x48};
  uint32_t first;
  int i;
  setup(5, 300, 0x7FFFFFF0u);
  login();
  gyp_drop_tx(0, 0, 1);
  first = e.snd_nxt;
  for (i = 0; i < 4; i++) engine_send(GY_TCP_ACK | GY_TCP_PSH, hb, 3, 0);
  run(400);
  CHECK(gyp_sess(0)->tx_dropped == 1, "engine segments lost %d", gyp_sess(0)->tx_dropped);
  CHECK(gyp_sess(0)->dupacks_sent == 3, "duplicate ACKs %d", gyp_sess(0)->dupacks_sent);
  CHECK(gyp_sess(0)->heartbeats_rx == 0, "heartbeats taken across the hole");
  e.snd_nxt = first;
  engine_send(GY_TCP_ACK | GY_TCP_PSH, hb, 3, 0);
  e.snd_nxt = first + 12;
  run(400);
  CHECK(gyp_sess(0)->heartbeats_rx == 4, "heartbeats %d after the retransmission",
        gyp_sess(0)->heartbeats_rx);
  CHECK(gyp_sess(0)->rcv_nxt == first + 12, "venue RCV.NXT %u, %u expected",
        gyp_sess(0)->rcv_nxt, first + 12);
}

// The venue's FIN, sent long after its last data was acknowledged, is
// resent as a FIN after the venue's timeout and never as a data byte.
static void test_fin_resend(void) {
  setup(6, 700, 9000);
  login();
  run(60000);
  engine_send(GY_TCP_FIN | GY_TCP_ACK, NULL, 0, 0);
  run(1000);
  CHECK(gyp_sess(0)->state == GYP_LAST_ACK, "peer state %d after the engine's FIN",
        gyp_sess(0)->state);
  CHECK(e.fins == 1 && e.fin_bytes == 0, "%d FINs and %d data segments over the FIN", e.fins,
        e.fin_bytes);
  run(60000);
  CHECK(e.fins == 2 && e.fin_bytes == 0, "%d FINs and %d data segments after the timeout",
        e.fins, e.fin_bytes);
  e.rcv_nxt = gyp_sess(0)->fin_seq + 1;
  engine_send(GY_TCP_ACK, NULL, 0, 0);
  run(200);
  CHECK(gyp_sess(0)->state == GYP_CLOSED, "peer state %d after the ACK of its FIN",
        gyp_sess(0)->state);
}

// The engine's right edge, ACK plus the window scaled by 2 bits, may stay
// or move right. An ACK that moves it left is reported, and a new
// connection starts the check afresh.
static void test_right_edge(void) {
  gyp_sess_t *s;
  int before, checked;
  setup(8, 400, 800);
  login();
  s = gyp_sess(0);
  CHECK(s->adv_checked >= 2 && s->adv_shrinks == 0, "%d ACKs checked, %d moved left",
        s->adv_checked, s->adv_shrinks);

  // the ACK moves 3 bytes and the window gives back 4
  e.window = 0xFFFF - 1;
  gyp_send_heartbeat(0);
  before = failures;
  run(400);
  failures = before;
  CHECK(s->adv_shrinks == 1, "ACK of 3 bytes with a window 4 bytes smaller: %d moved left",
        s->adv_shrinks);

  // back past the furthest edge, then the same edge again
  e.window = 0xFFFF;
  engine_send(GY_TCP_ACK, NULL, 0, 0);
  engine_send(GY_TCP_ACK, NULL, 0, 0);
  CHECK(s->adv_shrinks == 1, "edge kept or moved right counted as moving left");

  // a new connection with a small window
  checked = s->adv_checked;
  e.window = 0x0100;
  e.iss += 0x01000000u;
  e.snd_nxt = e.iss + 1;
  engine_send(GY_TCP_SYN, NULL, 0, 1);
  run(400);
  CHECK(s->adv_checked > checked && s->adv_shrinks == 1,
        "new connection: %d ACKs checked, %d moved left", s->adv_checked - checked,
        s->adv_shrinks);
}

// A login for N = 3 with R two below it: the accept carries R = 1 and the
// venue replays messages 1 to 3, with a heartbeat after the first.
static void test_replay(void) {
  setup(8, 3000, 9000);
  gyp_send_ack(0, 11, 100);
  gyp_send_ack(0, 12, 100);
  gyp_send_ack(0, 13, 100);
  gyp_set_replay_offset(0, -2);
  gyp_set_replay_heartbeat(0, 1);
  login_from(3);
  CHECK(e.rx_len == 11 + 16 + 3 + 16 + 16, "%u bytes after the login", e.rx_len);
  CHECK(e.rx[2] == 0x41 && gy_get32(e.rx + 7) == 1 && gyp_sess(0)->replay_from == 1,
        "login accept R %u", gy_get32(e.rx + 7));
  CHECK(e.rx[13] == 0x4B && gy_get64(e.rx + 14) == 11, "first replayed message");
  CHECK(e.rx[29] == 0x48, "heartbeat after the first replayed message");
  CHECK(e.rx[32] == 0x4B && gy_get64(e.rx + 33) == 12 && e.rx[48] == 0x4B &&
            gy_get64(e.rx + 49) == 13,
        "second and third replayed messages");
}

// A venue that holds its ACKs takes four engine heartbeats and answers none.
// The test's pure ACK then carries RCV.NXT and the 41-byte window now set,
// unscaled, and once the hold ends the next heartbeat is answered again.
static void test_hold_acks(void) {
  uint8_t hb[3] = {0, 1, 0x48};
  uint32_t first;
  int i, acks;
  setup(9, 500, 0x20000000u);
  gyp_sess(0)->cfg.wscale = 0;
  login();
  gyp_set_hold_acks(0, 1);
  first = e.snd_nxt;
  acks = e.pure_acks;
  for (i = 0; i < 4; i++) engine_send(GY_TCP_ACK | GY_TCP_PSH, hb, 3, 0);
  run(400);
  CHECK(gyp_sess(0)->heartbeats_rx == 4 && gyp_sess(0)->rcv_nxt == first + 12,
        "held venue took %d heartbeats, RCV.NXT %u", gyp_sess(0)->heartbeats_rx,
        gyp_sess(0)->rcv_nxt);
  CHECK(e.pure_acks == acks, "%d ACKs sent while held", e.pure_acks - acks);

  gyp_set_window(0, 41);
  gyp_send_pure_ack(0);
  run(200);
  CHECK(e.pure_acks == acks + 1 && e.last_pure_ack == first + 12 && e.last_window == 41,
        "%d pure ACKs, last ACK %u window %u, want ACK %u window 41", e.pure_acks - acks,
        e.last_pure_ack, e.last_window, first + 12);

  gyp_set_hold_acks(0, 0);
  gyp_set_window(0, 1 << 20);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, hb, 3, 0);
  run(200);
  CHECK(e.pure_acks == acks + 2 && e.last_pure_ack == first + 15 && e.last_window == 0xFFFF,
        "after the hold: %d pure ACKs, last ACK %u window %u", e.pure_acks - acks, e.last_pure_ack,
        e.last_window);
}

// An answer armed for the engine's next data or SYN frame starts exactly
// its gap after that frame's end, the venue's reply and the ACK in one
// segment with the Ack moved as asked. The frame after it is answered as
// usual, by a pure ACK after the venue's delay.
static void test_answer(void) {
  static const int gaps[3] = {1, 2, 7};
  uint8_t m[41];
  uint64_t sent;
  int i, frames;
  gyp_sess_t *s;
  setup(9, 500, 0x00FFFFF0u);
  s = gyp_sess(0);

  gyp_answer_next(0, 1, 0);
  engine_send(GY_TCP_SYN, NULL, 0, 1);
  sent = e.now;
  run(200);
  CHECK(e.syn_ack_ok && e.last_start == sent + 1, "SYN-ACK started %llu cycles after the SYN",
        (unsigned long long)(e.last_start - sent));
  CHECK(s->answers == 1 && s->answer_from == sent && s->answer_at == sent + 1 &&
            s->answer_seq == e.cfg.iss && s->answer_len == 0,
        "SYN answer recorded as %d from %llu at %llu", s->answers,
        (unsigned long long)s->answer_from, (unsigned long long)s->answer_at);
  send_login(1);
  CHECK(s->state == GYP_ESTABLISHED && s->login_count == 1, "no login after the answered SYN");

  for (i = 0; i < 3; i++) {
    memset(m, 0, sizeof(m));
    gy_put16(m, 39);
    m[2] = 0x4E;
    gy_put64(m + 3, 600 + i);
    gy_put32(m + 37, 10);
    gyp_answer_next(0, gaps[i], 0);
    engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 41, 0);
    sent = e.now;
    frames = e.frames;
    run(300);
    CHECK(e.frames == frames + 1, "gap %d: %d frames answer the order", gaps[i], e.frames - frames);
    CHECK(e.last_start == sent + (uint64_t)gaps[i], "gap %d: answer started %llu cycles after",
          gaps[i], (unsigned long long)(e.last_start - sent));
    CHECK((e.last_flags & GY_TCP_ACK) && e.last_ack == e.snd_nxt && e.last_pay == 16 &&
              e.last_type == 0x4B,
          "gap %d: answer flags %02x Ack %u (%u sent) payload %d type %02x", gaps[i],
          e.last_flags, e.last_ack, e.snd_nxt, e.last_pay, e.last_type);
    CHECK(s->answer_at == sent + (uint64_t)gaps[i] && s->answer_len == 16,
          "gap %d: answer recorded at %llu with %d bytes", gaps[i],
          (unsigned long long)s->answer_at, s->answer_len);
  }

  // an answer goes ahead of a venue frame queued to leave after it
  gyp_set_delay(40);
  gyp_send_heartbeat(0);
  run(1);
  memset(m, 0, sizeof(m));
  gy_put16(m, 39);
  m[2] = 0x4E;
  gy_put64(m + 3, 650);
  gy_put32(m + 37, 10);
  gyp_answer_next(0, 2, 0);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 41, 0);
  sent = e.now;
  frames = e.good;
  run(300);
  gyp_set_delay(16);
  CHECK(e.good == frames + 2 && e.start_log[frames % 64] == sent + 2 &&
            e.pay_log[frames % 64] == 16 && e.pay_log[(frames + 1) % 64] == 3,
        "answer behind a later frame: %d frames, first started %llu cycles after with %d bytes",
        e.good - frames, (unsigned long long)(e.start_log[frames % 64] - sent),
        e.pay_log[frames % 64]);

  // a cancel answered with an Ack one above the engine's last byte
  memset(m, 0, sizeof(m));
  gy_put16(m, 17);
  m[2] = 0x58;
  gy_put64(m + 3, 700);
  gy_put64(m + 11, 600);
  gyp_answer_next(0, 3, 1);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 19, 0);
  sent = e.now;
  run(300);
  CHECK(e.last_start == sent + 3 && e.last_ack == e.snd_nxt + 1 && e.last_pay == 19 &&
            e.last_type == 0x43,
        "cancel answer started %llu cycles after, Ack %u (%u sent), payload %d type %02x",
        (unsigned long long)(e.last_start - sent), e.last_ack, e.snd_nxt, e.last_pay,
        e.last_type);
  CHECK(s->rcv_nxt == e.snd_nxt, "venue RCV.NXT %u after the moved Ack, %u sent", s->rcv_nxt,
        e.snd_nxt);

  // the next frame is answered as usual
  m[2] = 0x48;
  gy_put16(m, 1);
  engine_send(GY_TCP_ACK | GY_TCP_PSH, m, 3, 0);
  sent = e.now;
  run(300);
  CHECK(s->answers == 6, "%d answers, 6 armed", s->answers);
  CHECK(e.last_start == sent + 16 && e.last_pay == 0 && e.last_ack == e.snd_nxt,
        "heartbeat answered %llu cycles after by %d bytes, Ack %u (%u sent)",
        (unsigned long long)(e.last_start - sent), e.last_pay, e.last_ack, e.snd_nxt);
  CHECK(e.fcs_bad == 0 && e.csum_bad == 0 && e.bad_start == 0, "wire errors");
}

int main(int argc, char **argv) {
  struct {
    const char *name;
    void (*fn)(void);
  } tests[] = {{"peer_handshake", test_handshake},
               {"peer_order_reply", test_order_reply},
               {"peer_split_and_impair", test_split_and_impair},
               {"peer_bad_fcs", test_bad_fcs},
               {"peer_engine_loss", test_engine_loss},
               {"peer_fin_resend", test_fin_resend},
               {"peer_right_edge", test_right_edge},
               {"peer_replay", test_replay},
               {"peer_hold_acks", test_hold_acks},
               {"peer_answer", test_answer}};
  int i, failed = 0, passed = 0;
  for (i = 0; i < (int)(sizeof(tests) / sizeof(tests[0])); i++) {
    if (argc > 1 && strcmp(argv[1], tests[i].name)) continue;
    failures = 0;
    tests[i].fn();
    printf("%s: %s\n", failures ? "FAIL" : "PASS", tests[i].name);
    if (failures) failed++;
    else passed++;
  }
  if (passed + failed == 0) {
    printf("FAIL: no test named %s\n", argc > 1 ? argv[1] : "");
    return 1;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
