// =============================================================================
// gy_net.c : Ethernet, IPv4 and TCP frame build and parse
// =============================================================================

#include "gy_net.h"

#include <string.h>
#include <zlib.h>

// ---- Byte order -----------------------------------------------------------------

void gy_put16(uint8_t *p, uint16_t v) {
  p[0] = v >> 8;
  p[1] = v;
}

void gy_put32(uint8_t *p, uint32_t v) {
  gy_put16(p, v >> 16);
  gy_put16(p + 2, v);
}

void gy_put64(uint8_t *p, uint64_t v) {
  gy_put32(p, v >> 32);
  gy_put32(p + 4, (uint32_t)v);
}

uint16_t gy_get16(const uint8_t *p) { return (uint16_t)((p[0] << 8) | p[1]); }
uint32_t gy_get32(const uint8_t *p) { return ((uint32_t)gy_get16(p) << 16) | gy_get16(p + 2); }
uint64_t gy_get64(const uint8_t *p) { return ((uint64_t)gy_get32(p) << 32) | gy_get32(p + 4); }

// ---- Checksums ------------------------------------------------------------------

uint32_t gy_fcs(const uint8_t *buf, int len) {
  return (uint32_t)crc32(0L, buf, (uInt)len);
}

uint32_t gy_csum_add(uint32_t sum, const uint8_t *buf, int len) {
  int i;
  for (i = 0; i + 1 < len; i += 2) sum += gy_get16(buf + i);
  if (len & 1) sum += (uint32_t)buf[len - 1] << 8;
  return sum;
}

uint16_t gy_csum_fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return (uint16_t)~sum;
}

static uint32_t tcp_pseudo(uint32_t src, uint32_t dst, int tcp_len) {
  uint8_t ph[12];
  gy_put32(ph, src);
  gy_put32(ph + 4, dst);
  ph[8] = 0;
  ph[9] = 6;
  gy_put16(ph + 10, (uint16_t)tcp_len);
  return gy_csum_add(0, ph, 12);
}

// ---- Build ----------------------------------------------------------------------

int gy_build_tcp(uint8_t *out, const gy_tcp_build_t *b) {
  int pos = 0;
  int opt_len = 0;
  uint8_t opts[12];
  int ip_off, tcp_off, tcp_len, len;
  uint16_t csum;

  memcpy(out, b->dst_mac, 6);
  memcpy(out + 6, b->src_mac, 6);
  pos = 12;
  if (b->vlan) {
    gy_put16(out + pos, 0x8100);
    gy_put16(out + pos + 2, b->tci);
    pos += 4;
  }
  gy_put16(out + pos, 0x0800);
  pos += 2;

  // options, each padded to a 4-byte boundary
  if (b->mss >= 0) {
    opts[opt_len++] = 2;
    opts[opt_len++] = 4;
    gy_put16(opts + opt_len, (uint16_t)b->mss);
    opt_len += 2;
  }
  if (b->wscale >= 0) {
    opts[opt_len++] = 1;
    opts[opt_len++] = 3;
    opts[opt_len++] = 3;
    opts[opt_len++] = (uint8_t)b->wscale;
  }

  ip_off = pos;
  tcp_off = ip_off + 20;
  tcp_len = 20 + opt_len + b->pay_len;

  out[ip_off + 0] = 0x45;
  out[ip_off + 1] = b->tos;
  gy_put16(out + ip_off + 2, (uint16_t)(20 + tcp_len));
  gy_put16(out + ip_off + 4, b->ip_id);
  gy_put16(out + ip_off + 6, 0x4000);
  out[ip_off + 8] = b->ttl;
  out[ip_off + 9] = 6;
  gy_put16(out + ip_off + 10, 0);
  gy_put32(out + ip_off + 12, b->src_ip);
  gy_put32(out + ip_off + 16, b->dst_ip);
  csum = gy_csum_fold(gy_csum_add(0, out + ip_off, 20));
  if (b->bad_ip_csum) csum ^= 0x0100;
  gy_put16(out + ip_off + 10, csum);

  gy_put16(out + tcp_off + 0, b->src_port);
  gy_put16(out + tcp_off + 2, b->dst_port);
  gy_put32(out + tcp_off + 4, b->seq);
  gy_put32(out + tcp_off + 8, b->ack);
  out[tcp_off + 12] = (uint8_t)(((20 + opt_len) / 4) << 4);
  out[tcp_off + 13] = b->flags;
  gy_put16(out + tcp_off + 14, b->window);
  gy_put16(out + tcp_off + 16, 0);
  gy_put16(out + tcp_off + 18, 0);
  memcpy(out + tcp_off + 20, opts, opt_len);
  if (b->pay_len) memcpy(out + tcp_off + 20 + opt_len, b->payload, b->pay_len);
  csum = gy_csum_fold(gy_csum_add(tcp_pseudo(b->src_ip, b->dst_ip, tcp_len), out + tcp_off, tcp_len));
  if (b->bad_tcp_csum) csum ^= 0x0001;
  gy_put16(out + tcp_off + 16, csum);

  len = tcp_off + tcp_len;
  while (len < GY_ETH_MIN) out[len++] = 0;
  return len;
}

// ---- Parse ----------------------------------------------------------------------

int gy_parse(const uint8_t *f, int len, gy_parsed_t *p) {
  int pos = 12;
  int ihl, tcp_off, tcp_len, doff, i;
  uint16_t frag;

  memset(p, 0, sizeof(*p));
  p->len = len;
  p->mss = -1;
  p->wscale = -1;
  if (len < 14) return -1;
  memcpy(p->dst_mac, f, 6);
  memcpy(p->src_mac, f + 6, 6);
  p->ethertype = gy_get16(f + pos);
  if (p->ethertype == 0x8100) {
    if (len < 18) return -1;
    p->vlan = 1;
    p->tci = gy_get16(f + 14);
    pos = 16;
    p->ethertype = gy_get16(f + pos);
  }
  pos += 2;
  if (p->ethertype != 0x0800) return 0;
  if (len < pos + 20) return -1;

  p->is_ipv4 = (f[pos] >> 4) == 4;
  if (!p->is_ipv4) return 0;
  ihl = (f[pos] & 0xF) * 4;
  p->ip_options = ihl != 20;
  p->tos = f[pos + 1];
  p->ip_len = gy_get16(f + pos + 2);
  p->ip_id = gy_get16(f + pos + 4);
  frag = gy_get16(f + pos + 6);
  p->ip_fragment = (frag & 0x3FFF) != 0;
  p->ttl = f[pos + 8];
  p->proto = f[pos + 9];
  p->src_ip = gy_get32(f + pos + 12);
  p->dst_ip = gy_get32(f + pos + 16);
  if (len < pos + ihl || ihl < 20) return -1;
  p->ip_csum_ok = gy_csum_fold(gy_csum_add(0, f + pos, ihl)) == 0;
  if (p->proto != 6 || p->ip_fragment) return 0;
  if (p->ip_len < ihl + 20 || pos + p->ip_len > len) return -1;

  tcp_off = pos + ihl;
  tcp_len = p->ip_len - ihl;
  p->is_tcp = 1;
  p->src_port = gy_get16(f + tcp_off);
  p->dst_port = gy_get16(f + tcp_off + 2);
  p->seq = gy_get32(f + tcp_off + 4);
  p->ack = gy_get32(f + tcp_off + 8);
  doff = (f[tcp_off + 12] >> 4) * 4;
  p->flags = f[tcp_off + 13];
  p->window = gy_get16(f + tcp_off + 14);
  if (doff < 20 || doff > tcp_len) return -1;
  for (i = tcp_off + 20; i < tcp_off + doff;) {
    uint8_t kind = f[i];
    if (kind == 0) break;
    if (kind == 1) {
      i++;
      continue;
    }
    if (i + 1 >= tcp_off + doff || f[i + 1] < 2) return -1;
    if (kind == 2 && f[i + 1] == 4) p->mss = gy_get16(f + i + 2);
    else if (kind == 3 && f[i + 1] == 3) p->wscale = f[i + 2];
    else p->other_options = 1;
    i += f[i + 1];
  }
  p->tcp_csum_ok =
      gy_csum_fold(gy_csum_add(tcp_pseudo(p->src_ip, p->dst_ip, tcp_len), f + tcp_off, tcp_len)) == 0;
  p->pay_off = tcp_off + doff;
  p->pay_len = tcp_len - doff;
  p->pad_ok = 1;
  for (i = pos + p->ip_len; i < len; i++)
    if (f[i] != 0) p->pad_ok = 0;
  return 1;
}

// ---- Generator ------------------------------------------------------------------

void gy_rng_seed(gy_rng_t *r, uint64_t seed) {
  r->state = seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull;
  if (r->state == 0) r->state = 1;
}

uint32_t gy_rng_next(gy_rng_t *r) {
  uint64_t x = r->state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  r->state = x;
  return (uint32_t)((x * 0x2545F4914F6CDD1Dull) >> 32);
}

uint32_t gy_rng_range(gy_rng_t *r, uint32_t lo, uint32_t hi) {
  if (hi <= lo) return lo;
  return lo + gy_rng_next(r) % (hi - lo + 1);
}

int gy_rng_chance(gy_rng_t *r, uint32_t per_mille) {
  return (gy_rng_next(r) % 1000) < per_mille;
}
