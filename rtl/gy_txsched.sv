// =============================================================================
// gy_txsched.sv : Transmit scheduler, order front end and throttle
// =============================================================================

module gy_txsched
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Order-request port -----------------------------------------------------
    input  logic           ord_arm_valid,
    output logic           ord_arm_ready,
    input  gy_arm_t        ord_arm,
    input  logic           ord_late_valid,
    input  gy_late_t       ord_late,
    input  logic           ord_go_valid,
    input  gy_go_t         ord_go,
    output logic           ord_refuse_valid,
    output gy_refuse_t     ord_refuse,
    output logic           ord_start_valid,
    output gy_ord_start_t  ord_start,
    output logic           ord_status_valid,
    output gy_ord_status_t ord_status,

    // ---- Requests --------------------------------------------------------------
    input  gy_sess_hot_t  [SESSIONS-1:0] session_hot,
    input  logic          [SESSIONS-1:0] session_txsched_req_valid,
    input  gy_txk_e       [SESSIONS-1:0] session_txsched_req_kind,
    input  logic          [SESSIONS-1:0] tcprx_txsched_ack_req,
    input  gy_rtx_stage_t [   PORTS-1:0] rtx_txsched_stage,
    output logic          [   PORTS-1:0] txsched_rtx_grant,
    output logic          [   PORTS-1:0] txsched_rtx_discard,
    input  logic          [   PORTS-1:0] csr_txsched_host_req,
    output logic          [   PORTS-1:0] txsched_csr_host_grant,

    // ---- Assemblers ------------------------------------------------------------
    output gy_tx_grant_t [PORTS-1:0] txsched_txspec_grant,
    input  logic         [PORTS-1:0] txspec_txsched_ready,
    output logic         [PORTS-1:0] txsched_txspec_late_valid,
    output gy_late_t     [PORTS-1:0] txsched_txspec_late,
    output logic         [PORTS-1:0] txsched_txspec_go_valid,
    output gy_go_t       [PORTS-1:0] txsched_txspec_go,

    // ---- Order table -----------------------------------------------------------
    output gy_ot_arm_req_t txsched_ordtab_arm_req,
    input  gy_ot_arm_rsp_t ordtab_txsched_arm_rsp,
    output logic           txsched_ordtab_arm_take,

    // ---- Commit, time and configuration ------------------------------------------
    input gy_tx_commit_t   [PORTS-1:0] txspec_commit,
    input logic            [PORTS-1:0] mac_time_tx_start,
    input logic            [PORTS-1:0] mac_time_tx_lane4,
    input gy_ts_t          [PORTS-1:0] time_txsched_tx_ts,
    input gy_cyc_t                     time_cycle,
    input gy_sess_cfg_wr_t             csr_session_cfg,
    input gy_tpl_wr_t                  csr_tpl_wr,
    input gy_mtpl_wr_t                 csr_mtpl_wr
);

  // ---- Frames in flight -------------------------------------------------------------
  // A session with a granted frame that is not yet committed or aborted is
  // never granted again.

  logic [SESSIONS-1:0] inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (txspec_commit[p].valid && (txspec_commit[p].kind != GY_TXK_HOST)
            && (32'(txspec_commit[p].session) < SESSIONS)) begin
          inflight_q[txspec_commit[p].session[SESS_IDX_W-1:0]] <= 1'b0;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (txsched_txspec_grant[p].valid && (txsched_txspec_grant[p].kind != GY_TXK_HOST)) begin
          inflight_q[txsched_txspec_grant[p].session[SESS_IDX_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // ---- Order front end -------------------------------------------------------------

  logic                        arm_throttle_check_valid;
  gy_sess_t                    arm_throttle_check_session;
  logic                        throttle_arm_fail;
  logic                        arm_throttle_admit;
  gy_sess_t                    arm_throttle_admit_session;
  logic                        throttle_arm_admitted;
  logic                        throttle_arm_was_full;
  gy_cyc_t                     throttle_arm_oldest;
  logic         [   PORTS-1:0] arm_throttle_restore;
  gy_sess_t     [   PORTS-1:0] arm_throttle_restore_session;
  logic         [   PORTS-1:0] arm_throttle_restore_was_full;
  gy_cyc_t      [   PORTS-1:0] arm_throttle_restore_oldest;
  logic                        throttle_arm_cleared;
  gy_sess_t                    throttle_arm_cleared_session;

  logic         [   PORTS-1:0] arm_port_reserve;
  gy_tx_grant_t [   PORTS-1:0] arm_port_order;
  logic         [SESSIONS-1:0] arm_port_vlan;
  logic         [   PORTS-1:0] port_arm_order_grant;

  logic         [   PORTS-1:0] arm_report_start;
  gy_sess_t     [   PORTS-1:0] arm_report_session;
  logic         [   PORTS-1:0] arm_report_vlan;

  gy_sess_t                    arm_fwd_session;
  logic         [   PORTS-1:0] fwd_arm_hit;
  gy_seq_t      [   PORTS-1:0] fwd_arm_snd_nxt;
  gy_len_t      [   PORTS-1:0] fwd_arm_flight_len;

  gy_txsched_arm #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_arm (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .top_ready                    (top_ready),
      .ord_arm_valid                (ord_arm_valid),
      .ord_arm_ready                (ord_arm_ready),
      .ord_arm                      (ord_arm),
      .ord_late_valid               (ord_late_valid),
      .ord_late                     (ord_late),
      .ord_go_valid                 (ord_go_valid),
      .ord_go                       (ord_go),
      .ord_refuse_valid             (ord_refuse_valid),
      .ord_refuse                   (ord_refuse),
      .session_hot                  (session_hot),
      .csr_tpl_wr                   (csr_tpl_wr),
      .csr_mtpl_wr                  (csr_mtpl_wr),
      .txsched_ordtab_arm_req       (txsched_ordtab_arm_req),
      .ordtab_txsched_arm_rsp       (ordtab_txsched_arm_rsp),
      .txsched_ordtab_arm_take      (txsched_ordtab_arm_take),
      .arm_fwd_session              (arm_fwd_session),
      .fwd_arm_hit                  (fwd_arm_hit),
      .fwd_arm_snd_nxt              (fwd_arm_snd_nxt),
      .fwd_arm_flight_len           (fwd_arm_flight_len),
      .txspec_commit                (txspec_commit),
      .mac_time_tx_start            (mac_time_tx_start),
      .txsched_txspec_late_valid    (txsched_txspec_late_valid),
      .txsched_txspec_late          (txsched_txspec_late),
      .txsched_txspec_go_valid      (txsched_txspec_go_valid),
      .txsched_txspec_go            (txsched_txspec_go),
      .arm_throttle_check_valid     (arm_throttle_check_valid),
      .arm_throttle_check_session   (arm_throttle_check_session),
      .throttle_arm_fail            (throttle_arm_fail),
      .arm_throttle_admit           (arm_throttle_admit),
      .arm_throttle_admit_session   (arm_throttle_admit_session),
      .throttle_arm_admitted        (throttle_arm_admitted),
      .throttle_arm_was_full        (throttle_arm_was_full),
      .throttle_arm_oldest          (throttle_arm_oldest),
      .arm_throttle_restore         (arm_throttle_restore),
      .arm_throttle_restore_session (arm_throttle_restore_session),
      .arm_throttle_restore_was_full(arm_throttle_restore_was_full),
      .arm_throttle_restore_oldest  (arm_throttle_restore_oldest),
      .throttle_arm_cleared         (throttle_arm_cleared),
      .throttle_arm_cleared_session (throttle_arm_cleared_session),
      .arm_port_reserve             (arm_port_reserve),
      .arm_port_order               (arm_port_order),
      .arm_port_vlan                (arm_port_vlan),
      .port_arm_order_grant         (port_arm_order_grant),
      .arm_report_start             (arm_report_start),
      .arm_report_session           (arm_report_session),
      .arm_report_vlan              (arm_report_vlan)
  );

  // ---- Order start and status reports -------------------------------------------------

  gy_txsched_report #(
      .PORTS(PORTS)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .arm_report_start  (arm_report_start),
      .arm_report_session(arm_report_session),
      .arm_report_vlan   (arm_report_vlan),
      .mac_time_tx_lane4 (mac_time_tx_lane4),
      .time_txsched_tx_ts(time_txsched_tx_ts),
      .txspec_commit     (txspec_commit),
      .ord_start_valid   (ord_start_valid),
      .ord_start         (ord_start),
      .ord_status_valid  (ord_status_valid),
      .ord_status        (ord_status)
  );

  // ---- Own commits for the arm check --------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_fwd
    gy_txsched_fwd #(
        .SESSIONS(SESSIONS)
    ) u_fwd (
        .clk                 (clk),
        .rst_n               (rst_n),
        .session_hot         (session_hot),
        .txsched_txspec_grant(txsched_txspec_grant[p]),
        .txspec_commit       (txspec_commit[p]),
        .arm_fwd_session     (arm_fwd_session),
        .fwd_arm_hit         (fwd_arm_hit[p]),
        .fwd_arm_snd_nxt     (fwd_arm_snd_nxt[p]),
        .fwd_arm_flight_len  (fwd_arm_flight_len[p])
    );
  end : g_fwd

  // ---- Throttle --------------------------------------------------------------------

  gy_txsched_throttle #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_throttle (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .time_cycle                   (time_cycle),
      .csr_session_cfg              (csr_session_cfg),
      .arm_throttle_check_valid     (arm_throttle_check_valid),
      .arm_throttle_check_session   (arm_throttle_check_session),
      .throttle_arm_fail            (throttle_arm_fail),
      .arm_throttle_admit           (arm_throttle_admit),
      .arm_throttle_admit_session   (arm_throttle_admit_session),
      .throttle_arm_admitted        (throttle_arm_admitted),
      .throttle_arm_was_full        (throttle_arm_was_full),
      .throttle_arm_oldest          (throttle_arm_oldest),
      .arm_throttle_restore         (arm_throttle_restore),
      .arm_throttle_restore_session (arm_throttle_restore_session),
      .arm_throttle_restore_was_full(arm_throttle_restore_was_full),
      .arm_throttle_restore_oldest  (arm_throttle_restore_oldest),
      .throttle_arm_cleared         (throttle_arm_cleared),
      .throttle_arm_cleared_session (throttle_arm_cleared_session)
  );

  // ---- Port arbiters -----------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_txsched_port #(
        .SESSIONS(SESSIONS),
        .PORT    (p)
    ) u_port (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .top_ready                (top_ready),
        .session_hot              (session_hot),
        .tcprx_txsched_ack_req    (tcprx_txsched_ack_req),
        .session_txsched_req_valid(session_txsched_req_valid),
        .session_txsched_req_kind (session_txsched_req_kind),
        .rtx_txsched_stage        (rtx_txsched_stage[p]),
        .csr_txsched_host_req     (csr_txsched_host_req[p]),
        .inflight                 (inflight_q),
        .txspec_commit            (txspec_commit[p]),
        .arm_port_reserve         (arm_port_reserve[p]),
        .arm_port_order           (arm_port_order[p]),
        .arm_port_vlan            (arm_port_vlan),
        .port_arm_order_grant     (port_arm_order_grant[p]),
        .txspec_txsched_ready     (txspec_txsched_ready[p]),
        .txsched_txspec_grant     (txsched_txspec_grant[p]),
        .txsched_rtx_grant        (txsched_rtx_grant[p]),
        .txsched_rtx_discard      (txsched_rtx_discard[p]),
        .txsched_csr_host_grant   (txsched_csr_host_grant[p])
    );
  end : g_port

endmodule
