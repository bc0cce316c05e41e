// =============================================================================
// gy_net.h : Ethernet, IPv4 and TCP frame build and parse
// =============================================================================

#ifndef GY_NET_H
#define GY_NET_H

#include <stdint.h>

#define GY_FRAME_MAX   2048
#define GY_ETH_MIN     60
#define GY_TCP_FIN     0x01
#define GY_TCP_SYN     0x02
#define GY_TCP_RST     0x04
#define GY_TCP_PSH     0x08
#define GY_TCP_ACK     0x10

// ---- Sequence arithmetic ----------------------------------------------------

static inline int gy_seq_lt(uint32_t a, uint32_t b) { return (int32_t)(a - b) < 0; }
static inline int gy_seq_le(uint32_t a, uint32_t b) { return (int32_t)(a - b) <= 0; }
static inline int gy_seq_gt(uint32_t a, uint32_t b) { return (int32_t)(a - b) > 0; }
static inline int gy_seq_ge(uint32_t a, uint32_t b) { return (int32_t)(a - b) >= 0; }

// ---- Frame description --------------------------------------------------------

typedef struct {
  uint8_t  dst_mac[6];
  uint8_t  src_mac[6];
  int      vlan;
  uint16_t tci;
  uint32_t src_ip;
  uint32_t dst_ip;
  uint8_t  ttl;
  uint8_t  tos;
  uint16_t ip_id;
  uint16_t src_port;
  uint16_t dst_port;
  uint32_t seq;
  uint32_t ack;
  uint8_t  flags;
  uint16_t window;
  int      mss;          // -1 leaves the option out
  int      wscale;       // -1 leaves the option out
  const uint8_t *payload;
  int      pay_len;
  int      bad_ip_csum;
  int      bad_tcp_csum;
} gy_tcp_build_t;

typedef struct {
  int      len;
  uint8_t  dst_mac[6];
  uint8_t  src_mac[6];
  int      vlan;
  uint16_t tci;
  uint16_t ethertype;

  int      is_ipv4;
  int      ip_options;
  int      ip_fragment;
  uint8_t  tos;
  uint8_t  ttl;
  uint8_t  proto;
  uint16_t ip_len;
  uint16_t ip_id;
  uint32_t src_ip;
  uint32_t dst_ip;
  int      ip_csum_ok;

  int      is_tcp;
  uint16_t src_port;
  uint16_t dst_port;
  uint32_t seq;
  uint32_t ack;
  uint8_t  flags;
  uint16_t window;
  int      mss;
  int      wscale;
  int      other_options;
  int      tcp_csum_ok;
  int      pay_off;
  int      pay_len;
  int      pad_ok;
} gy_parsed_t;

uint32_t gy_fcs(const uint8_t *buf, int len);
uint16_t gy_csum_fold(uint32_t sum);
uint32_t gy_csum_add(uint32_t sum, const uint8_t *buf, int len);
int      gy_build_tcp(uint8_t *out, const gy_tcp_build_t *b);
int      gy_parse(const uint8_t *frame, int len, gy_parsed_t *p);
void     gy_put16(uint8_t *p, uint16_t v);
void     gy_put32(uint8_t *p, uint32_t v);
void     gy_put64(uint8_t *p, uint64_t v);
uint16_t gy_get16(const uint8_t *p);
uint32_t gy_get32(const uint8_t *p);
uint64_t gy_get64(const uint8_t *p);

// ---- Seeded generator ---------------------------------------------------------

typedef struct {
  uint64_t state;
} gy_rng_t;

void     gy_rng_seed(gy_rng_t *r, uint64_t seed);
uint32_t gy_rng_next(gy_rng_t *r);
uint32_t gy_rng_range(gy_rng_t *r, uint32_t lo, uint32_t hi);
int      gy_rng_chance(gy_rng_t *r, uint32_t per_mille);

#endif
