// =============================================================================
// gy_pkg.sv : Build parameters, widths and unit interfaces
// =============================================================================

package gy_pkg;

  // ---- Build sizes -----------------------------------------------------------

  localparam int unsigned GY_MAX_PORTS        = 2;
  localparam int unsigned GY_MAX_SESSIONS     = 64;

  localparam int unsigned GY_LARGE_PORTS      = 2;
  localparam int unsigned GY_LARGE_SESSIONS   = 64;
  localparam int unsigned GY_LARGE_ORDERS     = 4096;
  localparam int unsigned GY_LARGE_OOO_BYTES  = 16384;

  localparam int unsigned GY_SMALL_PORTS      = 1;
  localparam int unsigned GY_SMALL_SESSIONS   = 8;
  localparam int unsigned GY_SMALL_ORDERS     = 512;
  localparam int unsigned GY_SMALL_OOO_BYTES  = 4096;

  localparam int unsigned GY_RING_BYTES       = 4096;
  localparam int unsigned GY_RING_WORD_BYTES  = 32;
  // The ring term of the send limit is one RAM word short of the ring, so the
  // merged tail word of an append never shares a word with SND.UNA.
  localparam int unsigned GY_RING_LIMIT       = GY_RING_BYTES - GY_RING_WORD_BYTES;

  // Out-of-order store. A block holds one 256-byte sequence window of one
  // session, and a drain waits this many cycles after a verdict on its port.
  localparam int unsigned GY_OOO_BLOCK_BYTES  = 256;
  localparam int unsigned GY_OOO_WORD_BYTES   = 32;
  localparam int unsigned GY_OOO_RUNS         = 4;
  localparam int unsigned GY_OOO_RUN_MAX      = 1460;
  localparam int unsigned GY_OOO_QUIET        = 3;

  localparam int unsigned GY_NONORDER_MAX     = 256;
  localparam int unsigned GY_ORDER_MSG_MAX    = 230;
  localparam int unsigned GY_RTX_PAY_UNTAGGED = 198;
  localparam int unsigned GY_RTX_PAY_TAGGED   = 194;
  localparam int unsigned GY_MSG_MAX          = 512;
  localparam int unsigned GY_THROTTLE_N_MAX   = 16;
  localparam int unsigned GY_MSG_TEMPLATES    = 16;

  // ---- Widths ----------------------------------------------------------------

  localparam int unsigned GY_SESS_W   = 6;
  localparam int unsigned GY_PORT_W   = 1;
  localparam int unsigned GY_SEQ_W    = 32;
  localparam int unsigned GY_WSCALE_W = 4;
  localparam int unsigned GY_LEN_W    = 11;
  localparam int unsigned GY_TPL_W    = 4;
  localparam int unsigned GY_CLID_W   = 64;
  localparam int unsigned GY_PRICE_W  = 64;
  localparam int unsigned GY_QTY_W    = 32;
  localparam int unsigned GY_VSEQ_W   = 32;
  localparam int unsigned GY_SEC_W    = 48;
  localparam int unsigned GY_NS_W     = 30;
  localparam int unsigned GY_FRAC_W   = 16;
  localparam int unsigned GY_CYC_W    = 48;
  localparam int unsigned GY_CNT_W    = 32;

  typedef logic [GY_SESS_W-1:0]  gy_sess_t;
  typedef logic [GY_PORT_W-1:0]  gy_port_t;
  typedef logic [GY_SEQ_W-1:0]   gy_seq_t;
  typedef logic [GY_CLID_W-1:0]  gy_clid_t;
  typedef logic [GY_PRICE_W-1:0] gy_price_t;
  typedef logic [GY_QTY_W-1:0]   gy_qty_t;
  typedef logic [GY_VSEQ_W-1:0]  gy_vseq_t;
  typedef logic [GY_CYC_W-1:0]   gy_cyc_t;
  typedef logic [GY_LEN_W-1:0]   gy_len_t;

  // ---- XGMII -----------------------------------------------------------------

  localparam logic [7:0] GY_XGMII_IDLE  = 8'h07;
  localparam logic [7:0] GY_XGMII_START = 8'hFB;
  localparam logic [7:0] GY_XGMII_TERM  = 8'hFD;
  localparam logic [7:0] GY_XGMII_ERROR = 8'hFE;
  localparam logic [7:0] GY_PREAMBLE    = 8'h55;
  localparam logic [7:0] GY_SFD         = 8'hD5;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  ctrl;
  } gy_xgmii_t;

  // ---- Time ------------------------------------------------------------------

  typedef struct packed {
    logic [GY_SEC_W-1:0]  sec;
    logic [GY_NS_W-1:0]   ns;
    logic [GY_FRAC_W-1:0] frac;
  } gy_ts_t;

  // Lane 4 start: 1.28 ns, fraction rounded to the nearest 2^-16 ns
  localparam logic [GY_NS_W-1:0]   GY_LANE4_NS   = 30'd1;
  localparam logic [GY_FRAC_W-1:0] GY_LANE4_FRAC = 16'd18350;
  localparam logic [GY_NS_W-1:0]   GY_NS_PER_SEC = 30'd1_000_000_000;

  // Microsecond accumulator: TIME_TICK_STEP per cycle, one tick per 3125
  localparam int unsigned GY_TICK_STEP_W = 12;
  localparam int unsigned GY_TICK_PERIOD = 3125;

  typedef logic [GY_TICK_STEP_W-1:0] gy_tick_step_t;

  localparam gy_tick_step_t GY_TICK_STEP_RESET = 12'd8;

  // ---- Venue protocol --------------------------------------------------------

  typedef enum logic [7:0] {
    GY_VMSG_LOGIN        = 8'h4C,
    GY_VMSG_LOGOUT       = 8'h4F,
    GY_VMSG_HEARTBEAT    = 8'h48,
    GY_VMSG_NEW_ORDER    = 8'h4E,
    GY_VMSG_CANCEL       = 8'h58,
    GY_VMSG_REPLACE      = 8'h52,
    GY_VMSG_LOGIN_ACCEPT = 8'h41,
    GY_VMSG_LOGIN_REJECT = 8'h4A,
    GY_VMSG_ACK          = 8'h4B,
    GY_VMSG_FILL         = 8'h46,
    GY_VMSG_REJECT       = 8'h55,
    GY_VMSG_CANCEL_ACK   = 8'h43,
    GY_VMSG_BULLETIN     = 8'h42
  } gy_vmsg_e;

  // Total lengths in bytes, length prefix included
  localparam int unsigned GY_VLEN_LOGIN        = 15;
  localparam int unsigned GY_VLEN_LOGOUT       = 3;
  localparam int unsigned GY_VLEN_HEARTBEAT    = 3;
  localparam int unsigned GY_VLEN_NEW_ORDER    = 41;
  localparam int unsigned GY_VLEN_CANCEL       = 19;
  localparam int unsigned GY_VLEN_REPLACE      = 31;
  localparam int unsigned GY_VLEN_LOGIN_ACCEPT = 11;
  localparam int unsigned GY_VLEN_LOGIN_REJECT = 4;
  localparam int unsigned GY_VLEN_ACK          = 16;
  localparam int unsigned GY_VLEN_FILL         = 35;
  localparam int unsigned GY_VLEN_REJECT       = 12;
  localparam int unsigned GY_VLEN_CANCEL_ACK   = 19;
  localparam int unsigned GY_VLEN_BULLETIN     = 512;

  // ---- TCP session state -----------------------------------------------------

  typedef enum logic [3:0] {
    GY_TCP_CLOSED,
    GY_TCP_SYN_SENT,
    GY_TCP_ESTABLISHED,
    GY_TCP_FIN_WAIT_1,
    GY_TCP_FIN_WAIT_2,
    GY_TCP_CLOSING,
    GY_TCP_TIME_WAIT,
    GY_TCP_CLOSE_WAIT,
    GY_TCP_LAST_ACK
  } gy_tcp_state_e;

  typedef enum logic [2:0] {
    GY_VEN_IDLE,
    GY_VEN_LOGIN_SENT,
    GY_VEN_SWEEP,
    GY_VEN_LIVE,
    GY_VEN_LOGOUT_SENT
  } gy_ven_state_e;

  // Hot fields held in flops by gy_session, read by gy_txsched and gy_txspec
  typedef struct packed {
    gy_tcp_state_e tcp_state;
    gy_ven_state_e ven_state;
    gy_port_t      port;
    logic          arm_ok;
    gy_seq_t       snd_una;
    gy_seq_t       snd_nxt;
    gy_seq_t       send_limit;
    gy_vseq_t      out_vseq;
    gy_vseq_t      in_vseq;
  } gy_sess_hot_t;

  // ---- Order request port ----------------------------------------------------

  typedef enum logic [1:0] {
    GY_OKIND_NEW,
    GY_OKIND_CANCEL,
    GY_OKIND_REPLACE
  } gy_okind_e;

  typedef struct packed {
    gy_sess_t                session;
    logic [GY_TPL_W-1:0]     tpl;
    gy_clid_t                clid;
    gy_clid_t                orig_clid;
  } gy_arm_t;

  typedef struct packed {
    gy_sess_t  session;
    gy_price_t price;
    gy_qty_t   qty;
  } gy_late_t;

  typedef struct packed {
    gy_sess_t session;
    logic     abort;
  } gy_go_t;

  typedef enum logic [3:0] {
    GY_REFUSE_NONE,
    GY_REFUSE_SESSION,
    GY_REFUSE_TEMPLATE,
    GY_REFUSE_PORT_BUSY,
    GY_REFUSE_UNDECIDED,
    GY_REFUSE_SEND_LIMIT,
    GY_REFUSE_THROTTLE,
    GY_REFUSE_DUP_ID,
    GY_REFUSE_UNKNOWN_ORIG,
    GY_REFUSE_SET_FULL
  } gy_refuse_e;

  typedef struct packed {
    gy_sess_t   session;
    gy_refuse_e cause;
  } gy_refuse_t;

  typedef struct packed {
    gy_sess_t session;
    gy_port_t port;
    logic     lane4;
    logic     vlan;
    gy_ts_t   ts;
  } gy_ord_start_t;

  typedef enum logic [2:0] {
    GY_OSTAT_SENT,
    GY_OSTAT_ABORT_STRATEGY,
    GY_OSTAT_ABORT_LATE,
    GY_OSTAT_ABORT_GO,
    GY_OSTAT_ABORT_SEND_LIMIT,
    GY_OSTAT_ABORT_SESSION,
    GY_OSTAT_ABORT_TEMPLATE
  } gy_ostat_e;

  typedef struct packed {
    gy_sess_t  session;
    gy_ostat_e status;
    gy_clid_t  clid;
    gy_vseq_t  vseq;
    gy_ts_t    ts;
  } gy_ord_status_t;

  // ---- Order events ----------------------------------------------------------

  typedef enum logic [2:0] {
    GY_OEVT_ACK,
    GY_OEVT_FILL,
    GY_OEVT_REJECT,
    GY_OEVT_CANCEL_ACK,
    GY_OEVT_REPLACED,
    GY_OEVT_LOST,
    GY_OEVT_OVERFILL,
    GY_OEVT_UNKNOWN_ID
  } gy_oevt_e;

  typedef struct packed {
    gy_sess_t  session;
    gy_oevt_e  kind;
    gy_clid_t  clid;
    gy_qty_t   leaves;
    gy_qty_t   fill_qty;
    gy_price_t fill_price;
  } gy_ord_evt_t;

  // ---- Receive path ----------------------------------------------------------

  // gy_mac to gy_rxparse, one beat per cycle, lanes never shifted
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic        lane4;
    logic [7:0]  keep;
    logic [63:0] data;
  } gy_rx_beat_t;

  typedef enum logic [2:0] {
    GY_RXDROP_NONE,
    GY_RXDROP_RUNT,
    GY_RXDROP_OVERSIZE,
    GY_RXDROP_FCS,
    GY_RXDROP_ERROR
  } gy_rxdrop_e;

  // gy_mac frame status, one cycle after the eof beat
  typedef struct packed {
    logic       valid;
    logic       good;
    gy_rxdrop_e drop;
  } gy_rx_end_t;

  typedef enum logic [2:0] {
    GY_HOST_NONE,
    GY_HOST_ARP,
    GY_HOST_ICMP,
    GY_HOST_FRAGMENT,
    GY_HOST_IP_OPTIONS,
    GY_HOST_NON_TCP,
    GY_HOST_UNMATCHED,
    GY_HOST_OTHER
  } gy_host_e;

  // gy_rxparse header summary. The pulse comes at least one cycle before the
  // first payload beat of the frame leaves gy_rxparse. The window is valid
  // from the cycle after the pulse, and the MSS and window-scale options from
  // the frame's verdict. Every field is held until the next pulse.
  typedef struct packed {
    logic        valid;
    logic        hit;
    gy_sess_t    session;
    logic        vlan;
    logic        syn;
    logic        ack;
    logic        fin;
    logic        rst;
    gy_seq_t     seq;
    gy_seq_t     ack_num;
    logic [15:0] window;
    gy_len_t     pay_len;
    logic        mss_valid;
    logic [15:0] mss;
    logic        wscale_valid;
    logic [GY_WSCALE_W-1:0] wscale;
    gy_host_e    host;
  } gy_rx_hdr_t;

  // gy_rxparse to gy_tcprx, payload lanes marked in place
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic        pay_first;
    logic        pay_last;
    logic [7:0]  pay_keep;
    logic [63:0] data;
  } gy_rxp_beat_t;

  // gy_rxparse frame verdict, at most 3 cycles after the terminate cycle
  typedef struct packed {
    logic       valid;
    logic       good;
    logic       hit;
    gy_sess_t   session;
    gy_rxdrop_e drop;
    logic       ip_csum_bad;
    logic       tcp_csum_bad;
    gy_host_e   host;
  } gy_rx_verdict_t;

  // gy_frame commit FIFO room, free entries after every record already
  // written, registered. gy_tcprx accepts a segment only when the most
  // records its payload can make fit both counts.
  localparam int unsigned GY_FRAME_APP_RECS  = 256;
  localparam int unsigned GY_FRAME_SES_RECS  = 8;
  localparam int unsigned GY_ROOM_APP_W      = $clog2(GY_FRAME_APP_RECS + 1);

  typedef struct packed {
    logic [GY_ROOM_APP_W-1:0] app;
    logic [3:0] ses;
  } gy_room_t;

  // gy_tcprx to gy_frame, accepted in-order payload lanes only. A drained
  // segment is committed with its last beat and has no verdict.
  typedef struct packed {
    logic        valid;
    gy_sess_t    session;
    logic        first;
    logic        last;
    logic        drained;
    logic [7:0]  keep;
    logic [63:0] data;
  } gy_acc_beat_t;

  // gy_tcprx segment descriptor to gy_session, one per committed frame. fin
  // is set for a FIN taken in order, with RCV.NXT advanced over it, and in
  // TIME-WAIT for a FIN sent again at RCV.NXT - 1.
  typedef struct packed {
    logic        valid;
    gy_port_t    port;
    gy_sess_t    session;
    logic        syn;
    logic        ack;
    logic        fin;
    logic        rst;
    gy_seq_t     seq;
    gy_seq_t     ack_num;
    logic [15:0] window;
    gy_len_t     pay_len;
    gy_len_t     acc_len;
    logic        in_window;
    logic        mss_valid;
    logic [15:0] mss;
    logic        wscale_valid;
    logic [GY_WSCALE_W-1:0] wscale;
  } gy_rx_seg_t;

  // gy_tcprx receive state read port, data one cycle after the request
  typedef struct packed {
    gy_seq_t     rcv_nxt;
    logic [15:0] window;
  } gy_rcv_rsp_t;

  // ---- Decoded-message stream --------------------------------------------------

  typedef struct packed {
    gy_sess_t       session;
    logic           seg_first;
    logic           cut;
    logic [7:0]     msg_start;
    logic [7:0]     msg_end;
    logic [2:0][7:0] end_type;
    logic           commit;
    logic           kill;
    logic           drained;
    logic           frame_err;
    gy_ts_t         ts;
  } gy_dec_user_t;

  // ---- Venue records -----------------------------------------------------------

  typedef enum logic [2:0] {
    GY_VREC_LOGIN_ACCEPT,
    GY_VREC_LOGIN_REJECT,
    GY_VREC_LOGOUT,
    GY_VREC_ACK,
    GY_VREC_FILL,
    GY_VREC_REJECT,
    GY_VREC_CANCEL_ACK
  } gy_vrec_e;

  typedef struct packed {
    gy_sess_t  session;
    gy_vrec_e  kind;
    gy_clid_t  clid;
    gy_qty_t   leaves;
    gy_qty_t   fill_qty;
    gy_price_t fill_price;
    gy_vseq_t  vseq;
    logic [7:0] reason;
  } gy_vrec_t;

  // gy_frame commit summary to gy_session
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    logic     activity;
    logic [7:0] seq_count;
    logic     frame_err;
  } gy_frame_commit_t;

  // ---- Transmit path -----------------------------------------------------------

  typedef enum logic [3:0] {
    GY_TXK_ORDER,
    GY_TXK_RTX,
    GY_TXK_ACK,
    GY_TXK_SYN,
    GY_TXK_FIN,
    GY_TXK_RST,
    GY_TXK_LOGIN,
    GY_TXK_LOGOUT,
    GY_TXK_HEARTBEAT,
    GY_TXK_KEEPALIVE,
    GY_TXK_ZWP,
    GY_TXK_HOST
  } gy_txk_e;

  // gy_txsched to gy_txspec, grant of one frame; start character follows
  // on the wire in the next cycle
  typedef struct packed {
    logic                valid;
    gy_txk_e             kind;
    gy_sess_t            session;
    logic [GY_TPL_W-1:0] tpl;
    gy_clid_t            clid;
    gy_clid_t            orig_clid;
    logic                tpl_written;
  } gy_tx_grant_t;

  // gy_txspec to gy_mac, frame bytes from the destination address, lane 0 aligned
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic [3:0]  bytes;
    logic        kill;
    logic [63:0] data;
  } gy_tx_beat_t;

  // gy_txspec commit or abort broadcast, one cycle
  typedef struct packed {
    logic      valid;
    logic      commit;
    gy_port_t  port;
    gy_sess_t  session;
    gy_txk_e   kind;
    gy_seq_t   seq;
    gy_len_t   len;
    logic      syn;
    logic      fin;
    gy_seq_t   ack_num;
    logic      sequenced;
    gy_vseq_t  vseq;
    gy_clid_t  clid;
    gy_ostat_e status;
    gy_ts_t    ts;
  } gy_tx_commit_t;

  // gy_txspec to gy_rtx, payload of a committed new-data frame, 8 bytes per
  // cycle from payload offset 0, in the cycles right after the commit
  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    gy_sess_t    session;
    gy_seq_t     seq;
    logic [3:0]  bytes;
    logic [63:0] data;
  } gy_rtx_append_t;

  // gy_rtx staged retransmission, request to gy_txsched
  typedef struct packed {
    logic        valid;
    gy_sess_t    session;
    gy_seq_t     seq;
    gy_len_t     len;
    logic [15:0] pay_sum;
  } gy_rtx_stage_t;

  // gy_session command to gy_rtx: retransmit [start, stop)
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_seq_t  start;
    gy_seq_t  stop;
  } gy_rtx_cmd_t;

  // gy_session to gy_rtx, ring head after a cumulative ACK
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_seq_t  snd_una;
  } gy_rtx_free_t;

  // ---- Order table ---------------------------------------------------------------

  // gy_txsched arm lookup, answered at a fixed latency of one cycle
  typedef struct packed {
    logic      valid;
    gy_okind_e kind;
    gy_sess_t  session;
    gy_clid_t  clid;
    gy_clid_t  orig_clid;
  } gy_ot_arm_req_t;

  typedef struct packed {
    logic       valid;
    gy_refuse_e cause;
  } gy_ot_arm_rsp_t;

  // gy_session to gy_ordtab, lost-order sweep after login accept
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_vseq_t vseq;
  } gy_ot_sweep_t;

  // ---- Configuration ---------------------------------------------------------------

  typedef enum logic [1:0] {
    GY_SCMD_NONE,
    GY_SCMD_OPEN,
    GY_SCMD_CLOSE,
    GY_SCMD_RESET
  } gy_scmd_e;

  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_scmd_e cmd;
  } gy_sess_cmd_t;

  // Per-session configuration applied by a shadow commit
  typedef struct packed {
    gy_port_t              port;
    gy_seq_t               iss;
    logic [15:0]           mss;
    logic [GY_WSCALE_W-1:0] rcv_wscale;
    logic [15:0]           hb_interval_ms;
    logic [15:0]           silence_ms;
    logic [4:0]            throttle_n;
    logic [31:0]           throttle_w;
    logic [15:0]           rto_min_ms;
    logic [3:0]            retry_limit;
  } gy_sess_cfg_t;

  typedef struct packed {
    logic         valid;
    gy_sess_t     session;
    gy_sess_cfg_t cfg;
  } gy_sess_cfg_wr_t;

  // Session timers and reconnect waits, sent with every configuration commit
  typedef struct packed {
    logic [15:0] keepalive_ms;
    logic [15:0] fin_wait_2_ms;
    logic [15:0] time_wait_ms;
    logic [15:0] reconnect_first_ms;
    logic [15:0] reconnect_max_ms;
  } gy_sess_tmr_t;

  // Header template word write, copied into every port's template RAM
  typedef struct packed {
    logic        valid;
    gy_sess_t    session;
    logic [3:0]  word;
    logic [31:0] data;
  } gy_tpl_wr_t;

  // Message template byte-lane write
  typedef struct packed {
    logic                valid;
    logic [GY_TPL_W-1:0] tpl;
    logic [5:0]          word;
    logic [31:0]         data;
  } gy_mtpl_wr_t;

  // 4-tuple CAM entry write
  typedef struct packed {
    logic        valid;
    gy_sess_t    session;
    logic        enable;
    gy_port_t    port;
    logic [31:0] remote_ip;
    logic [31:0] local_ip;
    logic [15:0] remote_port;
    logic [15:0] local_port;
  } gy_cam_wr_t;

  // Per-session counter increment
  typedef enum logic [1:0] {
    GY_CNT_RETRANSMIT,
    GY_CNT_ABORT,
    GY_CNT_DROP,
    GY_CNT_CSUM_ERR
  } gy_cnt_e;

  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    gy_cnt_e  counter;
  } gy_cnt_evt_t;

  // ---- Host queues -------------------------------------------------------------------

  typedef struct packed {
    gy_port_t port;
    gy_host_e reason;
    gy_ts_t   ts;
  } gy_host_rx_user_t;

  // ---- RAM tiling ----------------------------------------------------------------
  // gy_ram_1p and gy_ram_1r1w keep arrays up to GY_RAM_FLOP_BITS in flops and
  // tile larger ones from the macro kind of least footprint. A macro is costed
  // by its LEF outline in nm plus the placement halo on every side.

  localparam longint GY_RAM_FLOP_BITS = 4096;
  localparam longint GY_RAM_MAX_TILES = 128;
  localparam longint GY_RAM_MIN_FILL  = 50;
  localparam longint GY_RAM_HALO_NM   = 4000;
  localparam int     GY_RAM_KINDS     = 9;

  typedef struct packed {
    longint depth;
    longint width;
    longint x_nm;
    longint y_nm;
  } gy_ram_macro_t;

  typedef gy_ram_macro_t gy_ram_macros_t[GY_RAM_KINDS];

  function automatic longint gy_ram_tiles(input longint tile_depth, input longint tile_width,
                                          input longint depth, input longint width);
    return ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
  endfunction

  // A tiling that needs too many macros or leaves over half of their bits
  // unused is refused, so that the array is reshaped instead. Of the rest the
  // least total footprint wins, then the fewest macros.
  function automatic int gy_ram_pick(input gy_ram_macros_t macros, input int kinds,
                                     input longint depth, input longint width);
    int     best;
    longint best_cost;
    longint best_tiles;
    longint tiles;
    longint cost;
    bit     fits;
    best       = -1;
    best_cost  = 0;
    best_tiles = 0;
    for (int kind = 0; kind < kinds; kind++) begin
      tiles = gy_ram_tiles(macros[kind].depth, macros[kind].width, depth, width);
      cost  = tiles * (macros[kind].x_nm + GY_RAM_HALO_NM) * (macros[kind].y_nm + GY_RAM_HALO_NM);
      fits  = (tiles <= GY_RAM_MAX_TILES)
          && (depth * width * 100 >= tiles * macros[kind].depth * macros[kind].width * GY_RAM_MIN_FILL);
      if (fits && ((best < 0) || (cost < best_cost) || ((cost == best_cost) && (tiles < best_tiles))))
      begin
        best       = kind;
        best_cost  = cost;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
