// =============================================================================
// gy_peer.h : Venue TCP peer and session layer
// =============================================================================

#ifndef GY_PEER_H
#define GY_PEER_H

#include <stdint.h>

#include "gy_net.h"

#define GYP_SESSIONS 64
#define GYP_PORTS    2

// ---- Frames toward the engine ---------------------------------------------------

typedef struct {
  uint8_t  data[GY_FRAME_MAX];
  int      len;
  int      port;
  int      session;      // -1 for frames outside a session
  uint32_t seq;
  uint32_t stream_off;   // venue stream offset of payload byte 0
  int      pay_off;
  int      pay_len;
  int      bad_fcs;
  int      err_char;
  int      bad_tcp_csum;
  int      bad_ip_csum;
  int      has_ack;
  uint32_t ack;
  uint32_t right;        // ACK plus the window this frame advertises
  uint64_t ready;
  uint64_t id;
} gyp_frame_t;

// ---- Configuration --------------------------------------------------------------

typedef struct {
  int      port;
  int      vlan;
  uint16_t tci;
  uint8_t  eng_mac[6];
  uint8_t  ven_mac[6];
  uint32_t eng_ip;
  uint32_t ven_ip;
  uint16_t eng_port;
  uint16_t ven_port;
  uint8_t  ttl;
  uint32_t iss;
  uint16_t mss;
  int      wscale;
  uint32_t rcv_wnd;
  uint64_t user;
  uint16_t eng_mss;      // expected in the engine's SYN
  int      eng_wscale;   // expected in the engine's SYN
} gyp_cfg_t;

enum {
  GYP_CLOSED = 0,
  GYP_SYN_RCVD,
  GYP_ESTABLISHED,
  GYP_CLOSE_WAIT,
  GYP_LAST_ACK,
  GYP_FIN_WAIT
};

typedef struct {
  uint64_t clid;
  uint64_t orig;
  uint8_t  type;
  uint64_t price;
  uint32_t qty;
  uint32_t vseq;
  uint64_t cycle;
  uint8_t  msg[64];
  int      len;
} gyp_order_t;

typedef struct {
  int      configured;
  gyp_cfg_t cfg;
  int      state;
  uint32_t snd_una;
  uint32_t snd_nxt;
  uint32_t snd_max;
  uint32_t rcv_nxt;
  uint32_t eng_iss;
  int      eng_ws;
  uint32_t eng_right;
  int      fin_rcvd;
  int      fin_sent;
  uint32_t fin_seq;
  uint16_t ip_id;
  int      conns;

  uint8_t *out;
  uint32_t out_len;
  uint32_t out_cap;
  uint8_t *in;
  uint32_t in_len;
  uint32_t in_cap;
  uint32_t in_parsed;

  int      logged_in;
  int      login_count;
  uint32_t login_next_in;
  uint32_t v_out_seq;
  uint32_t v_in_expect;
  int64_t  accept_override;
  int32_t  replay_offset;   // R - N of the next LOGIN_ACCEPT
  uint32_t replay_from;     // R of the last LOGIN_ACCEPT
  int      replay_heartbeat; // heartbeat after this many replayed messages, 0 for none
  int      heartbeats_rx;
  uint64_t hb_last;
  uint64_t hb_gap_min;
  uint64_t hb_gap_max;
  int      logouts_rx;
  int      auto_reply;
  uint8_t **log;
  int     *log_len;
  uint32_t log_count;
  uint32_t log_cap;

  gyp_order_t *orders;
  int      order_count;
  int      order_cap;

  uint64_t last_progress;
  int      dupacks;
  uint32_t last_ack;
  uint32_t last_wnd;
  int      seg_auto;
  int      seg_min;
  int      seg_max;
  int     *seg_script;
  int      seg_script_len;
  int      seg_script_pos;
  int      deaf;
  int      next_bad_fcs;
  int      next_bad_tcp;
  int      syn_count;
  int      rst_rx;
  int      ooo_rx;
  int      data_rx_segs;
  int      retransmits;
  int      errors;
  uint32_t eng_wnd_raw;   // window field of the engine's last non-SYN segment
  uint32_t eng_ack_raw;   // Ack field of the engine's last segment other than a SYN or RST
  int      eng_acks_rx;   // engine segments without payload, SYN or FIN
  int      dup_acks_rx;   // of those, ACKs that did not move SND.UNA with data outstanding
  int      no_fast_rtx;
  int      corrupt_next;

  // impairment of the engine's own segments
  int      tx_drop_skip;
  int      tx_drop_count;
  int      tx_ack_drop_count;
  int      tx_drop_new;
  int      tx_impaired;
  int      tx_dropped;
  int      tx_duplicated;
  int      tx_reordered;
  int      dupacks_sent;
  void    *ooo;

  // reconnect, keepalive and close behaviour
  int      refuse_syn;
  int      refusals;
  uint32_t last_syn_seq;
  uint64_t syn_at;
  uint64_t closed_at;
  int      closes;
  int      ignore_keepalive;
  int      keepalives_rx;
  uint64_t ka_last;
  uint64_t ka_gap_min;
  uint64_t ka_gap_max;
  int      hold_fin;
  int      fin_with_ack;
  int      logout_reply_off;
  int      hold_acks;
  uint64_t fin_rx_at;
  uint64_t fin_ack_at;

  // retransmissions from the engine
  int      eng_data_seen;
  uint32_t eng_data_end;
  int      rtx_segs;
  int      rtx_len_first;
  int      rtx_len_max;

  // impairment of the venue's own data segments
  int      rx_lost;
  int      rx_duplicated;
  int      rx_reordered;

  // right edge of the engine's receive window, per connection
  int      adv_seen;
  uint32_t adv_right;
  int      adv_checked;
  int      adv_shrinks;

  // answer to the engine's next data or SYN frame at a fixed distance
  int      answer_gap;       // cycles from that frame's end, 0 when none is armed
  int32_t  answer_ack_off;   // Ack of the answer less RCV.NXT
  int      answers;
  uint64_t answer_from;      // end of the engine frame last answered
  uint64_t answer_at;        // first cycle its answer may start in
  uint32_t answer_seq;
  int      answer_len;       // payload bytes of that answer
  uint64_t answer_id;        // frame id of that answer
} gyp_sess_t;

typedef struct {
  void (*conn_open)(int s);
  void (*venue_append)(int s, const uint8_t *bytes, int n);
  void (*peer_ack)(int s, uint32_t ack, uint32_t right_edge);
  void (*engine_seg)(int s, uint32_t seq, uint32_t len, int syn, int fin, int rst);
  void (*error)(const char *text);
} gyp_hooks_t;

// ---- Control --------------------------------------------------------------------

void gyp_init(uint64_t seed, const gyp_hooks_t *hooks);
void gyp_reset(void);
void gyp_config(int s, const gyp_cfg_t *cfg);
gyp_sess_t *gyp_sess(int s);
void gyp_set_impair(uint32_t loss_pm, uint32_t dup_pm, uint32_t reorder_pm);
void gyp_set_rto(uint64_t cycles);
void gyp_set_delay(uint64_t cycles);
void gyp_set_segmentation(int s, int automatic, int min, int max);
void gyp_set_seg_script(int s, const int *sizes, int n);
void gyp_set_accept_figure(int s, int64_t figure);
void gyp_set_replay_offset(int s, int32_t offset);
void gyp_set_replay_heartbeat(int s, int after);
void gyp_set_auto_reply(int s, int on);
void gyp_set_window(int s, uint32_t bytes);
void gyp_set_deaf(int s, int on);
void gyp_set_fast_rtx(int s, int on);
void gyp_set_reorder_depth(int depth);
void gyp_corrupt_next(int s);
void gyp_set_tx_impair(uint32_t loss_pm, uint32_t dup_pm, uint32_t reorder_pm);
void gyp_drop_tx(int s, int skip, int count);
void gyp_drop_tx_acks(int s, int count);
void gyp_drop_tx_new(int s, int on);
void gyp_set_refuse_syn(int s, int on);
void gyp_set_ignore_keepalive(int s, int on);
void gyp_set_hold_fin(int s, int on);
void gyp_set_fin_with_ack(int s, int on);
void gyp_set_logout_reply(int s, int on);
void gyp_set_hold_acks(int s, int on);

// ---- Traffic --------------------------------------------------------------------

void gyp_rx_frame(int port, const uint8_t *frame, int len, uint64_t cycle);
void gyp_tick(uint64_t cycle);
const gyp_frame_t *gyp_peek(int port, uint64_t cycle);
void gyp_pop(int port);
int  gyp_queued(int port);
void gyp_inject_raw(int port, const uint8_t *frame, int len, int bad_fcs, int err_char);

void gyp_venue_msg(int s, const uint8_t *msg, int len);
void gyp_send_heartbeat(int s);
void gyp_send_ack(int s, uint64_t clid, uint32_t leaves);
void gyp_send_fill(int s, uint64_t clid, uint32_t qty, uint64_t price, uint32_t leaves);
void gyp_send_reject(int s, uint64_t clid, uint8_t reason);
void gyp_send_cancel_ack(int s, uint64_t clid, uint32_t leaves, uint32_t cancelled);
void gyp_send_bulletin(int s, uint8_t fill);
void gyp_send_logout(int s);
void gyp_send_raw_stream(int s, const uint8_t *bytes, int n);

int  gyp_push_segment(int s, int len, int bad_fcs, int bad_tcp, int err_char);
int  gyp_send_range(int s, uint32_t off, int len, int bad_fcs, int bad_tcp);
int  gyp_push_flags(int s, int len, uint8_t flags, int32_t ack_off);
void gyp_send_pure_ack(int s);
void gyp_send_rst(int s);
void gyp_send_rst_at(int s, int32_t seq_off, int with_ack, int32_t ack_off, int close);
void gyp_send_synack_at(int s, int32_t ack_off);
void gyp_answer_next(int s, int gap, int32_t ack_off);
void gyp_send_fin(int s);
void gyp_resend_fin(int s);
int  gyp_unsent(int s);
int  gyp_unacked(int s);
uint32_t gyp_stream_len(int s);

#endif
