// =============================================================================
// tb_dpi.svh : DPI-C imports of the testbench environment
// =============================================================================

// ---- Command and query codes, shared with gy_env.c ------------------------------

typedef enum int {
`include "gy_env_peer_cmd.def"
  PEER_CMD_COUNT
} gy_env_peer_cmd_e;

typedef enum int {
`include "gy_env_peer_query.def"
  PEER_QUERY_COUNT
} gy_env_peer_query_e;

typedef enum int {
`include "gy_env_model_query.def"
  MODEL_QUERY_COUNT
} gy_env_model_query_e;

typedef enum int {
`include "gy_env_seg_flag.def"
  SEG_FLAG_END
} gy_env_seg_flag_e;

// ---- Environment -------------------------------------------------------------
import "DPI-C" function void gy_env_init(input int small_build, input int seed, input string test,
                                         input string outdir);
import "DPI-C" function void gy_env_reset(input longint cycle, input int asserted);
import "DPI-C" function void gy_env_ready(input longint cycle);
import "DPI-C" function void gy_env_no_drain(input int on);
import "DPI-C" function void gy_env_error(input string text);
import "DPI-C" function int gy_env_errors();
import "DPI-C" function int gy_env_finish(input string allow, input int check_streams);

// ---- Per cycle ---------------------------------------------------------------
import "DPI-C" function void gy_env_tick(input longint cycle);
import "DPI-C" function void gy_env_time(input longint cycle, output longint sec, output int ns,
                                         output int frac);
import "DPI-C" function void gy_env_rx(input int port, input longint cycle,
                                       output longint unsigned data, output int ctrl);
import "DPI-C" function void gy_env_tx(input int port, input longint cycle,
                                       input longint unsigned data, input int ctrl);
import "DPI-C" function void gy_env_dec(
  input int port, input longint cycle, input int valid, input longint unsigned data,
  input int keep, input int last, input int session, input int seg_first, input int cut,
  input int msg_start,
  input int msg_end, input int end_type, input int commit, input int kill, input int drained,
  input int frame_err, input longint ts_sec, input int ts_ns, input int ts_frac);

// ---- Host queues -------------------------------------------------------------
import "DPI-C" function int gy_env_host_send(input int port, input int len, input int kind);
import "DPI-C" function void gy_env_host_tx(input int ready, output int valid,
                                            output longint unsigned data, output int keep,
                                            output int last, output int port);
import "DPI-C" function int gy_env_host_pending();
import "DPI-C" function void gy_env_host_expect(input int port, input int len);
import "DPI-C" function void gy_env_host_rx(input int valid, input int ready,
                                            input longint unsigned data, input int keep,
                                            input int last, input int port, input int reason);
import "DPI-C" function int gy_env_host_rx_outstanding();
import "DPI-C" function int gy_env_case_load(input string path);
import "DPI-C" function int gy_env_case_inject(input int idx, input int port);
import "DPI-C" function int gy_env_case_find(input string outcome);

// ---- Configuration -------------------------------------------------------------
import "DPI-C" function void gy_env_session(input int s, input int port, input int vlan,
                                            input int iss, input int venue_iss,
                                            input int throttle_n, input int throttle_w);
import "DPI-C" function int gy_env_cfg(input int s, input int reg_offset);
import "DPI-C" function int gy_env_tpl_word(input int s, input int w);
import "DPI-C" function int gy_env_mtpl_len(input int tpl);
import "DPI-C" function int gy_env_mtpl_word(input int tpl, input int w);
import "DPI-C" function void gy_env_mtpl_commit(input int tpl);
import "DPI-C" function void gy_env_time_offset(input int port, input int tx, input int ns,
                                                input int frac);
import "DPI-C" function void gy_env_set_live(input int s, input int live);
import "DPI-C" function void gy_env_tx_config(input int s, input int shadow_rto);
import "DPI-C" function void gy_env_set_throttle(input int s, input int iss,
                                                 input int throttle_n, input int throttle_w);

// ---- Peer ----------------------------------------------------------------------
import "DPI-C" function void gy_env_peer(input int s, input int what, input longint a,
                                         input longint b, input longint c);
import "DPI-C" function int gy_env_peer_segment(input int s, input int len, input int flags);
import "DPI-C" function void gy_env_peer_sweep(input int s, input int lo, input int hi);
import "DPI-C" function int gy_env_peer_range(input int s, input int off, input int len,
                                              input int flags);
import "DPI-C" function longint gy_env_peer_query(input int s, input int what);
import "DPI-C" function longint gy_env_model_query(input int s, input int what);

// ---- Orders --------------------------------------------------------------------
import "DPI-C" function void gy_env_arm_predict(input longint cycle, input int s, input int tpl,
                                                input longint unsigned clid,
                                                input longint unsigned orig, output int cause,
                                                output int alt);
import "DPI-C" function void gy_env_arm_result(input longint cycle, input int s, input int tpl,
                                               input longint unsigned clid,
                                               input longint unsigned orig, input int cause);
import "DPI-C" function void gy_env_order_start(input int s, input longint start, input int port,
                                                input int lane4, input longint sec,
                                                input int ns, input int frac);
import "DPI-C" function void gy_env_order_status(input int s, input int status,
                                                 input longint unsigned clid, input int vseq,
                                                 input int qty);
import "DPI-C" function longint gy_env_order_frame(input int s, input longint unsigned clid,
                                                   input int tpl, input longint unsigned orig,
                                                   input longint unsigned price, input int qty,
                                                   input int want_killed);
import "DPI-C" function int gy_env_peer_has_order(input int s, input longint unsigned clid);
import "DPI-C" function void gy_env_ord_evt(input int s, input int kind,
                                            input longint unsigned clid, input int leaves,
                                            input int fill_qty, input longint unsigned price);

// ---- Reconnect ---------------------------------------------------------------
import "DPI-C" function void gy_env_recon_commit(input int s, input int closed, input int iss,
                                                 input int first_ms, input int max_ms);
import "DPI-C" function void gy_env_recon_open(input int s);
import "DPI-C" function void gy_env_recon_live(input int s);
import "DPI-C" function void gy_env_recon_disarm(input int s);
import "DPI-C" function int gy_env_recon_loss(input int s);
import "DPI-C" function void gy_env_set_cwnd_floor(input int s, input int bytes);
import "DPI-C" function int gy_env_replay_check(input int s);
