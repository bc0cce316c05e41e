// =============================================================================
// gy_txspec.sv : Speculative frame assembler of one port
// =============================================================================

module gy_txspec
  import gy_pkg::*;
#(
    parameter int unsigned SESSIONS     = GY_LARGE_SESSIONS,
    parameter int unsigned PORT         = 0,
    parameter int unsigned APPEND_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // ---- Scheduler -------------------------------------------------------------
    input  gy_tx_grant_t txsched_txspec_grant,
    output logic         txspec_txsched_ready,
    input  logic         txsched_txspec_late_valid,
    input  gy_late_t     txsched_txspec_late,
    input  logic         txsched_txspec_go_valid,
    input  gy_go_t       txsched_txspec_go,

    // ---- Session and receive state ---------------------------------------------
    input  gy_sess_hot_t [SESSIONS-1:0] session_hot,
    input  logic                        session_txspec_close_valid,
    input  gy_sess_t                    session_txspec_close_session,
    output gy_sess_t                    txspec_tcprx_rcv_session,
    input  gy_rcv_rsp_t                 tcprx_txspec_rcv,

    // ---- Retransmit staging buffer ---------------------------------------------
    input  gy_rtx_stage_t        rtx_txsched_stage,
    output logic          [ 4:0] txspec_rtx_rd_addr,
    input  logic          [63:0] rtx_txspec_rd_data,

    // ---- Host frames -----------------------------------------------------------
    input  gy_tx_beat_t csr_txspec_host_beat,
    output logic        txspec_csr_host_pop,

    // ---- Configuration ---------------------------------------------------------
    input gy_tpl_wr_t  csr_tpl_wr,
    input gy_mtpl_wr_t csr_mtpl_wr,

    // ---- MAC -------------------------------------------------------------------
    output logic        txspec_mac_start,
    output gy_tx_beat_t txspec_mac_beat,
    input  logic        mac_txspec_ready,
    input  logic        mac_txspec_lane4,
    input  gy_ts_t      time_txsched_tx_ts,

    // ---- Commit and retransmit store -------------------------------------------
    output gy_tx_commit_t  txspec_commit,
    output gy_rtx_append_t txspec_rtx_append
);

  // ---- Template stores -------------------------------------------------------------

  logic                    asm_tpl_hdr_re;
  gy_sess_t                asm_tpl_hdr_session;
  logic     [         2:0] asm_tpl_hdr_row;
  logic     [        63:0] tpl_asm_hdr_data;
  gy_sess_t                asm_tpl_field_session;
  logic                    tpl_asm_vlan;
  logic     [        15:0] tpl_asm_tci;
  logic     [         7:0] tpl_asm_tos;
  logic     [         7:0] tpl_asm_ttl;
  logic                    asm_tpl_msg_re;
  logic     [GY_TPL_W-1:0] asm_tpl_msg_tpl;
  logic     [         4:0] asm_tpl_msg_word;
  logic     [        63:0] tpl_asm_msg_data;
  logic     [GY_TPL_W-1:0] asm_tpl_info_tpl;
  gy_len_t                 tpl_asm_msg_len;
  logic     [         7:0] tpl_asm_msg_type;
  logic     [        15:0] tpl_asm_msg_sum;
  logic                    tpl_asm_msg_written;

  gy_txspec_tpl #(
      .SESSIONS(SESSIONS)
  ) u_tpl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_tpl_wr           (csr_tpl_wr),
      .csr_mtpl_wr          (csr_mtpl_wr),
      .asm_tpl_hdr_re       (asm_tpl_hdr_re),
      .asm_tpl_hdr_session  (asm_tpl_hdr_session),
      .asm_tpl_hdr_row      (asm_tpl_hdr_row),
      .tpl_asm_hdr_data     (tpl_asm_hdr_data),
      .asm_tpl_field_session(asm_tpl_field_session),
      .tpl_asm_vlan         (tpl_asm_vlan),
      .tpl_asm_tci          (tpl_asm_tci),
      .tpl_asm_tos          (tpl_asm_tos),
      .tpl_asm_ttl          (tpl_asm_ttl),
      .asm_tpl_msg_re       (asm_tpl_msg_re),
      .asm_tpl_msg_tpl      (asm_tpl_msg_tpl),
      .asm_tpl_msg_word     (asm_tpl_msg_word),
      .tpl_asm_msg_data     (tpl_asm_msg_data),
      .asm_tpl_info_tpl     (asm_tpl_info_tpl),
      .tpl_asm_msg_len      (tpl_asm_msg_len),
      .tpl_asm_msg_type     (tpl_asm_msg_type),
      .tpl_asm_msg_sum      (tpl_asm_msg_sum),
      .tpl_asm_msg_written  (tpl_asm_msg_written)
  );

  // ---- Assembler ---------------------------------------------------------------------

  logic            asm_app_mark;
  logic            asm_app_push;
  logic     [63:0] asm_app_word;
  gy_sess_t        asm_fwd_session;
  gy_seq_t         fwd_asm_snd_nxt;
  gy_vseq_t        fwd_asm_out_vseq;

  gy_txspec_asm #(
      .SESSIONS(SESSIONS),
      .PORT    (PORT)
  ) u_asm (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .txsched_txspec_grant        (txsched_txspec_grant),
      .txspec_txsched_ready        (txspec_txsched_ready),
      .txsched_txspec_late_valid   (txsched_txspec_late_valid),
      .txsched_txspec_late         (txsched_txspec_late),
      .txsched_txspec_go_valid     (txsched_txspec_go_valid),
      .txsched_txspec_go           (txsched_txspec_go),
      .session_hot                 (session_hot),
      .session_txspec_close_valid  (session_txspec_close_valid),
      .session_txspec_close_session(session_txspec_close_session),
      .txspec_tcprx_rcv_session    (txspec_tcprx_rcv_session),
      .tcprx_txspec_rcv            (tcprx_txspec_rcv),
      .rtx_txsched_stage           (rtx_txsched_stage),
      .txspec_rtx_rd_addr          (txspec_rtx_rd_addr),
      .rtx_txspec_rd_data          (rtx_txspec_rd_data),
      .csr_txspec_host_beat        (csr_txspec_host_beat),
      .txspec_csr_host_pop         (txspec_csr_host_pop),
      .asm_tpl_hdr_re              (asm_tpl_hdr_re),
      .asm_tpl_hdr_session         (asm_tpl_hdr_session),
      .asm_tpl_hdr_row             (asm_tpl_hdr_row),
      .tpl_asm_hdr_data            (tpl_asm_hdr_data),
      .asm_tpl_field_session       (asm_tpl_field_session),
      .tpl_asm_vlan                (tpl_asm_vlan),
      .tpl_asm_tci                 (tpl_asm_tci),
      .tpl_asm_tos                 (tpl_asm_tos),
      .tpl_asm_ttl                 (tpl_asm_ttl),
      .asm_tpl_msg_re              (asm_tpl_msg_re),
      .asm_tpl_msg_tpl             (asm_tpl_msg_tpl),
      .asm_tpl_msg_word            (asm_tpl_msg_word),
      .tpl_asm_msg_data            (tpl_asm_msg_data),
      .asm_tpl_info_tpl            (asm_tpl_info_tpl),
      .tpl_asm_msg_len             (tpl_asm_msg_len),
      .tpl_asm_msg_type            (tpl_asm_msg_type),
      .tpl_asm_msg_sum             (tpl_asm_msg_sum),
      .tpl_asm_msg_written         (tpl_asm_msg_written),
      .txspec_mac_start            (txspec_mac_start),
      .txspec_mac_beat             (txspec_mac_beat),
      .mac_txspec_ready            (mac_txspec_ready),
      .mac_txspec_lane4            (mac_txspec_lane4),
      .time_txsched_tx_ts          (time_txsched_tx_ts),
      .txspec_commit               (txspec_commit),
      .asm_fwd_session             (asm_fwd_session),
      .fwd_asm_snd_nxt             (fwd_asm_snd_nxt),
      .fwd_asm_out_vseq            (fwd_asm_out_vseq),
      .asm_app_mark                (asm_app_mark),
      .asm_app_push                (asm_app_push),
      .asm_app_word                (asm_app_word)
  );

  // ---- Own commits ahead of session_hot ---------------------------------------------------

  localparam int unsigned SessIdxW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  logic         recent_asm_hit;
  gy_seq_t      recent_asm_snd_nxt;
  logic         recent_asm_vseq_valid;
  gy_vseq_t     recent_asm_out_vseq;
  gy_sess_hot_t asm_hot;

  gy_txspec_recent #(
      .SESSIONS(SESSIONS),
      .VSEQ    (1'b1)
  ) u_recent (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .session_hot           (session_hot),
      .txspec_commit         (txspec_commit),
      .read_recent_session   (asm_fwd_session),
      .recent_read_hit       (recent_asm_hit),
      .recent_read_snd_nxt   (recent_asm_snd_nxt),
      .recent_read_vseq_valid(recent_asm_vseq_valid),
      .recent_read_out_vseq  (recent_asm_out_vseq)
  );

  assign asm_hot          = session_hot[asm_fwd_session[SessIdxW-1:0]];
  assign fwd_asm_snd_nxt  = recent_asm_hit ? recent_asm_snd_nxt : asm_hot.snd_nxt;
  assign fwd_asm_out_vseq = recent_asm_vseq_valid ? recent_asm_out_vseq : asm_hot.out_vseq;

  logic unused_asm_hot;
  assign unused_asm_hot = ^{asm_hot.tcp_state, asm_hot.ven_state, asm_hot.port, asm_hot.arm_ok,
                            asm_hot.snd_una, asm_hot.send_limit, asm_hot.in_vseq};

  // ---- Append to the retransmit store ---------------------------------------------------

  gy_txspec_append #(
      .DEPTH(APPEND_DEPTH)
  ) u_append (
      .clk              (clk),
      .rst_n            (rst_n),
      .asm_app_mark     (asm_app_mark),
      .asm_app_push     (asm_app_push),
      .asm_app_word     (asm_app_word),
      .txspec_commit    (txspec_commit),
      .txspec_rtx_append(txspec_rtx_append)
  );

endmodule
