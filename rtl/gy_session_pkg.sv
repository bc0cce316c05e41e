// =============================================================================
// gy_session_pkg.sv : Session events, context groups and stage records
// =============================================================================

package gy_session_pkg;

  import gy_pkg::*;

  // ---- Sizes and constants ---------------------------------------------------

  localparam int unsigned GY_SS_US_W = 27;
  localparam int unsigned GY_SS_MS_W = 18;
  localparam int unsigned GY_SS_RTO_W = 26;
  localparam int unsigned GY_SS_SRTT_W = 30;
  localparam int unsigned GY_SS_RTTVAR_W = 29;
  localparam int unsigned GY_SS_RAW_W = 31;
  localparam int unsigned GY_SS_CWND_W = 16;
  localparam int unsigned GY_SS_SMSS_W = 8;
  localparam int unsigned GY_SS_EPOCH_W = 4;
  localparam int unsigned GY_SS_TIMERS = 4;
  localparam int unsigned GY_SS_REQS = 8;

  // Event queue depths per port and the fill that the event rate allows
  localparam int unsigned GY_SS_SEG_DEPTH = 4;
  localparam int unsigned GY_SS_TXC_DEPTH = 4;
  localparam int unsigned GY_SS_FRC_DEPTH = 8;
  localparam int unsigned GY_SS_SEG_COUNT_W = $clog2(GY_SS_SEG_DEPTH) + 1;
  localparam int unsigned GY_SS_TXC_COUNT_W = $clog2(GY_SS_TXC_DEPTH) + 1;
  localparam int unsigned GY_SS_FRC_COUNT_W = $clog2(GY_SS_FRC_DEPTH) + 1;
  localparam int unsigned GY_SS_QUEUE_FILL = 1;
  localparam int unsigned GY_SS_FRC_FILL = 2;

  localparam logic [GY_SS_RTO_W-1:0] GY_SS_RTO_MAX_US = 26'd60_000_000;
  localparam logic [GY_SS_RTO_W-1:0] GY_SS_RTO_FLOOR_US = 26'd1_000;
  localparam logic [GY_SS_CWND_W-1:0] GY_SS_RING_LIMIT = GY_SS_CWND_W'(GY_RING_LIMIT);
  localparam logic [GY_SS_CWND_W-1:0] GY_SS_SSTHRESH_MAX = '1;

  // The largest new-data segment is one order message, so that is the SMSS.
  // With an SMSS below 1095 bytes the initial window is four segments.
  localparam logic [15:0] GY_SS_MSS_DEFAULT = 16'd536;
  localparam logic [GY_SS_SMSS_W-1:0] GY_SS_SMSS_MAX = GY_SS_SMSS_W'(GY_ORDER_MSG_MAX);

  // TIME-WAIT and FIN-WAIT-2 hold times until the first configuration commit
  localparam logic [15:0] GY_SS_TIME_WAIT_MS = 16'd1_000;
  localparam logic [15:0] GY_SS_FIN_WAIT_2_MS = 16'd1_000;

  // Every reconnect wait moves the ISS on by this step
  localparam logic [31:0] GY_SS_ISS_STEP = 32'h0100_0000;

  localparam logic [3:0] GY_SS_WSCALE_MAX = 4'd14;
  localparam logic [3:0] GY_SS_RETRY_DEFAULT = 4'd15;

  typedef logic [GY_SS_US_W-1:0] gy_ss_us_t;
  typedef logic [GY_SS_MS_W-1:0] gy_ss_ms_t;
  typedef logic [GY_SS_RTO_W-1:0] gy_ss_rto_t;
  typedef logic [GY_SS_CWND_W-1:0] gy_ss_cwnd_t;
  typedef logic [GY_SS_SMSS_W-1:0] gy_ss_smss_t;
  typedef logic [GY_SS_EPOCH_W-1:0] gy_ss_epoch_t;
  typedef logic [GY_SS_REQS-1:0] gy_ss_req_t;

  // ---- Enumerations ----------------------------------------------------------

  typedef enum logic [3:0] {
    GY_SS_EV_NONE,
    GY_SS_EV_SEG,
    GY_SS_EV_TXC,
    GY_SS_EV_FRC,
    GY_SS_EV_REC,
    GY_SS_EV_CMD,
    GY_SS_EV_CFG,
    GY_SS_EV_SWD,
    GY_SS_EV_TMR,
    GY_SS_EV_RTX,
    GY_SS_EV_ERR
  } gy_ss_ev_e;

  typedef enum logic [1:0] {
    GY_SS_TMR_RTO,
    GY_SS_TMR_HB,
    GY_SS_TMR_SIL,
    GY_SS_TMR_ST
  } gy_ss_tmr_e;

  typedef enum logic [1:0] {
    GY_SS_TOP_KEEP,
    GY_SS_TOP_ARM,
    GY_SS_TOP_DISARM
  } gy_ss_top_e;

  // State timer use by TCP state
  typedef enum logic [2:0] {
    GY_SS_ST_KEEPALIVE,
    GY_SS_ST_TIME_WAIT,
    GY_SS_ST_FIN_WAIT_2,
    GY_SS_ST_RECONNECT,
    GY_SS_ST_EXTEND
  } gy_ss_st_e;

  // Retransmission timer use
  typedef enum logic [1:0] {
    GY_SS_MODE_OFF,
    GY_SS_MODE_RTO,
    GY_SS_MODE_PERSIST
  } gy_ss_mode_e;

  // What follows a committed logout
  typedef enum logic [1:0] {
    GY_SS_AFTER_NONE,
    GY_SS_AFTER_FIN,
    GY_SS_AFTER_RST
  } gy_ss_after_e;

  // Request bits, lowest index wins
  typedef enum logic [2:0] {
    GY_SS_REQ_RST,
    GY_SS_REQ_SYN,
    GY_SS_REQ_FIN,
    GY_SS_REQ_LOGOUT,
    GY_SS_REQ_LOGIN,
    GY_SS_REQ_HEARTBEAT,
    GY_SS_REQ_ZWP,
    GY_SS_REQ_KEEPALIVE
  } gy_ss_reqbit_e;

  // ---- Events ----------------------------------------------------------------

  typedef struct packed {
    gy_port_t     port;
    gy_seq_t      iss;
    logic [15:0]  hb_ms;
    logic [15:0]  sil_ms;
    logic [15:0]  rto_min_ms;
    logic [3:0]   retry_limit;
    gy_sess_tmr_t tmr;
  } gy_ss_cfg_t;

  typedef struct packed {
    gy_sess_t session;
    gy_txk_e  txk;
    gy_seq_t  end_seq;
    logic     new_data;
    logic     sequenced;
  } gy_ss_txc_t;

  typedef struct packed {
    gy_sess_t   session;
    logic [7:0] seq_count;
    logic       activity;
    logic       frame_err;
  } gy_ss_frc_t;

  typedef struct packed {
    gy_ss_ev_e    kind;
    gy_sess_t     session;
    gy_rx_seg_t   seg;
    gy_ss_txc_t   txc;
    gy_ss_frc_t   frc;
    gy_vrec_e     vrec;
    gy_vseq_t     vseq;
    gy_scmd_e     cmd;
    logic         cmd_again;
    gy_ss_cfg_t   cfg;
    gy_ss_tmr_e   timer;
    gy_ss_epoch_t epoch;
  } gy_ss_ev_t;

  // ---- Context groups --------------------------------------------------------

  // Hot part of the control group, held in flops
  typedef struct packed {
    gy_tcp_state_e tcp_state;
    gy_ven_state_e ven_state;
    gy_port_t      port;
    gy_seq_t       una;
    gy_seq_t       nxt;
    gy_vseq_t      out_vseq;
    gy_vseq_t      in_vseq;
    gy_ss_req_t    req;
  } gy_ss_hot_t;

  // Cold part of the control group, held in the context RAM
  typedef struct packed {
    gy_seq_t                         iss;
    logic [15:0]                     hb_ms;
    logic [15:0]                     sil_ms;
    gy_ss_rto_t                      rto_min_us;
    logic [3:0]                      retry_limit;
    logic [3:0]                      peer_wscale;
    gy_ss_smss_t                     smss;
    logic [15:0]                     wnd;
    gy_seq_t                         wl1;
    gy_seq_t                         wl2;
    logic [1:0]                      dupacks;
    logic                            fast_rec;
    logic                            rto_rec;
    gy_seq_t                         recover;
    logic                            rtt_active;
    gy_seq_t                         rtt_seq;
    gy_ss_us_t                       rtt_start;
    logic                            have_sample;
    logic [3:0]                      retries;
    logic [3:0]                      ka_count;
    gy_ss_after_e                    after;
    gy_ss_epoch_t [GY_SS_TIMERS-1:0] epoch;
    logic [15:0]                     ka_ms;
    logic [15:0]                     fw2_ms;
    logic [15:0]                     tw_ms;
    logic [15:0]                     rc_first_ms;
    logic [15:0]                     rc_max_ms;
    logic [15:0]                     rc_wait_ms;
    logic                            rc_armed;
    logic                            rc_lost;
    logic                            rc_wait;
    logic                            open_held;
    logic                            fin_rtx;
  } gy_ss_cold_t;

  // Control group, read and written in stage 2
  typedef struct packed {
    gy_ss_hot_t  hot;
    gy_ss_cold_t cold;
  } gy_ss_ctl_t;

  // Congestion group, read and written in stage 4
  typedef struct packed {
    gy_ss_cwnd_t               cwnd;
    gy_ss_cwnd_t               ssthresh;
    gy_ss_cwnd_t               bytes_acked;
    logic [GY_SS_RTTVAR_W-1:0] rttvar4;
  } gy_ss_cong_t;

  // Timeout group, read and written in stage 6
  typedef struct packed {
    gy_ss_rto_t rto_us;
    gy_seq_t    rtx_nxt;
  } gy_ss_rto_grp_t;

  typedef logic [GY_SS_SRTT_W-1:0] gy_ss_srtt_t;

  typedef struct packed {
    gy_ss_cold_t    cold;
    gy_ss_srtt_t    srtt8;
    gy_ss_cong_t    cong;
    gy_ss_rto_grp_t rto;
  } gy_ss_ram_t;

  // ---- Stage 2 compares ------------------------------------------------------

  typedef struct packed {
    logic      ack_eq_una;
    logic      ack_eq_nxt;
    logic      ack_new;
    logic      ack_ok;
    logic      ack_past_recover;
    logic      ack_past_timed;
    logic      window_fresh;
    logic      commit_adv;
    logic      outstanding;
    logic      ack_at_fin;
    logic      commit_at_fin;
    logic      fin_alone;
    gy_seq_t   ack_una_diff;
    gy_ss_us_t rtt_value;
    gy_vseq_t  in_vseq_sum;
    gy_vseq_t  out_vseq_inc;
  } gy_ss_cmp_t;

  // ---- Stage 2 decisions -----------------------------------------------------

  typedef struct packed {
    logic sample;
    logic                          first_sample;
    gy_ss_us_t                     rtt;
    logic [15:0]                   acked;
    logic                          cc_reset;
    logic                          cc_synack;
    logic                          cc_loss;
    logic                          cc_fast_enter;
    logic                          cc_fast_inflate;
    logic                          cc_fast_exit;
    logic                          cc_newack;
    logic                          rto_init;
    logic                          rto_backoff;
    logic                          rto_restore;
    logic                          rtx_eval;
    logic                          rtx_from_una;
    logic                          rtx_fast;
    logic                          fin_out;
    gy_ss_top_e [GY_SS_TIMERS-1:0] tmr_op;
    gy_ss_st_e                     st_mode;
    logic                          free;
    logic                          sweep;
    logic                          tcprx_reset;
    logic                          csr_event;
    logic                          cfg_done;
    logic                          cfg_retry;
    logic                          cmd_retry;
    gy_scmd_e                      cmd;
    logic                          err_post;
  } gy_ss_dec_t;

  // Stage 2 actions from the event decode to the apply step
  typedef struct packed {
    gy_tcp_state_e state_step;
    gy_ss_mode_e   mode_old;
    gy_ss_after_e  logout_after;
    logic          go_close;
    logic          send_rst;
    logic          do_logout;
    logic          do_open;
    logic          lost;
    logic          rto_restart;
    logic          rto_explicit;
    logic          st_rearm;
    logic          busy_next;
    logic          wnd_zero_next;
    logic          rc_disarm;
    logic          rc_extend;
    logic          rc_cancel;
  } gy_ss_act_t;

  // ---- Values computed in stages 3 to 6 --------------------------------------

  typedef struct packed {
    gy_ss_cwnd_t               loss_ssthresh;
    gy_ss_cwnd_t               three_smss;
    logic [GY_SS_RTTVAR_W-1:0] abs_delta;
    gy_ss_ms_t                 dl_hb;
    gy_ss_ms_t                 dl_sil;
    gy_ss_ms_t                 dl_st;
    logic [GY_SS_RAW_W-1:0]    rto_raw;
    gy_ss_cwnd_t               win;
    gy_seq_t                   rtx_lim;
    gy_seq_t                   data_end;
    gy_seq_t                   send_limit;
    logic                      arm_ok;
    logic                      rtx_valid;
    gy_seq_t                   rtx_start;
    gy_seq_t                   rtx_stop;
  } gy_ss_calc_t;

  // ---- Pipeline record -------------------------------------------------------

  typedef struct packed {
    gy_sess_t       session;
    logic           adj;
    gy_ss_ev_t      ev;
    gy_ss_ctl_t     ctl;
    gy_ss_srtt_t    srtt8;
    gy_ss_cong_t    cong;
    gy_ss_rto_grp_t rto;
    gy_ss_dec_t     dec;
    gy_ss_calc_t    calc;
  } gy_ss_stage_t;

  // ---- Helpers ---------------------------------------------------------------

  function automatic gy_ss_reqbit_e gy_ss_req_bit(input gy_txk_e kind);
    case (kind)
      GY_TXK_RST:       return GY_SS_REQ_RST;
      GY_TXK_SYN:       return GY_SS_REQ_SYN;
      GY_TXK_FIN:       return GY_SS_REQ_FIN;
      GY_TXK_LOGOUT:    return GY_SS_REQ_LOGOUT;
      GY_TXK_LOGIN:     return GY_SS_REQ_LOGIN;
      GY_TXK_HEARTBEAT: return GY_SS_REQ_HEARTBEAT;
      GY_TXK_ZWP:       return GY_SS_REQ_ZWP;
      default:          return GY_SS_REQ_KEEPALIVE;
    endcase
  endfunction

  function automatic gy_txk_e gy_ss_req_kind(input gy_ss_reqbit_e bit_index);
    case (bit_index)
      GY_SS_REQ_RST:       return GY_TXK_RST;
      GY_SS_REQ_SYN:       return GY_TXK_SYN;
      GY_SS_REQ_FIN:       return GY_TXK_FIN;
      GY_SS_REQ_LOGOUT:    return GY_TXK_LOGOUT;
      GY_SS_REQ_LOGIN:     return GY_TXK_LOGIN;
      GY_SS_REQ_HEARTBEAT: return GY_TXK_HEARTBEAT;
      GY_SS_REQ_ZWP:       return GY_TXK_ZWP;
      default:             return GY_TXK_KEEPALIVE;
    endcase
  endfunction

  // Kinds that a session requests and whose commit clears the request
  function automatic logic gy_ss_is_request(input gy_txk_e kind);
    case (kind)
      GY_TXK_RST, GY_TXK_SYN, GY_TXK_FIN, GY_TXK_LOGOUT, GY_TXK_LOGIN,
      GY_TXK_HEARTBEAT, GY_TXK_ZWP, GY_TXK_KEEPALIVE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Kinds whose commit carries new data into the retransmit ring
  function automatic logic gy_ss_is_new_data(input gy_txk_e kind);
    case (kind)
      GY_TXK_ORDER, GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_HEARTBEAT: return 1'b1;
      default:                                                     return 1'b0;
    endcase
  endfunction

  // Highest-priority pending request
  function automatic gy_txk_e gy_ss_req_pick(input gy_ss_req_t req);
    gy_txk_e kind;
    kind = GY_TXK_KEEPALIVE;
    for (int i = GY_SS_REQS - 1; i >= 0; i--) begin
      if (req[i]) begin
        kind = gy_ss_req_kind(gy_ss_reqbit_e'(i));
      end
    end
    return kind;
  endfunction

  function automatic logic gy_ss_may_send(input gy_tcp_state_e state);
    return (state == GY_TCP_ESTABLISHED) || (state == GY_TCP_CLOSE_WAIT);
  endfunction

  function automatic gy_ss_mode_e gy_ss_rto_mode(input gy_tcp_state_e state, input logic busy,
                                                 input logic wnd_zero);
    if (busy && (state != GY_TCP_CLOSED)) begin
      return GY_SS_MODE_RTO;
    end else if (wnd_zero && gy_ss_may_send(state)) begin
      return GY_SS_MODE_PERSIST;
    end
    return GY_SS_MODE_OFF;
  endfunction

  // Requests that can be granted. Login, logout and heartbeat carry new data
  // and are passed over while they do not fit the send limit, so that a probe
  // or keepalive below them is offered meanwhile.
  function automatic gy_ss_req_t gy_ss_req_ready(input gy_ss_req_t req, input gy_seq_t nxt,
                                                 input gy_seq_t send_limit);
    gy_ss_req_t ready;
    gy_seq_t    room;
    room  = send_limit - nxt;
    ready = req;
    if (room[GY_SEQ_W-1] || (room < GY_SEQ_W'(GY_VLEN_LOGIN))) begin
      ready[GY_SS_REQ_LOGIN] = 1'b0;
    end
    if (room[GY_SEQ_W-1] || (room < GY_SEQ_W'(GY_VLEN_LOGOUT))) begin
      ready[GY_SS_REQ_LOGOUT] = 1'b0;
    end
    if (room[GY_SEQ_W-1] || (room < GY_SEQ_W'(GY_VLEN_HEARTBEAT))) begin
      ready[GY_SS_REQ_HEARTBEAT] = 1'b0;
    end
    return ready;
  endfunction

  // Requests whose condition has lapsed are withdrawn. A keepalive is due
  // only in ESTABLISHED with nothing outstanding and no segment received
  // since its expiry, and a probe only while the window is zero.
  function automatic gy_ss_req_t gy_ss_req_kept(input gy_ss_ctl_t ctl, input logic ka_restart);
    gy_ss_req_t kept;
    kept = ctl.hot.req;
    if ((ctl.hot.tcp_state != GY_TCP_ESTABLISHED) || (ctl.hot.una != ctl.hot.nxt)
        || ka_restart) begin
      kept[GY_SS_REQ_KEEPALIVE] = 1'b0;
    end
    if ((ctl.cold.wnd != '0) || !gy_ss_may_send(ctl.hot.tcp_state)) begin
      kept[GY_SS_REQ_ZWP] = 1'b0;
    end
    return kept;
  endfunction

  function automatic logic gy_ss_arm_ok(input gy_ss_ctl_t ctl);
    return (ctl.hot.tcp_state == GY_TCP_ESTABLISHED) && (ctl.hot.ven_state == GY_VEN_LIVE)
        && !ctl.cold.rto_rec;
  endfunction

endpackage
