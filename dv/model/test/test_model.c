// =============================================================================
// test_model.c : Self-test of the reference model
// =============================================================================

#include <stdio.h>
#include <string.h>

#include "gy_model.h"

static int failures;
static char err[GYM_ERR_LEN];

#define CHECK(cond, ...)                 \
  do {                                   \
    if (!(cond)) {                       \
      printf("  check failed: ");        \
      printf(__VA_ARGS__);               \
      printf("\n");                      \
      failures++;                        \
    }                                    \
  } while (0)

static void put_be(uint8_t *p, uint64_t v, int n) {
  int i;
  for (i = n - 1; i >= 0; i--) {
    p[i] = (uint8_t)v;
    v >>= 8;
  }
}

static int msg(uint8_t *m, uint8_t type, int total) {
  memset(m, 0, total);
  put_be(m, total - 2, 2);
  m[2] = type;
  return total;
}

// ---- Timestamps -----------------------------------------------------------------

static void test_timestamps(void) {
  gym_ts_t a = {7, 999999999, 60000}, b;
  gym_init(1);
  gym_ts_frame(&a, 1, 0, 0, &b);
  CHECK(b.sec == 8 && b.ns == 1 && b.frac == 12814, "lane 4 wrap %llu.%u.%u",
        (unsigned long long)b.sec, b.ns, b.frac);
  gym_set_time_offset(0, 1, 999999998, 65535);
  a.sec = 0xFFFFFFFFFFFFull;
  a.ns = 1;
  a.frac = 1;
  gym_ts_frame(&a, 0, 0, 1, &b);
  CHECK(b.sec == 0 && b.ns == 0 && b.frac == 0, "offset wrap %llu.%u.%u",
        (unsigned long long)b.sec, b.ns, b.frac);
}

// ---- Deframer -------------------------------------------------------------------

static void test_deframer(void) {
  gym_df_t d;
  uint8_t s[64], t = 0;
  int n = 0, i, flags, ends = 0, starts = 0, errs = 0;
  memset(&d, 0, sizeof(d));
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x4B, 16);
  for (i = 0; i < n; i++) {
    flags = gym_df_byte(&d, s[i], &t);
    if (flags & GYM_DF_START) starts++;
    if (flags & GYM_DF_END) {
      ends++;
      CHECK((i == 2 || i == 5 || i == 8) ? t == 0x48 : (i == 24 && t == 0x4B), "end %d", i);
    }
  }
  CHECK(starts == 4 && ends == 4, "starts %d ends %d", starts, ends);

  memset(&d, 0, sizeof(d));
  n = msg(s, 0x4B, 17);
  for (i = 0; i < n; i++) errs += (gym_df_byte(&d, s[i], &t) & GYM_DF_ERR) != 0;
  CHECK(errs == 1 && d.err, "length mismatch not a framing error");

  memset(&d, 0, sizeof(d));
  n = msg(s, 0x4E, 41);
  for (i = 0; i < n; i++) errs += (gym_df_byte(&d, s[i], &t) & GYM_DF_ERR) != 0;
  CHECK(errs == 2, "outbound type inbound not a framing error");
}

// ---- Decoded stream -------------------------------------------------------------

static void deliver(int port, int sess, const uint8_t *bytes, int n, int lane0, int close,
                    int *first) {
  gym_dec_t t;
  int lane = lane0, i = 0;
  while (i < n) {
    memset(&t, 0, sizeof(t));
    t.session = sess;
    t.seg_first = *first;
    *first = 0;
    for (; lane < 8 && i < n; lane++, i++) {
      t.keep |= 1 << lane;
      t.data[lane] = bytes[i];
    }
    lane = 0;
    if (i == n && close) {
      t.last = 1;
      if (close == 1) t.commit = 1;
      else t.kill = 1;
    }
    // marks from an independent walk of the same bytes
    {
      static gym_df_t walker[64];
      static int init;
      uint8_t ty;
      int l, k = 0;
      if (!init) {
        memset(walker, 0, sizeof(walker));
        init = 1;
      }
      for (l = 0; l < 8; l++) {
        if (!((t.keep >> l) & 1)) continue;
        int f = gym_df_byte(&walker[sess], t.data[l], &ty);
        if (f & GYM_DF_START) t.msg_start |= 1 << l;
        if (f & GYM_DF_END) {
          t.msg_end |= 1 << l;
          t.end_type[k++] = ty;
        }
      }
    }
    if (gym_dec(port, &t, err)) {
      CHECK(0, "gym_dec: %s", err);
      return;
    }
  }
}

static void test_stream(void) {
  uint8_t s[256];
  int n = 0, first;
  gym_dec_t t;
  gym_init(1);
  gym_conn_open(2);
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x48, 3);
  n += msg(s + n, 0x46, 35);
  gym_venue_append(2, s, n);

  first = 1;
  deliver(0, 2, s, 7, 1, 1, &first);
  CHECK(gym_committed(2) == 7, "committed %u", gym_committed(2));

  // split length prefix, one byte per segment
  first = 1;
  deliver(0, 2, s + 7, 1, 5, 1, &first);
  first = 1;
  deliver(0, 2, s + 8, 1, 6, 1, &first);
  CHECK(gym_committed(2) == 9, "committed %u", gym_committed(2));

  // a wrong byte is allowed in a killed segment and not in a committed one
  memset(&t, 0, sizeof(t));
  t.session = 2;
  t.seg_first = 1;
  t.keep = 1;
  t.data[0] = s[9] ^ 1;
  t.last = 1;
  t.kill = 1;
  CHECK(gym_dec(0, &t, err) == 0, "wrong byte in a killed segment: %s", err);
  t.kill = 0;
  t.commit = 1;
  CHECK(gym_dec(0, &t, err) != 0, "wrong byte committed");
  CHECK(gym_committed(2) == 9, "committed %u after a wrong byte", gym_committed(2));
}

static void test_kill(void) {
  uint8_t s[64];
  int n = 0;
  gym_dec_t t;
  gym_init(0);
  gym_conn_open(5);
  n += msg(s + n, 0x4B, 16);
  n += msg(s + n, 0x48, 3);
  gym_venue_append(5, s, n);
  memset(&t, 0, sizeof(t));
  t.session = 5;
  t.seg_first = 1;
  t.keep = 0xF0;
  memcpy(t.data + 4, s, 4);
  t.msg_start = 0x10;
  CHECK(gym_dec(1, &t, err) == 0, "first beat: %s", err);
  memset(&t, 0, sizeof(t));
  t.session = 5;
  t.last = 1;
  t.kill = 1;
  CHECK(gym_dec(1, &t, err) == 0, "null kill: %s", err);
  CHECK(gym_committed(5) == 0, "kill committed bytes");
}

// ---- Orders and throttle ----------------------------------------------------------

// Venue records of one committed segment through the decoded stream
static void feed_records_on(int port, int session, const uint8_t *s, int n) {
  gym_df_t w;
  gym_dec_t t;
  uint8_t ty;
  int i;
  gym_venue_append(session, s, n);
  memset(&w, 0, sizeof(w));
  for (i = 0; i < n; i += 8) {
    int l, e = 0;
    memset(&t, 0, sizeof(t));
    t.session = session;
    t.seg_first = i == 0;
    for (l = 0; l < 8 && i + l < n; l++) {
      int f;
      t.keep |= 1 << l;
      t.data[l] = s[i + l];
      f = gym_df_byte(&w, s[i + l], &ty);
      if (f & GYM_DF_START) t.msg_start |= 1 << l;
      if (f & GYM_DF_END) {
        t.msg_end |= 1 << l;
        t.end_type[e++] = ty;
      }
    }
    if (i + 8 >= n) {
      t.last = 1;
      t.commit = 1;
    }
    CHECK(gym_dec(port, &t, err) == 0, "records: %s", err);
  }
}

static void feed_records(int session, const uint8_t *s, int n) {
  feed_records_on(0, session, s, n);
}

static void test_orders(void) {
  uint8_t tpl[41], out[64], s[96];
  int n;
  gym_arm_pred_t pr;
  int k;

  gym_init(1);
  msg(tpl, 0x4E, 41);
  gym_set_template(0, tpl, 41);
  msg(tpl, 0x58, 19);
  gym_set_template(1, tpl, 19);
  msg(tpl, 0x48, 3);
  gym_set_template(3, tpl, 3);
  gym_set_session(1, 0, 0, 100, 2, 50);
  gym_conn_open(1);
  gym_tcp_open(1, 100);
  gym_tcp_peer_ack(1, 101, 101 + 65535);

  gym_arm_predict(10, 1, 0, 77, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_SESSION, "not live %d", pr.cause);
  gym_set_live(1, 1);
  gym_arm_predict(10, 1, 3, 77, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_TEMPLATE, "template %d", pr.cause);
  gym_arm_predict(10, 1, 1, 78, 77, &pr);
  CHECK(pr.cause == GYM_REFUSE_UNKNOWN_ORIG, "orig %d", pr.cause);
  CHECK(gym_arm_result(10, 1, 0, 77, 0, 0, err) == 0, "arm: %s", err);
  gym_arm_predict(11, 1, 0, 79, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_PORT_BUSY, "port busy %d", pr.cause);
  gym_order_started(1);
  gym_arm_predict(11, 1, 0, 79, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_UNDECIDED, "undecided %d", pr.cause);
  CHECK(gym_order_status(1, GYM_OSTAT_SENT, 77, 1, 500, err) == 0, "status: %s", err);
  gym_tcp_engine_seg(1, 101, 41, 0, 0, 0, err);
  gym_tcp_peer_ack(1, 142, 142 + 65535);
  gym_arm_predict(20, 1, 0, 77, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_DUP_ID, "dup %d", pr.cause);
  gym_arm_predict(20, 1, 1, 77, 99, &pr);
  CHECK(pr.cause == GYM_REFUSE_DUP_ID, "cancel with a held new ID %d", pr.cause);

  // throttle of 2 in 50 cycles: arms at 10 and 30 admitted, 59 refused, 60 admitted
  CHECK(gym_arm_result(30, 1, 0, 80, 0, 0, err) == 0, "arm 30: %s", err);
  gym_order_started(1);
  CHECK(gym_order_status(1, GYM_OSTAT_SENT, 80, 2, 10, err) == 0, "status: %s", err);
  gym_arm_predict(59, 1, 0, 81, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_THROTTLE, "throttle at 59: %d", pr.cause);
  gym_arm_predict(60, 1, 0, 81, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_NONE, "throttle at 60: %d", pr.cause);
  CHECK(gym_arm_result(60, 1, 0, 81, 0, 0, err) == 0, "arm 60: %s", err);
  gym_order_started(1);
  CHECK(gym_order_status(1, GYM_OSTAT_ABORT_LATE, 81, 0, 0, err) == 0, "abort: %s", err);
  gym_arm_predict(61, 1, 0, 81, 0, &pr);
  CHECK(pr.cause == GYM_REFUSE_NONE, "aborted order kept its slot or ID: %d", pr.cause);

  // venue records through the decoded stream
  n = 0;
  n += msg(s + n, 0x4B, 16);
  put_be(s + 3, 77, 8);
  put_be(s + 11, 500, 4);
  k = n;
  n += msg(s + n, 0x46, 35);
  put_be(s + k + 3, 77, 8);
  put_be(s + k + 11, 200, 4);
  put_be(s + k + 15, 12345, 8);
  put_be(s + k + 23, 300, 4);
  feed_records(1, s, n);
  CHECK(gym_in_vseq(1) == 2, "in vseq %u", gym_in_vseq(1));
  CHECK(gym_ord_evt(1, GYM_OEVT_ACK, 77, 500, 0, 0, err) == 0, "ack evt: %s", err);
  CHECK(gym_ord_evt(1, GYM_OEVT_FILL, 77, 300, 200, 12345, err) == 0, "fill evt: %s", err);
  CHECK(gym_evt_pending() == 0, "events left %d", gym_evt_pending());

  // two banks: orders interleave, one order keeps its own order
  n = 0;
  n += msg(s + n, 0x4B, 16);
  put_be(s + 3, 80, 8);
  put_be(s + 11, 10, 4);
  k = n;
  n += msg(s + n, 0x46, 35);
  put_be(s + k + 3, 80, 8);
  put_be(s + k + 11, 4, 4);
  put_be(s + k + 23, 6, 4);
  k = n;
  n += msg(s + n, 0x43, 19);
  put_be(s + k + 3, 77, 8);
  put_be(s + k + 11, 0, 4);
  feed_records(1, s, n);
  CHECK(gym_ord_evt(1, GYM_OEVT_CANCEL_ACK, 77, 0, 0, 0, err) == 0, "cancel ack: %s", err);
  CHECK(gym_ord_evt(1, GYM_OEVT_FILL, 80, 6, 4, 0, err) != 0, "fill ahead of its own ack");
  CHECK(gym_ord_evt(1, GYM_OEVT_ACK, 80, 10, 0, 0, err) == 0, "ack after cancel ack: %s", err);
  CHECK(gym_ord_evt(1, GYM_OEVT_FILL, 80, 6, 4, 0, err) == 0, "fill: %s", err);
  CHECK(gym_ord_evt(1, GYM_OEVT_FILL, 80, 6, 4, 0, err) != 0, "duplicated fill");
  CHECK(gym_ord_evt(2, GYM_OEVT_ACK, 77, 0, 0, 0, err) != 0, "event of a freed order");
  CHECK(gym_evt_pending() == 0, "events left %d", gym_evt_pending());
  CHECK(gym_evt_reordered() == 1, "reordered %d", gym_evt_reordered());

  // one unknown ID on three sessions, 2 and 4 on port 0 and 3 on port 1:
  // the ports may swap, sessions of one port keep their order
  gym_init(0);
  gym_set_session(2, 0, 0, 100, 2, 50);
  gym_set_session(3, 1, 0, 100, 2, 50);
  gym_set_session(4, 0, 0, 100, 2, 50);
  n = msg(s, 0x43, 19);
  put_be(s + 3, 90, 8);
  for (k = 2; k <= 4; k++) gym_conn_open(k);
  feed_records_on(1, 3, s, n);
  feed_records_on(0, 2, s, n);
  feed_records_on(0, 4, s, n);
  CHECK(gym_ord_evt(4, GYM_OEVT_UNKNOWN_ID, 90, 0, 0, 0, err) != 0,
        "unknown ID of session 4 ahead of session 2 on its port");
  CHECK(gym_ord_evt(2, GYM_OEVT_UNKNOWN_ID, 90, 0, 0, 0, err) == 0, "session 2: %s", err);
  CHECK(gym_ord_evt(4, GYM_OEVT_UNKNOWN_ID, 90, 0, 0, 0, err) == 0, "session 4: %s", err);
  CHECK(gym_ord_evt(3, GYM_OEVT_UNKNOWN_ID, 90, 0, 0, 0, err) == 0, "session 3: %s", err);
  CHECK(gym_evt_pending() == 0, "events left %d", gym_evt_pending());

  // order message build
  msg(tpl, 0x4E, 41);
  gym_set_template(0, tpl, 41);
  n = gym_order_msg(0, 0x1122334455667788ull, 0, 0xAABBCCDD00112233ull, 0x01020304, out);
  CHECK(n == 41 && out[3] == 0x11 && out[10] == 0x88 && out[29] == 0xAA && out[40] == 0x04,
        "order message layout");
}

static void test_tcp(void) {
  gym_init(1);
  gym_set_session(0, 0, 0, 0xFFFFFF00u, 0, 0);
  gym_tcp_open(0, 0xFFFFFF00u);
  gym_tcp_peer_ack(0, 0xFFFFFF01u, 0xFFFFFF01u + 1000);
  CHECK(gym_tcp_engine_seg(0, 0xFFFFFF01u, 900, 0, 0, 0, err) == 0, "wrap seg: %s", err);
  CHECK(gym_tcp_engine_seg(0, 0xFFFFFF01u + 900, 200, 0, 0, 0, err) != 0,
        "segment past the window accepted");
  gym_tcp_peer_ack(0, 0xFFFFFF01u + 900, 0xFFFFFF01u + 900 + 8000);
  CHECK(gym_tcp_engine_seg(0, 0xFFFFFF01u + 900, 4064, 0, 0, 0, err) == 0, "ring edge: %s", err);
  CHECK(gym_tcp_engine_seg(0, 0xFFFFFF01u + 900 + 4064, 1, 0, 0, 0, err) != 0,
        "segment past the ring accepted");
}

// Store outcomes of the specification, worked by hand
static void test_rx_store(void) {
  int i;
  gym_init(1);
  gym_rx_open(0, 0x1000, 3);
  CHECK(gym_rx_segment(0, 0, 100, 0, 0) == GYM_RX_DELIVERED, "in order");
  CHECK(gym_rx_segment(0, 200, 100, 0, 0) == GYM_RX_STORED, "above RCV.NXT");
  CHECK(gym_rx_segment(0, 250, 100, 0, 0) == GYM_RX_STORED, "overlap merges");
  CHECK(gym_rx_segment(0, 210, 50, 0, 0) == GYM_RX_DROP_HELD, "inside one run");
  CHECK(gym_rx_segment(0, 360, 10, 1, 0) == GYM_RX_KILLED, "bad FCS");
  CHECK(gym_rx_segment(0, 360, 10, 0, 1) == GYM_RX_KILLED, "bad checksum");
  CHECK(gym_rx_csum_errors(0) == 1, "checksum errors %u", gym_rx_csum_errors(0));
  CHECK(gym_rx_held(0) == 150 && gym_rx_runs(0) == 1, "held %u runs %d", gym_rx_held(0),
        gym_rx_runs(0));
  // Held bytes take no room in the window
  CHECK(gym_rx_window(0) == 0xFFFF, "window %u", gym_rx_window(0));
  for (i = 0; i < 3; i++)
    CHECK(gym_rx_segment(0, 400 + 100 * i, 50, 0, 0) == GYM_RX_STORED, "run %d", i + 2);
  CHECK(gym_rx_segment(0, 800, 50, 0, 0) == GYM_RX_DROP_RUNS, "fifth run");
  CHECK(gym_rx_segment(0, 350, 50, 0, 0) == GYM_RX_STORED, "touching runs merge");
  CHECK(gym_rx_runs(0) == 3, "runs %d", gym_rx_runs(0));
  CHECK(gym_rx_segment(0, 50, 160, 0, 0) == GYM_RX_DELIVERED, "overlap of delivered bytes");
  CHECK(gym_rx_drain_due(0) == 240 && gym_rx_runs(0) == 2, "drained %u runs %d",
        gym_rx_drain_due(0), gym_rx_runs(0));
  CHECK(gym_rx_window(0) == 0xFFFF && gym_rx_held(0) != 0, "window %u held %u",
        gym_rx_window(0), gym_rx_held(0));
  CHECK(gym_rx_segment(0, 10, 20, 0, 0) == GYM_RX_DROP_DUPLICATE, "below RCV.NXT");
  CHECK(gym_rx_segment(0, 450 + (0xFFFFu << 3), 10, 0, 0) == GYM_RX_DROP_WINDOW,
        "beyond the window");
  CHECK(gym_rx_drops(0) == 4, "drops %u", gym_rx_drops(0));

  // sixteen blocks in the small build, shared by the sessions
  gym_init(1);
  gym_rx_open(0, 0xFFFFFF00u, 3);
  gym_rx_open(1, 0x00000080u, 3);
  CHECK(gym_rx_segment(1, 100, 1000, 0, 0) == GYM_RX_STORED, "session 1");
  CHECK(gym_rx_blocks_used() == 5, "blocks %d", gym_rx_blocks_used());
  CHECK(gym_rx_segment(0, 256, 1460, 0, 0) == GYM_RX_STORED, "across the wrap");
  CHECK(gym_rx_segment(0, 1716, 1356, 0, 0) == GYM_RX_STORED, "second");
  CHECK(gym_rx_blocks_used() == 16, "blocks %d", gym_rx_blocks_used());
  CHECK(gym_rx_segment(0, 3072, 100, 0, 0) == GYM_RX_DROP_NO_BLOCK, "no block");
  CHECK(gym_rx_segment(1, 0, 100, 0, 0) == GYM_RX_DELIVERED, "session 1 drains");
  CHECK(gym_rx_segment(0, 3072, 100, 0, 0) == GYM_RX_STORED, "block freed");
}

// Session 2 holds the given number of the 64 blocks of the large build in
// runs above a hole at offset 0. Sessions 0 and 1 receive on ports 0 and 1.
static void store_fill(int blocks) {
  int i;
  gym_init(0);
  for (i = 0; i < 3; i++) gym_rx_open(i, 0x100u * (uint32_t)(i + 1) * 0x10000u, 3);
  gym_rx_port(1, 1);
  for (i = 0; i < blocks; i += 5)
    CHECK(gym_rx_segment(2, 256 + 256 * (uint32_t)i,
                         256 * (uint32_t)(i + 5 > blocks ? blocks - i : 5), 0, 0) == GYM_RX_STORED,
          "filler at block %d", i);
  CHECK(gym_rx_blocks_used() == blocks, "blocks %d", gym_rx_blocks_used());
}

// Payload bytes of a frame on xgmii_rx from cycle c, the first in the given
// lane and 8 bytes a cycle after it
typedef struct {
  uint64_t id;
  uint64_t c;
  int      lane;
  uint32_t off;
  uint32_t len;
} beats_t;

// The bytes of up to two frames in cycle order, as the ports deliver them
static void beats_two(const beats_t *a, const beats_t *b) {
  const beats_t *f[2] = {a, b};
  uint64_t c = b && b->c < a->c ? b->c : a->c;
  int left = 1, k;
  for (; left; c++) {
    left = 0;
    for (k = 0; k < 2; k++) {
      uint32_t lo, hi;
      if (!f[k]) continue;
      if (c < f[k]->c) {
        left = 1;
        continue;
      }
      lo = c == f[k]->c ? 0 : 8u - (uint32_t)f[k]->lane + 8u * (uint32_t)(c - f[k]->c - 1);
      hi = 8u - (uint32_t)f[k]->lane + 8u * (uint32_t)(c - f[k]->c);
      if (lo >= f[k]->len) continue;
      if (hi > f[k]->len) hi = f[k]->len;
      gym_rx_bytes(f[k]->id, c, f[k]->off + lo, f[k]->off + hi);
      left = 1;
    }
  }
}

static void beats(uint64_t id, uint64_t c, int lane, uint32_t off, uint32_t len) {
  beats_t a = {id, c, lane, off, len};
  beats_two(&a, NULL);
}

// Take cycles of section 4.9.1: a store word takes its block 3 cycles after
// the beat of its last byte, 4 for a word spilled by the last beat, the
// earlier take gets the last free block and port 0 wins a tie. Untagged
// frames start on lane 0 in cycle c, so payload byte j is on xgmii_rx in
// cycle c + 7 + (6 + j) / 8.
static void test_rx_store_timing(void) {
  uint64_t c = 1000000, d;

  // equal starts: both first words take in c + 14 and port 0 gets the block
  store_fill(63);
  gym_rx_begin(0, 1, c, c + 7, 256, 200, 0, 0, err);
  gym_rx_begin(1, 2, c, c + 7, 256, 60, 0, 0, err);
  {
    beats_t a = {1, c + 7, 6, 256, 200}, b = {2, c + 7, 6, 256, 60};
    beats_two(&a, &b);
  }
  CHECK(gym_rx_verdict(2, 1, c + 20, 256, 60, 0, 0, 0) == GYM_RX_DROP_NO_BLOCK, "port 1 kept");
  CHECK(gym_rx_verdict(1, 0, c + 40, 256, 200, 0, 0, 0) == GYM_RX_STORED, "port 0 lost");

  // port 1 starts a cycle earlier, so its word takes in c + 14 and port 0's
  // in c + 15
  store_fill(63);
  gym_rx_begin(1, 3, c, c + 7, 256, 60, 0, 0, err);
  gym_rx_begin(0, 4, c + 1, c + 8, 256, 200, 0, 0, err);
  {
    beats_t a = {4, c + 8, 6, 256, 200}, b = {3, c + 7, 6, 256, 60};
    beats_two(&a, &b);
  }
  CHECK(gym_rx_verdict(3, 1, c + 20, 256, 60, 0, 0, 0) == GYM_RX_STORED, "port 1 lost");
  CHECK(gym_rx_verdict(4, 0, c + 41, 256, 200, 0, 0, 0) == GYM_RX_DROP_NO_BLOCK, "port 0 kept");

  // Port 1 reaches its next window with a byte in lane 7 of cycle c + 7 and
  // port 0 with a byte in lane 0 of c + 8. Both words end in c + 11 and take
  // in c + 14, where port 0 gets the block (Design review, NR-36).
  store_fill(61);
  CHECK(gym_rx_segment(0, 256, 254, 0, 0) == GYM_RX_STORED, "session 0 window");
  CHECK(gym_rx_segment(1, 256, 255, 0, 0) == GYM_RX_STORED, "session 1 window");
  CHECK(gym_rx_blocks_used() == 63, "blocks %d", gym_rx_blocks_used());
  gym_rx_begin(0, 6, c, c + 7, 510, 100, 0, 0, err);
  gym_rx_begin(1, 5, c, c + 7, 511, 100, 0, 0, err);
  {
    beats_t a = {6, c + 7, 6, 510, 100}, b = {5, c + 7, 6, 511, 100};
    beats_two(&a, &b);
  }
  CHECK(gym_rx_verdict(5, 1, c + 24, 511, 100, 0, 0, 0) == GYM_RX_DROP_NO_BLOCK,
        "port 1 took the block with its byte a cycle ahead");
  CHECK(gym_rx_verdict(6, 0, c + 25, 510, 100, 0, 0, 0) == GYM_RX_STORED,
        "port 0 lost the tie");

  // A drained run of session 2 whose last transfer is in cycle d asks for a
  // check in d - 1, so its blocks are free from d + 4 at the earliest and
  // certainly from d + 71.
  store_fill(63);
  c += 100000;
  gym_rx_segment(2, 0, 256, 0, 0);
  gym_rx_begin(0, 7, c, c + 7, 256, 300, 0, 0, err);
  beats(7, c + 7, 6, 256, 300);
  CHECK(gym_rx_verdict(7, 0, c + 50, 256, 300, 0, 0, 0) == GYM_RX_STORED, "freed long ago");
  for (d = 0; d < 4; d++) {
    // words of window 1 take the free block, and the first word of window 2
    // takes in d + 3, d + 4, d + 71 or d + 4 as the spill of the last beat
    static const uint64_t at[4] = {3, 4, 71, 4};
    static const int want[4] = {GYM_RX_DROP_NO_BLOCK, GYM_RX_EITHER, GYM_RX_STORED,
                                GYM_RX_EITHER};
    uint64_t x = c + 250, id = 10 + d;
    store_fill(63);
    gym_rx_accept_open(2, 0x300u * 0x10000u, 3);
    gym_rx_begin(2, 8, c, c + 8, 0, 256, 1, 0, err);
    gym_rx_verdict(8, 2, c + 40, 0, 256, 1, 0, 0);
    gym_rx_drain_start(2, c + 50);
    CHECK(!gym_rx_drain_end(2, 256, 256 + 1460, x, 0, err), "drained run: %s", err);
    if (d < 3) {
      gym_rx_begin(0, id, x + at[d] - 14, x + at[d] - 7, 504, 40, 0, 0, err);
      beats(id, x + at[d] - 7, 0, 504, 40);
      CHECK(gym_rx_verdict(id, 0, x + at[d] + 2, 504, 40, 0, 0, 0) == want[d],
            "a take %llu cycles after the run's last transfer", (unsigned long long)at[d]);
    } else {
      gym_rx_begin(0, id, x - 8, x - 1, 500, 16, 0, 0, err);
      gym_rx_bytes(id, x - 1, 500, 508);
      gym_rx_bytes(id, x, 508, 516);
      CHECK(gym_rx_verdict(id, 0, x + 3, 500, 16, 0, 0, 0) == want[d],
            "a word spilled by the last beat");
    }
    if (want[d] == GYM_RX_EITHER) CHECK(gym_rx_outcomes() == 2, "outcomes %d", gym_rx_outcomes());
  }
}

// A first run that RCV.NXT has passed counts in later merges until its
// discard, which writes the runs in V + 7 on an idle port (section 4.9.1,
// table Discard of a passed first run)
static void passed_runs(int other) {
  static const uint32_t run[4] = {100, 300, 500, 700};
  int i;
  gym_init(0);
  gym_rx_open(3, 0, 3);
  gym_rx_accept_open(3, 0, 3);
  for (i = 0; i < 4; i++)
    CHECK(gym_rx_segment(3, run[i], 100, 0, 0) == GYM_RX_STORED, "run %d", i);
  // another session of the port whose run is ready, so it can be ahead
  if (other) {
    gym_rx_open(4, 0x10000000u, 3);
    gym_rx_accept_open(4, 0x10000000u, 3);
    CHECK(gym_rx_segment(4, 100, 100, 0, 0) == GYM_RX_STORED, "other session");
  }
  gym_rx_begin(3, 1, 1000000, 1000007, 0, 250, 1, 0, err);
  CHECK(gym_rx_verdict(1, 3, 1000020, 0, 250, 1, 0, 0) == GYM_RX_DELIVERED, "first run passed");
  if (other) {
    gym_rx_begin(4, 2, 1000000, 1000007, 0, 100, 1, 0, err);
    gym_rx_verdict(2, 4, 1000010, 0, 100, 1, 0, 0);
  }
}

static void test_rx_store_discard(void) {
  uint64_t v = 1000020, c;

  // a merge in V + 12 comes before the discard: the passed run is the fifth
  passed_runs(0);
  CHECK(gym_rx_runs(3) == 4, "runs %d after the verdict", gym_rx_runs(3));
  c = v - 6;
  gym_rx_begin(3, 3, c, c + 7, 900, 20, 0, 0, err);
  beats(3, c + 7, 6, 900, 20);
  CHECK(gym_rx_verdict(3, 3, v + 9, 900, 20, 0, 0, 0) == GYM_RX_DROP_RUNS,
        "segment merged before the discard");

  // on an idle port the discard writes in V + 7 and the segment is stored
  passed_runs(0);
  c = v + 100;
  gym_rx_begin(3, 3, c, c + 7, 900, 20, 0, 0, err);
  beats(3, c + 7, 6, 900, 20);
  CHECK(gym_rx_verdict(3, 3, c + 14, 900, 20, 0, 0, 0) == GYM_RX_STORED,
        "segment merged after the discard");
  CHECK(gym_rx_runs(3) == 4, "runs %d", gym_rx_runs(3));

  // the discard's blocks are freed from V + 12 to V + 7 + SESSIONS + 8
  passed_runs(0);
  gym_rx_advance(v + 6);
  CHECK(gym_rx_runs(3) == 4 && gym_rx_blocks_used() == 4, "runs %d blocks %d before the discard",
        gym_rx_runs(3), gym_rx_blocks_used());
  gym_rx_advance(v + 7);
  CHECK(gym_rx_runs(3) == 3, "runs %d after the discard", gym_rx_runs(3));
  gym_rx_advance(v + 7 + 64 + 7);
  CHECK(gym_rx_blocks_used() == 4, "blocks %d before the release bound", gym_rx_blocks_used());
  gym_rx_advance(v + 7 + 64 + 8);
  CHECK(gym_rx_blocks_used() == 3, "blocks %d after the release bound", gym_rx_blocks_used());

  // a header at RCV.NXT while the discard is due meets no drain under way:
  // the segment is delivered, or refused for record room and not stored
  passed_runs(0);
  CHECK(!gym_rx_begin(3, 3, v - 5, v + 2, 250, 10, 1, 0, err), "delivered: %s", err);
  passed_runs(0);
  gym_rx_begin(3, 3, v - 5, v + 2, 250, 10, 0, 0, err);
  CHECK(gym_rx_verdict(3, 3, v + 6, 250, 10, 0, 0, 0) == GYM_RX_DROP_ROOM,
        "segment at RCV.NXT taken into the store");

  // with a run of another session ahead the discard may come as late as
  // V + 14 + 397, so a merge in between has both outcomes
  passed_runs(1);
  c = v + 100;
  gym_rx_begin(3, 3, c, c + 7, 900, 20, 0, 0, err);
  beats(3, c + 7, 6, 900, 20);
  CHECK(gym_rx_verdict(3, 3, c + 14, 900, 20, 0, 0, 0) == GYM_RX_EITHER,
        "merge inside the discard range");
  // a segment that the passed run does not push past four runs is stored
  // whether or not the discard came first, so nothing is split
  passed_runs(1);
  c = v + 100;
  gym_rx_begin(3, 3, c, c + 7, 800, 20, 0, 0, err);
  beats(3, c + 7, 6, 800, 20);
  CHECK(gym_rx_verdict(3, 3, c + 14, 800, 20, 0, 0, 0) == GYM_RX_STORED && gym_rx_outcomes() == 1,
        "merge joining the last run, outcomes %d", gym_rx_outcomes());
  passed_runs(1);
  c = v + 14 + 397;
  gym_rx_begin(3, 3, c, c + 7, 900, 20, 0, 0, err);
  beats(3, c + 7, 6, 900, 20);
  CHECK(gym_rx_verdict(3, 3, c + 14, 900, 20, 0, 0, 0) == GYM_RX_STORED,
        "merge after the discard range");
}

// A drained run reaches the stream as several segments, and RCV.NXT moves
// only at the end of the run, its first run's end or 1,460 bytes
static void test_rx_store_run(void) {
  uint64_t c = 1000000;
  gym_init(0);
  gym_rx_open(3, 0, 3);
  gym_rx_accept_open(3, 0, 3);

  // segments in store
  gym_rx_begin(3, 1, c, c + 8, 100, 1000, 0, 0, err);
  gym_rx_bytes(1, c + 8, 100, 1100);
  CHECK(gym_rx_verdict(1, 3, c + 140, 100, 1000, 0, 0, 0) == GYM_RX_STORED, "first stored");
  c += 200;
  gym_rx_begin(3, 2, c, c + 8, 1100, 1000, 0, 0, err);
  gym_rx_bytes(2, c + 8, 1100, 2100);
  CHECK(gym_rx_verdict(2, 3, c + 140, 1100, 1000, 0, 0, 0) == GYM_RX_STORED, "second stored");
  CHECK(gym_rx_runs(3) == 1 && gym_rx_held(3) == 2000, "runs %d held %u", gym_rx_runs(3),
        gym_rx_held(3));
  c += 200;
  gym_rx_begin(3, 3, c, c + 8, 0, 100, 1, 0, err);
  gym_rx_verdict(3, 3, c + 20, 0, 100, 1, 0, 0);
  c += 100;

  // first run cut at 1,460 bytes in two segments
  gym_rx_drain_start(3, c);
  CHECK(!gym_rx_drain_end(3, 100, 900, c + 110, 0, err), "first segment: %s", err);
  CHECK(gym_rx_nxt(3) == 100, "RCV.NXT %u moved inside the run", gym_rx_nxt(3));
  CHECK(gym_rx_begin(3, 4, c + 112, c + 120, 100, 64, 1, 0, err),
        "segment delivered live between two segments of the run");
  gym_rx_drain_start(3, c + 130);
  CHECK(!gym_rx_drain_end(3, 900, 1560, c + 230, 0, err), "second segment: %s", err);
  CHECK(gym_rx_nxt(3) == 1560, "RCV.NXT %u after the run", gym_rx_nxt(3));

  // next run to the first run's end
  c += 400;
  gym_rx_drain_start(3, c);
  CHECK(!gym_rx_drain_end(3, 1560, 1800, c + 40, 0, err), "third segment: %s", err);
  CHECK(gym_rx_nxt(3) == 1560, "RCV.NXT %u moved inside the second run", gym_rx_nxt(3));
  gym_rx_drain_start(3, c + 50);
  CHECK(!gym_rx_drain_end(3, 1800, 2100, c + 100, 0, err), "fourth segment: %s", err);
  CHECK(gym_rx_nxt(3) == 2100 && gym_rx_runs(3) == 0, "RCV.NXT %u runs %d at the end",
        gym_rx_nxt(3), gym_rx_runs(3));

  // among replayed duplicates a segment end is a range, and the run ends at
  // the latest end of the first run inside it
  c += 400;
  gym_rx_begin(3, 5, c, c + 8, 2110, 50, 0, 0, err);
  gym_rx_bytes(5, c + 8, 2110, 2160);
  CHECK(gym_rx_verdict(5, 3, c + 20, 2110, 50, 0, 0, 0) == GYM_RX_STORED, "range run stored");
  c += 100;
  gym_rx_begin(3, 6, c, c + 8, 2100, 10, 1, 0, err);
  gym_rx_verdict(6, 3, c + 12, 2100, 10, 1, 0, 0);
  c += 100;
  gym_rx_drain_start(3, c);
  CHECK(!gym_rx_drain_range(3, 2110, 2110, 2120, 2140, c + 20, 0, err), "range segment: %s",
        err);
  CHECK(gym_rx_nxt(3) == 2110, "RCV.NXT %u moved at a range without a run end", gym_rx_nxt(3));
  CHECK(!gym_rx_drain_range(3, 2120, 2140, 2150, 2175, c + 40, 0, err), "range end: %s", err);
  CHECK(gym_rx_nxt(3) == 2160, "RCV.NXT %u after a range holding the run end", gym_rx_nxt(3));

  // a segment whose start range misses the end of the run before it
  c += 400;
  gym_rx_begin(3, 7, c, c + 8, 2170, 40, 0, 0, err);
  gym_rx_bytes(7, c + 8, 2170, 2210);
  gym_rx_verdict(7, 3, c + 20, 2170, 40, 0, 0, 0);
  c += 100;
  gym_rx_begin(3, 8, c, c + 8, 2160, 10, 1, 0, err);
  gym_rx_verdict(8, 3, c + 12, 2160, 10, 1, 0, 0);
  c += 100;
  gym_rx_drain_start(3, c);
  CHECK(gym_rx_drain_range(3, 2172, 2179, 2180, 2190, c + 20, 0, err),
        "a start range without RCV.NXT not reported");

  // a range that holds two run ends moves RCV.NXT to the later one, so a
  // segment above the earlier one whose header reads RCV.NXT at the end may
  // be stored, until a run end that is certain
  c += 400;
  gym_rx_open(4, 0, 3);
  gym_rx_accept_open(4, 0, 3);
  gym_rx_begin(4, 9, c, c + 8, 20, 30, 0, 0, err);
  gym_rx_bytes(9, c + 8, 20, 50);
  gym_rx_verdict(9, 4, c + 20, 20, 30, 0, 0, 0);
  c += 100;
  gym_rx_begin(4, 10, c, c + 8, 0, 20, 1, 0, err);
  gym_rx_verdict(10, 4, c + 12, 0, 20, 1, 0, 0);
  c += 100;
  gym_rx_begin(4, 11, c, c + 8, 50, 10, 0, 0, err);
  gym_rx_bytes(11, c + 8, 50, 60);
  gym_rx_verdict(11, 4, c + 12, 50, 10, 0, 0, 0);
  c += 20;
  gym_rx_drain_start(4, c);
  CHECK(!gym_rx_drain_range(4, 20, 20, 40, 64, c + 20, 0, err), "two ends in range: %s", err);
  CHECK(gym_rx_nxt(4) == 60, "RCV.NXT %u after a range holding two ends", gym_rx_nxt(4));
  CHECK(!gym_rx_begin(4, 12, c + 11, c + 19, 60, 20, 0, 0, err), "behind: %s", err);
  gym_rx_bytes(12, c + 19, 60, 80);
  CHECK(gym_rx_verdict(12, 4, c + 24, 60, 20, 0, 0, 0) == GYM_RX_EITHER,
        "segment at RCV.NXT after an uncertain run end not kept both ways");
  c += 100;
  gym_rx_drain_start(4, c);
  CHECK(!gym_rx_drain_end(4, 60, 80, c + 20, 0, err), "run of the kept segment: %s", err);
  CHECK(gym_rx_nxt(4) == 80, "RCV.NXT %u after the kept segment", gym_rx_nxt(4));
  c += 100;
  gym_rx_begin(4, 13, c, c + 8, 80, 20, 0, 0, err);
  gym_rx_bytes(13, c + 8, 80, 100);
  CHECK(gym_rx_verdict(13, 4, c + 14, 80, 20, 0, 0, 0) == GYM_RX_DROP_ROOM,
        "segment at RCV.NXT after a certain run end taken into the store");

  // a segment of the draining session across RCV.NXT is stored from RCV.NXT
  // on, and a later run delivers its bytes past the run under way
  c += 400;
  gym_rx_open(5, 0, 3);
  gym_rx_accept_open(5, 0, 3);
  gym_rx_begin(5, 14, c, c + 8, 200, 400, 0, 0, err);
  gym_rx_bytes(14, c + 8, 200, 600);
  gym_rx_verdict(14, 5, c + 60, 200, 400, 0, 0, 0);
  c += 100;
  gym_rx_begin(5, 15, c, c + 8, 0, 200, 1, 0, err);
  gym_rx_verdict(15, 5, c + 30, 0, 200, 1, 0, 0);
  c += 100;
  gym_rx_drain_start(5, c);
  CHECK(!gym_rx_begin(5, 16, c + 10, c + 18, 150, 550, 0, 0, err), "across RCV.NXT: %s", err);
  gym_rx_bytes(16, c + 18, 150, 700);
  CHECK(gym_rx_verdict(16, 5, c + 90, 150, 550, 0, 0, 0) == GYM_RX_STORED,
        "segment across RCV.NXT while draining not stored");
  CHECK(!gym_rx_drain_end(5, 200, 600, c + 110, 0, err), "run under way: %s", err);
  CHECK(gym_rx_nxt(5) == 600 && gym_rx_runs(5) == 1 && gym_rx_held(5) == 100,
        "RCV.NXT %u runs %d held %u after the run", gym_rx_nxt(5), gym_rx_runs(5),
        gym_rx_held(5));
  c += 200;
  gym_rx_drain_start(5, c);
  CHECK(!gym_rx_drain_end(5, 600, 700, c + 20, 0, err), "later run: %s", err);
  CHECK(gym_rx_nxt(5) == 700 && gym_rx_runs(5) == 0, "RCV.NXT %u runs %d at the end",
        gym_rx_nxt(5), gym_rx_runs(5));

  // one wholly below RCV.NXT is taken too, and dropped as held
  c += 100;
  gym_rx_begin(5, 17, c, c + 8, 800, 100, 0, 0, err);
  gym_rx_bytes(17, c + 8, 800, 900);
  gym_rx_verdict(17, 5, c + 20, 800, 100, 0, 0, 0);
  c += 100;
  gym_rx_begin(5, 18, c, c + 8, 700, 100, 1, 0, err);
  gym_rx_verdict(18, 5, c + 20, 700, 100, 1, 0, 0);
  c += 100;
  gym_rx_drain_start(5, c);
  CHECK(!gym_rx_begin(5, 19, c + 10, c + 18, 100, 300, 0, 0, err), "below RCV.NXT: %s", err);
  gym_rx_bytes(19, c + 18, 100, 400);
  CHECK(gym_rx_verdict(19, 5, c + 50, 100, 300, 0, 0, 0) == GYM_RX_DROP_HELD,
        "old segment while draining not dropped as held");
  CHECK(!gym_rx_drain_end(5, 800, 900, c + 80, 0, err), "run after the old segment: %s", err);
}

// Two takes of session 0 that may each come before or after a release of
// session 2 leave its first run ending at 512, 768 or 800 bytes. A drained
// run may stop at any of these, the middle one included.
static void test_rx_store_run_middle(void) {
  uint64_t c = 1100000, x = c + 250;
  store_fill(62);
  CHECK(gym_rx_segment(0, 100, 156, 0, 0) == GYM_RX_STORED, "window 0");
  CHECK(gym_rx_segment(0, 256, 256, 0, 0) == GYM_RX_STORED, "window 1");
  CHECK(gym_rx_blocks_used() == 64, "blocks %d", gym_rx_blocks_used());

  // blocks of session 2 free from x + 4 to x + 71
  gym_rx_begin(2, 1, c, c + 8, 0, 256, 1, 0, err);
  gym_rx_verdict(1, 2, c + 40, 0, 256, 1, 0, 0);
  gym_rx_drain_start(2, c + 50);
  CHECK(!gym_rx_drain_end(2, 256, 256 + 1460, x, 0, err), "run of session 2: %s", err);

  // takes inside that range
  gym_rx_begin(0, 2, x - 6, x + 1, 512, 256, 0, 0, err);
  beats(2, x + 1, 0, 512, 256);
  CHECK(gym_rx_verdict(2, 0, x + 40, 512, 256, 0, 0, 0) == GYM_RX_EITHER, "window 2");
  gym_rx_begin(0, 3, x + 35, x + 42, 768, 32, 0, 0, err);
  beats(3, x + 42, 0, 768, 32);
  CHECK(gym_rx_verdict(3, 0, x + 52, 768, 32, 0, 0, 0) == GYM_RX_EITHER, "window 3");

  // run to the middle end
  gym_rx_begin(0, 4, x + 60, x + 68, 0, 100, 1, 0, err);
  gym_rx_verdict(4, 0, x + 80, 0, 100, 1, 0, 0);
  gym_rx_drain_start(0, x + 100);
  CHECK(!gym_rx_drain_end(0, 100, 768, x + 200, 0, err), "run to 768: %s", err);
  CHECK(gym_rx_nxt(0) == 768, "RCV.NXT %u after a run to the middle end", gym_rx_nxt(0));
}

// A run that goes past 1,467 bytes is a fault
static void test_rx_store_run_long(void) {
  uint64_t c = 1000000;
  gym_init(0);
  gym_rx_open(3, 0, 3);
  gym_rx_accept_open(3, 0, 3);
  gym_rx_begin(3, 1, c, c + 8, 100, 1600, 0, 0, err);
  gym_rx_bytes(1, c + 8, 100, 1700);
  CHECK(gym_rx_verdict(1, 3, c + 220, 100, 1600, 0, 0, 0) == GYM_RX_STORED, "stored");
  c += 300;
  gym_rx_begin(3, 2, c, c + 8, 0, 100, 1, 0, err);
  gym_rx_verdict(3, 3, c + 20, 0, 100, 1, 0, 0);
  c += 100;
  gym_rx_drain_start(3, c);
  CHECK(!gym_rx_drain_end(3, 100, 900, c + 110, 0, err), "first segment: %s", err);
  gym_rx_drain_start(3, c + 130);
  CHECK(gym_rx_drain_end(3, 900, 1600, c + 230, 0, err), "run of 1,500 bytes not reported");
}

// RTT sample of 195,312 cycles (499 us): SRTT 499, RTTVAR 249, RTO 1497 us
static void test_tx(void) {
  uint32_t iss = 0xFFFFFFF0u, a = iss + 1;
  uint64_t t;
  int i;
  gym_init(1);
  gym_tx_reset();
  gym_tx_config(0, 1, 8);
  gym_tx_seg(0, 100, iss, 0, 1, 0, 0, err);
  gym_tx_ack(0, 200, a, a + 65535, 0, 1, 0, 0, 1460);
  CHECK(gym_tx_query(0, GYM_TX_SMSS) == 230, "SMSS %lld", (long long)gym_tx_query(0, GYM_TX_SMSS));
  CHECK(gym_tx_query(0, GYM_TX_CWND) == 920, "initial cwnd %lld",
        (long long)gym_tx_query(0, GYM_TX_CWND));
  CHECK(gym_tx_seg(0, 1000, a, 41, 0, 0, 0, err) == 0, "first segment: %s", err);
  gym_tx_ack(0, 1000 + 195312, a + 41, a + 41 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SRTT_US) == 499 && gym_tx_query(0, GYM_TX_RTTVAR_US) == 249 &&
        gym_tx_query(0, GYM_TX_RTO_US) == 1497, "SRTT %lld RTTVAR %lld RTO %lld",
        (long long)gym_tx_query(0, GYM_TX_SRTT_US), (long long)gym_tx_query(0, GYM_TX_RTTVAR_US),
        (long long)gym_tx_query(0, GYM_TX_RTO_US));
  CHECK(gym_tx_query(0, GYM_TX_CWND) == 961, "slow start cwnd %lld",
        (long long)gym_tx_query(0, GYM_TX_CWND));

  // timeout, early retransmission refused, backoff
  t = 300000;
  CHECK(gym_tx_seg(0, t, a + 41, 41, 0, 0, 0, err) == 0, "second segment: %s", err);
  CHECK(gym_tx_seg(0, t + 3900, a + 41, 41, 0, 0, 0, err) != 0, "early retransmission taken");
  CHECK(gym_tx_seg(0, t + 584765, a + 41, 41, 0, 0, 0, err) == 0, "timeout: %s", err);
  CHECK(gym_tx_query(0, GYM_TX_TIMEOUTS) == 1 && gym_tx_query(0, GYM_TX_CWND) == 230 &&
        gym_tx_query(0, GYM_TX_RTO_US) == 2994, "timeout state cwnd %lld RTO %lld",
        (long long)gym_tx_query(0, GYM_TX_CWND), (long long)gym_tx_query(0, GYM_TX_RTO_US));
  CHECK(gym_tx_tick(0, t + 584765 + 2 * 584765 + 30000, err) != 0, "missing timeout not seen");
  gym_tx_ack(0, t + 3 * 584765, a + 82, a + 82 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SAMPLES) == 1, "sample from a retransmitted segment");

  // third duplicate ACK, fast retransmission, deflation
  t = 4000000;
  for (i = 0; i < 6; i++)
    CHECK(gym_tx_seg(0, t + 20 * i, a + 82 + 41 * i, 41, 0, 0, 0, err) == 0, "burst: %s", err);
  for (i = 0; i < 3; i++) gym_tx_ack(0, t + 500 + i, a + 82, a + 82 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SSTHRESH) == 460 && gym_tx_query(0, GYM_TX_CWND) == 1150,
        "fast retransmit ssthresh %lld cwnd %lld", (long long)gym_tx_query(0, GYM_TX_SSTHRESH),
        (long long)gym_tx_query(0, GYM_TX_CWND));
  CHECK(gym_tx_seg(0, t + 600, a + 82, 41, 0, 0, 0, err) == 0, "fast retransmission: %s", err);
  gym_tx_ack(0, t + 900, a + 82 + 246, a + 82 + 246 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_FAST_RTX) == 1 && gym_tx_query(0, GYM_TX_CWND) == 460,
        "after recovery cwnd %lld", (long long)gym_tx_query(0, GYM_TX_CWND));
  CHECK(gym_tx_query(0, GYM_TX_FR_END_CYCLE) == (int64_t)(t + 900), "end of recovery at %lld",
        (long long)gym_tx_query(0, GYM_TX_FR_END_CYCLE));
  CHECK(gym_tx_seg(0, t + 1000, a + 328, 461, 0, 0, 0, err) != 0, "segment beyond cwnd taken");
}

// Karn's rule on a timeout. The first sample gives an RTO of 1,497 us. The
// ACK of a segment sent again after its RTO gives no sample, whether it
// answers the first copy or the retransmission, so the doubled RTO stays
// until a segment sent once is acknowledged.
static void test_karn(void) {
  uint32_t iss = 0x7FFFFFF0u, a = iss + 1;
  uint64_t rto = 584765, t;
  gym_init(1);
  gym_tx_reset();
  gym_tx_config(0, 1, 8);
  gym_tx_seg(0, 100, iss, 0, 1, 0, 0, err);
  gym_tx_ack(0, 200, a, a + 65535, 0, 1, 0, 0, 1460);
  gym_tx_seg(0, 1000, a, 41, 0, 0, 0, err);
  gym_tx_ack(0, 1000 + 195312, a + 41, a + 41 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_RTO_US) == 1497, "RTO %lld after the first sample",
        (long long)gym_tx_query(0, GYM_TX_RTO_US));

  // spurious timeout: the first copy's ACK comes after the retransmission
  t = 400000;
  CHECK(gym_tx_seg(0, t, a + 41, 41, 0, 0, 0, err) == 0, "segment: %s", err);
  CHECK(gym_tx_seg(0, t + rto, a + 41, 41, 0, 0, 0, err) == 0, "timeout: %s", err);
  gym_tx_ack(0, t + rto + 20000, a + 82, a + 82 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SAMPLES) == 1 && gym_tx_query(0, GYM_TX_RTO_US) == 2994,
        "late ACK of the first copy: %lld samples, RTO %lld",
        (long long)gym_tx_query(0, GYM_TX_SAMPLES), (long long)gym_tx_query(0, GYM_TX_RTO_US));

  // the next loss times out at the doubled RTO, not before
  t = 2000000;
  CHECK(gym_tx_seg(0, t, a + 82, 41, 0, 0, 0, err) == 0, "segment: %s", err);
  CHECK(gym_tx_seg(0, t + rto + 100, a + 82, 41, 0, 0, 0, err) != 0,
        "retransmission at the RTO of before the timeout taken");
  CHECK(gym_tx_seg(0, t + 2 * rto, a + 82, 41, 0, 0, 0, err) == 0, "doubled timeout: %s", err);
  gym_tx_ack(0, t + 2 * rto + 5000, a + 123, a + 123 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SAMPLES) == 1 && gym_tx_query(0, GYM_TX_RTO_US) == 4 * 1497,
        "ACK of the retransmission: %lld samples, RTO %lld",
        (long long)gym_tx_query(0, GYM_TX_SAMPLES), (long long)gym_tx_query(0, GYM_TX_RTO_US));

  // a segment sent once is sampled and the backoff ends
  t = 5000000;
  CHECK(gym_tx_seg(0, t, a + 123, 41, 0, 0, 0, err) == 0, "segment: %s", err);
  gym_tx_ack(0, t + 195312, a + 164, a + 164 + 65535, 0, 0, 0, 0, 0);
  CHECK(gym_tx_query(0, GYM_TX_SAMPLES) == 2 && gym_tx_query(0, GYM_TX_RTO_US) == 1248,
        "fresh sample: %lld samples, RTO %lld", (long long)gym_tx_query(0, GYM_TX_SAMPLES),
        (long long)gym_tx_query(0, GYM_TX_RTO_US));
  CHECK(gym_tx_query(0, GYM_TX_TIMEOUTS) == 2, "timeouts %lld",
        (long long)gym_tx_query(0, GYM_TX_TIMEOUTS));
}

// Twelve segments of 41 bytes are outstanding when a new ACK that moves
// SND.UNA by 164 bytes and shrinks the window to 41 reaches the engine
// 2,000 cycles after the RTO of 1 ms, before any retransmission. Taken
// first, the ACK gives a sample of 1,005 us and an RTO of 1,143 us. A
// retransmission from the new SND.UNA right after the ACK can only follow
// an expiry acted on first, so it counts as the timeout: no sample, the RTO
// doubled to 2,000 us from the ACK, cwnd SMSS plus the 164 bytes and a send
// limit 41 bytes past SND.UNA. With nothing sent, a retransmission is
// missing only past the later deadline, that of the expiry.
static void test_tx_expiry_ack(void) {
  uint32_t iss = 0x10000000u, a = iss + 1, u = a + 41;
  uint64_t rto = 390625, t = 100000, ack_at = t + rto + 2000;
  int i, k;
  for (k = 0; k < 2; k++) {
    gym_init(1);
    gym_tx_reset();
    gym_tx_config(0, 1, 8);
    gym_tx_seg(0, 100, iss, 0, 1, 0, 0, err);
    gym_tx_ack(0, 200, a, a + 65535, 0, 1, 0, 0, 1460);
    gym_tx_seg(0, 1000, a, 41, 0, 0, 0, err);
    gym_tx_ack(0, 1000 + 3906, u, u + 65535, 0, 0, 0, 0, 0);
    CHECK(gym_tx_query(0, GYM_TX_RTO_US) == 1000, "RTO %lld after a short sample",
          (long long)gym_tx_query(0, GYM_TX_RTO_US));
    for (i = 0; i < 12; i++)
      CHECK(gym_tx_seg(0, t + 30 * i, u + 41 * i, 41, 0, 0, 0, err) == 0, "order %d: %s", i, err);
    gym_tx_ack(0, ack_at, u + 164, u + 205, 0, 0, 0, 0, 0);
    CHECK(gym_tx_query(0, GYM_TX_SAMPLES) == 2 && gym_tx_query(0, GYM_TX_TIMEOUTS) == 0 &&
              gym_tx_query(0, GYM_TX_RTO_US) == 1143,
          "ACK taken first: %lld samples, %lld timeouts, RTO %lld",
          (long long)gym_tx_query(0, GYM_TX_SAMPLES), (long long)gym_tx_query(0, GYM_TX_TIMEOUTS),
          (long long)gym_tx_query(0, GYM_TX_RTO_US));
    if (k == 0) {
      CHECK(gym_tx_seg(0, ack_at + 100, u + 164, 41, 0, 0, 0, err) == 0,
            "retransmission right after the ACK: %s", err);
      CHECK(gym_tx_query(0, GYM_TX_TIMEOUTS) == 1 && gym_tx_query(0, GYM_TX_SAMPLES) == 1 &&
                gym_tx_query(0, GYM_TX_RTO_US) == 2000 && gym_tx_query(0, GYM_TX_CWND) == 394 &&
                gym_tx_query(0, GYM_TX_TIMER_DUE) == (int64_t)(ack_at + 2 * rto),
            "expiry first: %lld timeouts, %lld samples, RTO %lld, cwnd %lld, timer due %lld",
            (long long)gym_tx_query(0, GYM_TX_TIMEOUTS), (long long)gym_tx_query(0, GYM_TX_SAMPLES),
            (long long)gym_tx_query(0, GYM_TX_RTO_US), (long long)gym_tx_query(0, GYM_TX_CWND),
            (long long)gym_tx_query(0, GYM_TX_TIMER_DUE));
      CHECK(gym_tx_seg(0, ack_at + 200, u + 164, 66, 0, 0, 0, err) != 0,
            "retransmission past the shrunk window taken");
    } else {
      CHECK(gym_tx_tick(0, ack_at + 500000, err) == 0, "deadline of the ACK taken first: %s",
            err);
      CHECK(gym_tx_tick(0, ack_at + 2 * rto + 20000, err) != 0,
            "no retransmission past both deadlines not reported");
    }
  }
}

// RST acceptance by state: the SYN's ACK in SYN-SENT, the window from
// RCV.NXT (scale 3, so 524,280 bytes) in a synchronized state, RCV.NXT one
// past a FIN taken, and nothing once closed
static void test_rst(void) {
  uint32_t iss = 0x10000000u, base = 0xFFFFFF00u, wnd = 0xFFFFu << 3;
  gym_init(1);
  gym_tx_reset();
  gym_tx_config(0, 1, 8);
  gym_tx_seg(0, 100, iss, 0, 1, 0, 0, err);
  CHECK(!gym_rst_accept(0, 0, 0, 0), "SYN-SENT RST without ACK accepted");
  CHECK(!gym_rst_accept(0, 0, 1, iss + 2), "SYN-SENT RST with another ACK accepted");
  CHECK(gym_rst_accept(0, 12345, 1, iss + 1), "SYN-SENT RST of the SYN ignored");
  CHECK(!gym_rst_accept(0, 12345, 1, iss + 1), "RST of a closed session accepted");

  gym_tx_seg(0, 1000, iss, 0, 1, 0, 0, err);
  gym_tx_ack(0, 1100, iss + 1, iss + 1 + 65535, 0, 1, 0, 0, 1460);
  gym_rx_open(0, base, 3);
  gym_rx_accept_open(0, base, 3);
  CHECK(!gym_rst_accept(0, base + wnd, 1, 0), "RST at the window's end accepted");
  CHECK(!gym_rst_accept(0, base - 1, 0, 0), "RST below RCV.NXT accepted");
  CHECK(gym_rst_accept(0, base + wnd - 1, 0, 0), "RST at the window's last byte ignored");
  CHECK(gym_rst_count(0, 1) == 2 && gym_rst_count(0, 0) == 5, "counts %u accepted %u ignored",
        gym_rst_count(0, 1), gym_rst_count(0, 0));

  gym_tx_seg(0, 2000, iss, 0, 1, 0, 0, err);
  gym_tx_ack(0, 2100, iss + 1, iss + 1 + 65535, 0, 1, 0, 0, 1460);
  gym_rx_open(0, base, 3);
  gym_rx_accept_open(0, base, 3);
  CHECK(gym_rx_segment(0, 0, 300, 0, 0) == GYM_RX_DELIVERED, "data before the FIN");
  gym_rx_fin(0, base + 300);
  CHECK(gym_rx_seq_nxt(0) == base + 301, "RCV.NXT %08x after the FIN", gym_rx_seq_nxt(0));
  CHECK(!gym_rst_accept(0, base + 300, 1, 0), "RST at the FIN accepted");
  CHECK(gym_rst_accept(0, base + 301, 1, 0), "RST after the FIN ignored");
}

// Waits of the specification's example (F = 10, M = 50), the cap at F when
// M is smaller, and the ISS step per wait
static void test_reconnect(void) {
  static const uint32_t want[6] = {10, 20, 40, 50, 50, 50};
  int i;
  gym_init(1);
  gym_set_session(0, 0, 0, 0x10000000u, 0, 0);
  gym_recon_commit(0, 1, 0x10000000u, 10, 50);
  CHECK(gym_recon_loss(0) == 0, "reconnect before an open command");
  gym_recon_open_cmd(0);
  for (i = 0; i < 6; i++) CHECK(gym_recon_loss(0) == want[i], "wait %d: %u", i, want[i]);
  CHECK(gym_recon_iss(0) == 0x16000000u, "ISS after six waits %08x", gym_recon_iss(0));
  gym_recon_live(0);
  CHECK(gym_recon_loss(0) == 10, "first wait after LIVE");
  gym_recon_commit(0, 1, 0xFF800000u, 40, 5);
  gym_recon_open_cmd(0);
  CHECK(gym_recon_loss(0) == 40 && gym_recon_loss(0) == 40, "cap at F when M is smaller");
  CHECK(gym_recon_iss(0) == 0x01800000u, "ISS wraps %08x", gym_recon_iss(0));
  gym_recon_disarm(0);
  CHECK(gym_recon_loss(0) == 0, "reconnect after a disarm");
  gym_recon_open_cmd(0);
  gym_recon_commit(0, 1, 0x10000000u, 0, 50);
  CHECK(gym_recon_loss(0) == 0, "reconnect with F = 0");
}

// ---- Replay rules ---------------------------------------------------------------

typedef struct {
  uint32_t lo[4];
  uint32_t hi[4];
  int      n;
} drops_t;

static int dropped_at(const drops_t *d, uint32_t o) {
  int i;
  for (i = 0; d && i < d->n; i++)
    if (o >= d->lo[i] && o < d->hi[i]) return 1;
  return 0;
}

// One segment of stream bytes [off, off + n) in lanes from lane0, placed by
// offset. Lanes in the drop ranges are expected clear, and marks come from a
// walk of the stream that knows nothing of duplicates.
static gym_df_t replay_walker;

static int replay_segment(const uint8_t *stream, uint32_t off, int n, int lane0,
                          const drops_t *drops, int err_at, int cut, int close) {
  gym_df_t walker = replay_walker;
  gym_dec_t t;
  int lane = lane0, i = 0, first = 1, rc = 0, k, flags, in_err = 0;
  uint8_t ty;
  while (i < n) {
    memset(&t, 0, sizeof(t));
    t.seg_first = first;
    t.cut = first ? cut : 0;
    t.lane_map = 1;
    for (k = 0; k < 8; k++) t.lane_off[k] = -1;
    first = 0;
    k = 0;
    for (; lane < 8 && i < n; lane++, i++) {
      uint32_t o = off + (uint32_t)i;
      int dropped = dropped_at(drops, o);
      t.lane_off[lane] = o;
      t.data[lane] = stream[o];
      if ((int)o == err_at) in_err = 1;
      flags = gym_df_byte(&walker, stream[o], &ty);
      if (in_err) continue;
      if (flags & GYM_DF_END) t.end_type[k++] = dropped ? 0 : ty;
      if (dropped) continue;
      t.keep |= 1 << lane;
      if (flags & GYM_DF_START) t.msg_start |= 1 << lane;
      if (flags & GYM_DF_END) t.msg_end |= 1 << lane;
    }
    t.frame_err = in_err;
    lane = 0;
    if (i == n && close) {
      t.last = 1;
      t.commit = close == 1;
      t.kill = close != 1;
    }
    if (gym_dec(0, &t, err)) rc = 1;
  }
  if (close == 1) replay_walker = walker;
  return rc;
}

static int accept_msg(uint8_t *m, uint32_t next_out, uint32_t replay_from) {
  msg(m, 0x41, 11);
  put_be(m + 3, next_out, 4);
  put_be(m + 7, replay_from, 4);
  return 11;
}

static int reject_msg(uint8_t *m, uint64_t clid) {
  msg(m, 0x55, 12);
  put_be(m + 3, clid, 8);
  return 12;
}

static void test_replay(void) {
  uint8_t s[2048], bulletin[512];
  drops_t drops;
  int n = 0, a, b, c, d, i;
  gym_init(1);
  msg(bulletin, 0x42, 512);
  for (i = 3; i < 512; i++) bulletin[i] = (uint8_t)i;

  // first connection: messages 1 to 3, then a bulletin cut after 100 bytes
  gym_conn_open(0);
  memset(&replay_walker, 0, sizeof(replay_walker));
  CHECK(!gym_cut_due(0), "cut due on the first connection");
  n += accept_msg(s + n, 1, 1);
  n += reject_msg(s + n, 501);
  n += reject_msg(s + n, 502);
  n += reject_msg(s + n, 503);
  a = n;
  memcpy(s + n, bulletin, 512);
  n += 512;
  gym_venue_append(0, s, n);
  CHECK(!replay_segment(s, 0, a + 100, 6, NULL, -1, 0, 1), "first connection: %s", err);
  CHECK(gym_in_vseq(0) == 3, "in_vseq %u after three rejects", gym_in_vseq(0));

  // The close leaves the bulletin open. The venue replays from 2 for N = 4,
  // with a heartbeat between the duplicates.
  gym_conn_open(0);
  memset(&replay_walker, 0, sizeof(replay_walker));
  CHECK(gym_cut_due(0), "no cut due after a close with a message open");
  n = 0;
  n += accept_msg(s + n, 1, 2);
  a = n;
  n += reject_msg(s + n, 502);
  b = n;
  n += msg(s + n, 0x48, 3);
  c = n;
  n += reject_msg(s + n, 503);
  d = n;
  memcpy(s + n, bulletin, 512);
  n += 512;
  n += reject_msg(s + n, 505);
  gym_venue_append(0, s, n);
  drops.n = 2;
  drops.lo[0] = (uint32_t)a;
  drops.hi[0] = (uint32_t)b;
  drops.lo[1] = (uint32_t)c;
  drops.hi[1] = (uint32_t)d;

  // a first transfer without cut is an error, and its kill keeps the mark
  CHECK(replay_segment(s, 0, 11, 6, &drops, -1, 0, 2), "segment without cut accepted");
  CHECK(gym_cut_due(0), "kill cleared the cut");

  // the accept and the first duplicate's length, then the rest
  CHECK(!replay_segment(s, 0, a + 2, 6, &drops, -1, 1, 1), "accept: %s", err);
  CHECK(!gym_cut_due(0), "commit left the cut due");
  CHECK(!replay_segment(s, (uint32_t)a + 2, n - a - 2, 0, &drops, -1, 0, 1), "replay: %s", err);
  CHECK(gym_in_vseq(0) == 5, "in_vseq %u, 5 expected", gym_in_vseq(0));
  CHECK(gym_dups_dropped(0) == 2, "%u duplicates dropped", gym_dups_dropped(0));
  CHECK(gym_committed(0) == (uint32_t)n, "committed %u of %d", gym_committed(0), n);

  // a duplicate delivered as a new message is an error
  gym_conn_open(0);
  memset(&replay_walker, 0, sizeof(replay_walker));
  CHECK(!gym_cut_due(0), "cut due after a close with nothing open");
  n = 0;
  n += accept_msg(s + n, 1, 5);
  a = n;
  n += reject_msg(s + n, 505);
  gym_venue_append(0, s, n);
  CHECK(replay_segment(s, 0, n, 6, NULL, -1, 0, 2), "duplicate delivered");

  // R > N: framing error at the accept's last byte
  gym_conn_open(0);
  memset(&replay_walker, 0, sizeof(replay_walker));
  n = 0;
  n += accept_msg(s + n, 1, 7);
  n += reject_msg(s + n, 507);
  gym_venue_append(0, s, n);
  CHECK(!replay_segment(s, 0, n, 6, NULL, 10, 0, 1), "R > N: %s", err);
  CHECK(gym_frame_err_seen(0), "no framing error for R > N");
  gym_conn_open(0);
  CHECK(gym_cut_due(0), "the accept left open by its framing error is not cut");

  // A drained run ends among duplicates. The deframer is moved over them,
  // and a heartbeat among them that begins in lane 7 may have been dropped.
  memset(&replay_walker, 0, sizeof(replay_walker));
  n = 0;
  n += accept_msg(s + n, 1, 4);
  a = n;
  n += reject_msg(s + n, 504);
  b = n;
  n += msg(s + n, 0x48, 3);
  n += reject_msg(s + n, 505);
  c = n;
  n += reject_msg(s + n, 506);
  gym_venue_append(0, s, n);
  CHECK(b % 8 == 7, "heartbeat at stream offset %d, lane 7 wanted", b);
  CHECK(!replay_segment(s, 0, a, 0, NULL, -1, 1, 1), "accept: %s", err);
  i = (int)gym_dups_dropped(0);
  CHECK(gym_next_kept(0, 0, -1) == (uint32_t)c, "next kept %u, %d expected",
        gym_next_kept(0, 0, -1), c);
  CHECK(gym_next_kept(0, 0, 7) == (uint32_t)b, "next kept in lane 7 %u, %d expected",
        gym_next_kept(0, 0, 7), b);
  CHECK(!gym_catch_up(0, (uint32_t)c, (uint32_t)c, 0, err), "catch-up: %s", err);
  CHECK(gym_committed(0) == (uint32_t)c && gym_dups_dropped(0) == (uint32_t)i + 2,
        "committed %u duplicates %u after the catch-up", gym_committed(0),
        gym_dups_dropped(0) - (uint32_t)i);
  CHECK(gym_catch_up(0, (uint32_t)c + 2, (uint32_t)c + 2, 0, err), "a new message passed");
  CHECK(!replay_segment(s, (uint32_t)c, n - c, c % 8, NULL, -1, 0, 1), "new message: %s", err);
  CHECK(gym_in_vseq(0) == 6, "in_vseq %u, 6 expected", gym_in_vseq(0));
}

int main(int argc, char **argv) {
  struct {
    const char *name;
    void (*fn)(void);
  } tests[] = {{"model_timestamps", test_timestamps}, {"model_deframer", test_deframer},
               {"model_stream", test_stream},         {"model_kill", test_kill},
               {"model_orders", test_orders},         {"model_tcp", test_tcp},
               {"model_rx_store", test_rx_store}, {"model_tx", test_tx},
               {"model_reconnect", test_reconnect}, {"model_karn", test_karn},
               {"model_rst", test_rst}, {"model_replay", test_replay},
               {"model_rx_store_timing", test_rx_store_timing},
               {"model_rx_store_run", test_rx_store_run},
               {"model_rx_store_run_middle", test_rx_store_run_middle},
               {"model_rx_store_run_long", test_rx_store_run_long},
               {"model_rx_store_discard", test_rx_store_discard},
               {"model_tx_expiry_ack", test_tx_expiry_ack}};
  int i, total_fail = 0, passed = 0;
  for (i = 0; i < (int)(sizeof(tests) / sizeof(tests[0])); i++) {
    if (argc > 1 && strcmp(argv[1], tests[i].name)) continue;
    failures = 0;
    tests[i].fn();
    printf("%s: %s\n", failures ? "FAIL" : "PASS", tests[i].name);
    if (failures) total_fail++;
    else passed++;
  }
  if (passed + total_fail == 0) {
    printf("FAIL: no test named %s\n", argc > 1 ? argv[1] : "");
    return 1;
  }
  printf("%d passed, %d failed\n", passed, total_fail);
  return total_fail != 0;
}
