// =============================================================================
// gy_model.h : Transaction-level reference model of the engine
// =============================================================================

#ifndef GY_MODEL_H
#define GY_MODEL_H

#include <stdint.h>

#define GYM_SESSIONS     64
#define GYM_PORTS        2
#define GYM_TEMPLATES    16
#define GYM_MSG_MAX      512
#define GYM_RING_LIMIT   4064
#define GYM_ERR_LEN      512

// ---- Codes of the specification -------------------------------------------------

enum {
  GYM_REFUSE_NONE = 0,
  GYM_REFUSE_SESSION,
  GYM_REFUSE_TEMPLATE,
  GYM_REFUSE_PORT_BUSY,
  GYM_REFUSE_UNDECIDED,
  GYM_REFUSE_SEND_LIMIT,
  GYM_REFUSE_THROTTLE,
  GYM_REFUSE_DUP_ID,
  GYM_REFUSE_UNKNOWN_ORIG,
  GYM_REFUSE_SET_FULL
};

enum {
  GYM_OSTAT_SENT = 0,
  GYM_OSTAT_ABORT_STRATEGY,
  GYM_OSTAT_ABORT_LATE,
  GYM_OSTAT_ABORT_GO,
  GYM_OSTAT_ABORT_SEND_LIMIT,
  GYM_OSTAT_ABORT_SESSION,
  GYM_OSTAT_ABORT_TEMPLATE
};

// Event kinds follow the order-event enumeration of the shared package
enum {
  GYM_OEVT_ACK = 0,
  GYM_OEVT_FILL,
  GYM_OEVT_REJECT,
  GYM_OEVT_CANCEL_ACK,
  GYM_OEVT_REPLACED,
  GYM_OEVT_LOST,
  GYM_OEVT_OVERFILL,
  GYM_OEVT_UNKNOWN_ID
};

enum {
  GYM_MSG_LOGIN        = 0x4C,
  GYM_MSG_LOGOUT       = 0x4F,
  GYM_MSG_HEARTBEAT    = 0x48,
  GYM_MSG_NEW_ORDER    = 0x4E,
  GYM_MSG_CANCEL       = 0x58,
  GYM_MSG_REPLACE      = 0x52,
  GYM_MSG_LOGIN_ACCEPT = 0x41,
  GYM_MSG_LOGIN_REJECT = 0x4A,
  GYM_MSG_ACK          = 0x4B,
  GYM_MSG_FILL         = 0x46,
  GYM_MSG_REJECT       = 0x55,
  GYM_MSG_CANCEL_ACK   = 0x43,
  GYM_MSG_BULLETIN     = 0x42
};

// ---- Timestamps ---------------------------------------------------------------------

typedef struct {
  uint64_t sec;
  uint32_t ns;
  uint32_t frac;
} gym_ts_t;

void gym_ts_add(const gym_ts_t *a, uint32_t ns, uint32_t frac, gym_ts_t *out);
void gym_ts_frame(const gym_ts_t *at_start, int lane4, int port, int tx, gym_ts_t *out);
int  gym_ts_equal(const gym_ts_t *a, const gym_ts_t *b);

// ---- Venue messages -----------------------------------------------------------------

int  gym_msg_total_len(uint8_t type, int inbound);
int  gym_msg_sequenced(uint8_t type);
int  gym_order_msg(int tpl, uint64_t clid, uint64_t orig, uint64_t price, uint32_t qty,
                   uint8_t *out);

// ---- Deframer -----------------------------------------------------------------------

typedef struct {
  int      hdr;
  uint16_t len;
  uint8_t  type;
  uint32_t remaining;
  int      msg_len;
  uint8_t  msg[GYM_MSG_MAX];
  int      err;
  int      dup_left;    // replayed duplicates still to drop
  int      dup;         // the current message is a duplicate
  int      first_kept;  // the current message's first byte was delivered
  int      maybe;       // a session message among duplicates, judged before its type
  int      maybe_drop;  // the deframer dropped that message from the stream
  int      cut_due;     // the next delivered segment carries cut
  int      ses_msgs;    // LOGIN_ACCEPT, LOGIN_REJECT and LOGOUT ended since the clear
} gym_df_t;

#define GYM_DF_START 1
#define GYM_DF_END   2
#define GYM_DF_ERR   4
#define GYM_DF_DROP  8

int gym_df_byte(gym_df_t *d, uint8_t byte, uint8_t *end_type);

// ---- Decoded stream -----------------------------------------------------------------

typedef struct {
  int      session;
  int      seg_first;
  int      cut;
  int      last;
  int      commit;
  int      kill;
  int      drained;
  int      frame_err;
  uint8_t  keep;
  uint8_t  msg_start;
  uint8_t  msg_end;
  uint8_t  end_type[3];
  uint8_t  data[8];
  // Stream offset of the venue byte in each lane, -1 for a lane without
  // one, when lane_map is set. tail_open marks the last transfer of a
  // drained run, whose lanes past the last kept one may lie past the run.
  int      lane_map;
  int      tail_open;
  int64_t  lane_off[8];
  // Lane of stream offset 0 in sequence space, (ISS + 1) mod 8
  int      align;
  // A drained segment placed by its first kept byte in its first transfer
  // starts somewhere in [start_lo, start_hi] when open_start is set.
  int      open_start;
  uint32_t start_lo;
  uint32_t start_hi;
} gym_dec_t;

// ---- Configuration and state ----------------------------------------------------------

void gym_init(int small);
void gym_reset(void);
int  gym_sessions(void);
int  gym_ports(void);
int  gym_orders(void);
void gym_set_template(int tpl, const uint8_t *bytes, int len);
void gym_set_session(int s, int port, int vlan, uint32_t iss, int throttle_n,
                     uint32_t throttle_w);
void gym_set_time_offset(int port, int tx, uint32_t ns, uint32_t frac);
void gym_set_tick_step(uint32_t step);

void gym_conn_open(int s);
void gym_conn_close(int s);
void gym_venue_append(int s, const uint8_t *bytes, int n);
void gym_set_live(int s, int live);

// ---- Decoded-stream check -----------------------------------------------------------

int  gym_dec(int port, const gym_dec_t *t, char *err);
uint32_t gym_committed(int s);
uint32_t gym_venue_len(int s);
uint32_t gym_in_vseq(int s);
uint32_t gym_out_vseq(int s);
int  gym_frame_err_seen(int s);
int  gym_cut_due(int s);
int  gym_dup_left(int s);
uint32_t gym_cuts_seen(int s);
uint32_t gym_dups_dropped(int s);

// Replayed duplicates carry no kept lane, so where a drained segment ends
// among them is not seen at the ports. The decoded position is the least
// the deframer can have passed, and gym_end_max the most.
uint32_t gym_next_kept(int s, int align, int lane);
uint32_t gym_end_max(int s);
int      gym_catch_up(int s, uint32_t least, uint32_t most, int align, char *err);
void     gym_seg_start(int port, uint32_t *lo, uint32_t *hi);

// ---- Orders -------------------------------------------------------------------------

// alt_cause is a second cause the ports may show, or -1. maybe_session
// allows SESSION as well, near a timer expiry or the end of a recovery.
typedef struct {
  int      cause;
  int      alt_cause;
  int      maybe_session;
} gym_arm_pred_t;

void gym_arm_predict(uint64_t cycle, int s, int tpl, uint64_t clid, uint64_t orig,
                     gym_arm_pred_t *pred);
int  gym_arm_result(uint64_t cycle, int s, int tpl, uint64_t clid, uint64_t orig, int cause,
                    char *err);
void gym_order_started(int s);
void gym_order_fcs(int s, uint64_t start, int lane4);
int  gym_order_status(int s, int status, uint64_t clid, uint32_t vseq, uint32_t qty,
                      char *err);
int  gym_port_waiting(int port);
int  gym_undecided(int s);

int  gym_ord_evt(int s, int kind, uint64_t clid, uint32_t leaves, uint32_t fill_qty,
                 uint64_t fill_price, char *err);
int  gym_evt_pending(void);
int  gym_evt_reordered(void);
int  gym_evt_pending_kind(int s, int kind);
void gym_evt_dump(char *out, int len);

// ---- TCP ----------------------------------------------------------------------------

void gym_tcp_open(int s, uint32_t iss);
void gym_tcp_peer_ack(int s, uint32_t ack, uint32_t right_edge);
int  gym_tcp_engine_seg(int s, uint32_t seq, uint32_t len, int syn, int fin, int rst,
                        char *err);
void gym_tcp_state(int s, uint32_t *una, uint32_t *nxt, uint32_t *limit);
void gym_set_cwnd_floor(int s, uint32_t bytes);

// ---- Reconnect ----------------------------------------------------------------------

#define GYM_RECONNECT_ISS_STEP 0x01000000u

void     gym_recon_commit(int s, int closed, uint32_t iss, uint32_t first_ms, uint32_t max_ms);
void     gym_recon_open_cmd(int s);
void     gym_recon_live(int s);
void     gym_recon_disarm(int s);
uint32_t gym_recon_loss(int s);
uint32_t gym_recon_iss(int s);
int      gym_recon_armed(int s);

// ---- Sequenced venue messages delivered since reset ----------------------------------

int      gym_seq_log_count(int s);
const uint8_t *gym_seq_log_msg(int s, int k, int *len);

// ---- Receive acceptance and out-of-order store ---------------------------------------

// Outcome of a venue segment at its verdict. EITHER stands where the
// specification allows more than one outcome and the model keeps both.
enum {
  GYM_RX_NONE = 0,
  GYM_RX_KILLED,
  GYM_RX_DELIVERED,
  GYM_RX_STORED,
  GYM_RX_DROP_DUPLICATE,
  GYM_RX_DROP_WINDOW,
  GYM_RX_DROP_NO_BLOCK,
  GYM_RX_DROP_HELD,
  GYM_RX_DROP_RUNS,
  GYM_RX_DROP_ROOM,
  GYM_RX_EITHER
};

void     gym_rx_init(int small);
void     gym_rx_open(int s, uint32_t base, int wscale);
void     gym_rx_port(int s, int port);
void     gym_rx_reset(int s, uint64_t cycle);
int      gym_rx_begin(int s, uint64_t id, uint64_t start, uint64_t first, uint32_t off,
                      uint32_t len, int delivered, int no_payload, char *err);
void     gym_rx_bytes(uint64_t id, uint64_t cycle, uint32_t lo, uint32_t hi);
int      gym_rx_verdict(uint64_t id, int s, uint64_t verdict, uint32_t off, uint32_t len,
                        int delivered, int mac_fault, int csum_bad);
void     gym_rx_drain_start(int s, uint64_t cycle);
int      gym_rx_drain_end(int s, uint32_t a, uint32_t e, uint64_t d, int killed, char *err);
int      gym_rx_drain_range(int s, uint32_t a_lo, uint32_t a_hi, uint32_t e_lo, uint32_t e_hi,
                            uint64_t d, int killed, char *err);
int      gym_rx_segment(int s, uint32_t off, uint32_t len, int mac_fault, int csum_bad);

void     gym_rx_accept_open(int s, uint32_t base, int wscale);
void     gym_rx_accept_seg(int s, uint32_t off, uint32_t len);
void     gym_rx_accept_drained(int s, uint32_t end);
void     gym_rx_fin(int s, uint32_t end_seq);
uint32_t gym_rx_seq_nxt(int s);
int      gym_rx_is_open(int s);
int      gym_rx_wscale(int s);

uint32_t gym_rx_csum_errors(int s);
uint32_t gym_rx_drops(int s);
uint32_t gym_rx_stored(int s);
uint32_t gym_rx_drain_due(int s);
uint32_t gym_rx_held(int s);
int      gym_rx_runs(int s);
uint32_t gym_rx_window(int s);
int      gym_rx_blocks_used(void);
uint32_t gym_rx_nxt(int s);
void     gym_rx_advance(uint64_t cycle);
int      gym_rx_outcomes(void);
int      gym_rx_outcomes_peak(void);
int      gym_rx_splits(void);
int      gym_rx_overflow(void);

// ---- RST from the venue -------------------------------------------------------------

int      gym_rst_accept(int s, uint32_t seq, int has_ack, uint32_t ack);
uint32_t gym_rst_count(int s, int accepted);

// ---- Send side: RTT, RTO and Reno ---------------------------------------------------------

#define GYM_CYCLES_PER_MS  390625ull
#define GYM_TICK_PERIOD    3125u
#define GYM_TICK_STEP_RESET 8u
#define GYM_SMSS_CAP       230
#define GYM_RTX_SEG_MAX    198
#define GYM_RTX_SEG_TAGGED 194
#define GYM_RTO_MAX_US     60000000ull

enum {
  GYM_TX_CWND = 0,
  GYM_TX_SSTHRESH,
  GYM_TX_SRTT_US,
  GYM_TX_RTTVAR_US,
  GYM_TX_RTO_US,
  GYM_TX_TIMEOUTS,
  GYM_TX_FAST_RTX,
  GYM_TX_SAMPLES,
  GYM_TX_LAST_TIMEOUT_CYCLES,
  GYM_TX_LAST_TIMEOUT_WANT,
  GYM_TX_RETRANSMITS,
  GYM_TX_NEW_SEGS,
  GYM_TX_IN_FLIGHT,
  GYM_TX_SMSS,
  GYM_TX_MAX_IN_FLIGHT,
  GYM_TX_TIMER_DUE,
  GYM_TX_FR_END_CYCLE
};

void gym_tx_config(int s, uint32_t min_rto_ms, int retry_limit);
int  gym_tx_seg(int s, uint64_t start, uint32_t seq, uint32_t len, int syn, int fin, int rst,
                char *err);
void gym_tx_ack(int s, uint64_t cycle, uint32_t ack, uint32_t right, uint32_t pay_len,
                int syn, int fin, int rst, int peer_mss);
int  gym_tx_tick(int s, uint64_t cycle, char *err);
int64_t gym_tx_query(int s, int what);
void gym_tx_reset(void);
int  gym_tx_recent_room(int s, uint64_t cycle, uint32_t end_offset);

#endif
