// =============================================================================
// gy_pcs.c : XGMII models of the 25GBASE-R PCS per port
// =============================================================================

#include "gy_pcs.h"

#include <stdarg.h>
#include <string.h>

#define CH_IDLE  0x07
#define CH_START 0xFB
#define CH_TERM  0xFD
#define CH_ERROR 0xFE

typedef struct {
  gypcs_rx_policy_t pol;
  gyp_frame_t cur;
  uint8_t  buf[GY_FRAME_MAX + 16];
  int      len;
  int      pos;
  int      active;
  int      idle_bytes;
  int      gap_target;
  int      want_lane4;
  int      err_pos;
} rx_t;

typedef struct {
  gypcs_tx_frame_t f;
  int      active;
  int      pre_pos;
  int      idle_bytes;
  int      seen_term;
  int      min_gap;
  uint64_t gap_sum;
  int      gap_count;
} tx_t;

static struct {
  gy_rng_t       rng;
  rx_t           rx[GYPCS_PORTS];
  tx_t           tx[GYPCS_PORTS];
  gypcs_tx_cb_t  tx_cb;
  gypcs_err_cb_t err_cb;
} c;

static void pcs_error(const char *fmt, ...) {
  char text[256];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof(text), fmt, ap);
  va_end(ap);
  if (c.err_cb) c.err_cb(text);
}

void gypcs_init(uint64_t seed, gypcs_tx_cb_t tx_cb, gypcs_err_cb_t err_cb) {
  int i;
  memset(&c, 0, sizeof(c));
  gy_rng_seed(&c.rng, seed ^ 0x5A5A);
  c.tx_cb = tx_cb;
  c.err_cb = err_cb;
  for (i = 0; i < GYPCS_PORTS; i++) {
    c.rx[i].pol.gap_min = 5;
    c.rx[i].pol.gap_max = 16;
    c.rx[i].pol.lane4_pm = 500;
    c.rx[i].pol.enabled = 1;
    c.rx[i].idle_bytes = 1000;
    c.rx[i].gap_target = -1;
    c.tx[i].min_gap = 1 << 30;
  }
}

// Reset of the engine: a frame in the transmit decoder is dropped and the
// gap count restarts. The receive side keeps running like a real link.
void gypcs_reset(void) {
  int i;
  for (i = 0; i < GYPCS_PORTS; i++) {
    c.tx[i].active = 0;
    c.tx[i].seen_term = 0;
  }
}

void gypcs_rx_policy(int port, const gypcs_rx_policy_t *pol) { c.rx[port].pol = *pol; }

// ---- Receive encoder --------------------------------------------------------------

// Elastic buffers insert and delete idles, so the gap before each frame is
// drawn again between the policy's bounds, with 5 bytes the shortest.
static void load_frame(rx_t *r, const gyp_frame_t *f) {
  uint32_t fcs;
  int i;
  r->cur = *f;
  r->buf[0] = CH_START;
  for (i = 1; i < 7; i++) r->buf[i] = 0x55;
  r->buf[7] = 0xD5;
  memcpy(r->buf + 8, f->data, f->len);
  fcs = gy_fcs(f->data, f->len);
  if (f->bad_fcs) fcs ^= 0x00010000;
  for (i = 0; i < 4; i++) r->buf[8 + f->len + i] = (uint8_t)(fcs >> (8 * i));
  r->len = 8 + f->len + 4;
  r->pos = 0;
  r->err_pos = f->err_char ? 8 + f->len / 2 : -1;
}

void gypcs_rx_beat(int port, uint64_t cycle, gypcs_rx_beat_t *out) {
  rx_t *r = &c.rx[port];
  int lane;

  memset(out, 0, sizeof(*out));
  out->start_lane = -1;
  out->term_lane = -1;
  for (lane = 0; lane < 8; lane++) {
    uint8_t byte = CH_IDLE;
    int ctrl = 1;
    out->lane_idx[lane] = -1;

    if (!r->active && (lane == 0 || lane == 4) && r->pol.enabled) {
      const gyp_frame_t *f = gyp_peek(port, cycle);
      if (f && r->gap_target < 0) {
        r->gap_target = (int)gy_rng_range(&c.rng, (uint32_t)r->pol.gap_min,
                                          (uint32_t)r->pol.gap_max);
        r->want_lane4 = gy_rng_chance(&c.rng, r->pol.lane4_pm);
      }
      if (f && r->idle_bytes >= r->gap_target && (lane == 4 || !r->want_lane4)) {
        load_frame(r, f);
        gyp_pop(port);
        r->active = 1;
        r->gap_target = -1;
        out->start_lane = lane;
        out->start_id = r->cur.id;
      }
    }
    if (r->active) {
      if (r->pos < r->len) {
        byte = r->buf[r->pos];
        ctrl = r->pos == 0;
        if (r->pos == r->err_pos) {
          byte = CH_ERROR;
          ctrl = 1;
        }
        out->lane_id[lane] = r->cur.id;
        out->lane_idx[lane] = r->pos >= 8 ? r->pos - 8 : -1;
        r->pos++;
      } else {
        byte = CH_TERM;
        ctrl = 1;
        r->active = 0;
        r->idle_bytes = 0;
        out->term_lane = lane;
        out->term_id = r->cur.id;
      }
    } else if (out->term_lane != lane) {
      r->idle_bytes++;
    }
    out->data |= (uint64_t)byte << (8 * lane);
    out->ctrl |= (uint8_t)(ctrl << lane);
  }
}

const gyp_frame_t *gypcs_rx_frame(int port) { return &c.rx[port].cur; }
int gypcs_rx_busy(int port) { return c.rx[port].active; }

// ---- Transmit decoder -------------------------------------------------------------

static void tx_finish(int port, tx_t *t, uint64_t cycle, int killed) {
  gypcs_tx_frame_t *f = &t->f;
  uint32_t fcs, got;
  f->killed = killed;
  f->end_cycle = cycle;
  f->fcs_ok = 0;
  if (f->len >= 4) {
    fcs = gy_fcs(f->data, f->len - 4);
    got = f->data[f->len - 4] | (f->data[f->len - 3] << 8) | (f->data[f->len - 2] << 16) |
          ((uint32_t)f->data[f->len - 1] << 24);
    f->fcs_ok = fcs == got;
  }
  t->active = 0;
  t->idle_bytes = 0;
  t->seen_term = 1;
  if (c.tx_cb) c.tx_cb(port, f);
}

void gypcs_tx_beat(int port, uint64_t cycle, uint64_t data, uint8_t ctrl) {
  tx_t *t = &c.tx[port];
  int lane;
  for (lane = 0; lane < 8; lane++) {
    uint8_t byte = (uint8_t)(data >> (8 * lane));
    int is_ctrl = (ctrl >> lane) & 1;
    if (!t->active) {
      if (is_ctrl && byte == CH_IDLE) {
        t->idle_bytes++;
        continue;
      }
      if (is_ctrl && byte == CH_START) {
        if (lane != 0 && lane != 4)
          pcs_error("port %d cycle %llu: start character in lane %d", port,
                    (unsigned long long)cycle, lane);
        memset(&t->f, 0, sizeof(t->f));
        t->active = 1;
        t->pre_pos = 1;
        t->f.start_lane = lane;
        t->f.start_cycle = cycle;
        t->f.preamble_ok = 1;
        t->f.gap = t->seen_term ? t->idle_bytes : -1;
        if (t->seen_term) {
          if (t->idle_bytes < t->min_gap) t->min_gap = t->idle_bytes;
          t->gap_sum += t->idle_bytes;
          t->gap_count++;
        }
        continue;
      }
      pcs_error("port %d cycle %llu lane %d: %s %02x outside a frame", port,
                (unsigned long long)cycle, lane, is_ctrl ? "control" : "data", byte);
      continue;
    }
    if (t->pre_pos < 8) {
      uint8_t want = t->pre_pos == 7 ? 0xD5 : 0x55;
      if (is_ctrl || byte != want) t->f.preamble_ok = 0;
      t->pre_pos++;
      continue;
    }
    if (is_ctrl) {
      if (byte == CH_TERM) tx_finish(port, t, cycle, 0);
      else if (byte == CH_ERROR) tx_finish(port, t, cycle, 1);
      else {
        pcs_error("port %d cycle %llu lane %d: control %02x inside a frame", port,
                  (unsigned long long)cycle, lane, byte);
        tx_finish(port, t, cycle, 1);
      }
      continue;
    }
    if (t->f.len < GY_FRAME_MAX + 8) t->f.data[t->f.len++] = byte;
  }
}

void gypcs_tx_gap_stats(int port, int *min_gap, double *mean_gap, int *count) {
  tx_t *t = &c.tx[port];
  *count = t->gap_count;
  *min_gap = t->gap_count ? t->min_gap : -1;
  *mean_gap = t->gap_count ? (double)t->gap_sum / t->gap_count : 0.0;
}

// ---- Capture ---------------------------------------------------------------------

FILE *gypcs_pcap_open(const char *path) {
  FILE *f = fopen(path, "wb");
  uint32_t hdr[6] = {0xA1B23C4D, 0x00040002, 0, 0, 65535, 1};
  if (!f) return NULL;
  fwrite(hdr, 4, 6, f);
  return f;
}

// Frames are written without the FCS, which is checked separately, with
// nanosecond timestamps of 2.56 ns per cycle.
void gypcs_pcap_write(FILE *f, uint64_t cycle, const uint8_t *frame, int len) {
  uint64_t ns = cycle * 256 / 100;
  uint32_t rec[4];
  if (!f) return;
  rec[0] = (uint32_t)(ns / 1000000000ull);
  rec[1] = (uint32_t)(ns % 1000000000ull);
  rec[2] = (uint32_t)len;
  rec[3] = (uint32_t)len;
  fwrite(rec, 4, 4, f);
  fwrite(frame, 1, len, f);
}
