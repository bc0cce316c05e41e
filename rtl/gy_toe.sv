// =============================================================================
// gy_toe.sv : Gauley-TOE top level
// =============================================================================

module gy_toe
  import gy_pkg::*;
#(
  parameter  bit          SMALL     = 1'b0,
  localparam int unsigned PORTS     = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS,
  localparam int unsigned SESSIONS  = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS,
  localparam int unsigned ORDERS    = SMALL ? GY_SMALL_ORDERS : GY_LARGE_ORDERS,
  localparam int unsigned OOO_BYTES = SMALL ? GY_SMALL_OOO_BYTES : GY_LARGE_OOO_BYTES
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // ---- XGMII ---------------------------------------------------------------
  input  logic [PORTS-1:0][63:0]          xgmii_rx_data,
  input  logic [PORTS-1:0][7:0]           xgmii_rx_ctrl,
  output logic [PORTS-1:0][63:0]          xgmii_tx_data,
  output logic [PORTS-1:0][7:0]           xgmii_tx_ctrl,

  // ---- Time ----------------------------------------------------------------
  input  gy_ts_t                          time_in,

  // ---- Order requests ------------------------------------------------------
  input  logic                            ord_arm_valid,
  output logic                            ord_arm_ready,
  input  gy_arm_t                         ord_arm,
  input  logic                            ord_late_valid,
  input  gy_late_t                        ord_late,
  input  logic                            ord_go_valid,
  input  gy_go_t                          ord_go,
  output logic                            ord_refuse_valid,
  output gy_refuse_t                      ord_refuse,
  output logic                            ord_start_valid,
  output gy_ord_start_t                   ord_start,
  output logic                            ord_status_valid,
  output gy_ord_status_t                  ord_status,

  // ---- Order events --------------------------------------------------------
  output logic [PORTS-1:0]                ord_evt_valid,
  output gy_ord_evt_t [PORTS-1:0]         ord_evt,

  // ---- Decoded-message streams ---------------------------------------------
  output logic [PORTS-1:0]                dec_tvalid,
  output logic [PORTS-1:0][63:0]          dec_tdata,
  output logic [PORTS-1:0][7:0]           dec_tkeep,
  output logic [PORTS-1:0]                dec_tlast,
  output gy_dec_user_t [PORTS-1:0]        dec_tuser,

  // ---- Host receive queue --------------------------------------------------
  output logic                            host_rx_tvalid,
  input  logic                            host_rx_tready,
  output logic [63:0]                     host_rx_tdata,
  output logic [7:0]                      host_rx_tkeep,
  output logic                            host_rx_tlast,
  output gy_host_rx_user_t                host_rx_tuser,

  // ---- Host transmit queue -------------------------------------------------
  input  logic                            host_tx_tvalid,
  output logic                            host_tx_tready,
  input  logic [63:0]                     host_tx_tdata,
  input  logic [7:0]                      host_tx_tkeep,
  input  logic                            host_tx_tlast,
  input  gy_port_t                        host_tx_tuser,

  // ---- AXI4-Lite -----------------------------------------------------------
  input  logic                            s_axil_awvalid,
  output logic                            s_axil_awready,
  input  logic [15:0]                     s_axil_awaddr,
  input  logic                            s_axil_wvalid,
  output logic                            s_axil_wready,
  input  logic [31:0]                     s_axil_wdata,
  input  logic [3:0]                      s_axil_wstrb,
  output logic                            s_axil_bvalid,
  input  logic                            s_axil_bready,
  output logic [1:0]                      s_axil_bresp,
  input  logic                            s_axil_arvalid,
  output logic                            s_axil_arready,
  input  logic [15:0]                     s_axil_araddr,
  output logic                            s_axil_rvalid,
  input  logic                            s_axil_rready,
  output logic [31:0]                     s_axil_rdata,
  output logic [1:0]                      s_axil_rresp,

  output logic                            irq
);

  // ---- Reset and start-up ----------------------------------------------------

  logic rst_sync_n;
  logic top_ready;
  logic tcprx_init_done;
  logic frame_init_done_all;
  logic session_init_done;
  logic rtx_init_done;
  logic ordtab_init_done;
  logic csr_init_done;
  logic [PORTS-1:0] frame_init_done;

  gy_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n)
  );

  assign frame_init_done_all = &frame_init_done;

  // Ports open one cycle after every RAM-clearing sweep has finished
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      top_ready <= 1'b0;
    end else begin
      top_ready <= tcprx_init_done & frame_init_done_all & session_init_done
                 & rtx_init_done & ordtab_init_done & csr_init_done;
    end
  end

  // ---- Unit interconnect -------------------------------------------------------

  // time
  logic [PORTS-1:0]                        mac_time_rx_start;
  logic [PORTS-1:0]                        mac_time_rx_lane4;
  logic [PORTS-1:0]                        mac_time_tx_start;
  logic [PORTS-1:0]                        mac_time_tx_lane4;
  gy_ts_t [PORTS-1:0]                      time_frame_rx_ts;
  gy_ts_t [PORTS-1:0]                      time_txsched_tx_ts;
  gy_cyc_t                                 time_cycle;
  logic                                    time_us_tick;
  logic                                    time_ms_tick;
  logic [PORTS-1:0][GY_NS_W+GY_FRAC_W-1:0] csr_time_rx_offset;
  logic [PORTS-1:0][GY_NS_W+GY_FRAC_W-1:0] csr_time_tx_offset;
  gy_tick_step_t                           csr_time_tick_step;

  // receive
  gy_rx_beat_t [PORTS-1:0]                 mac_rxparse_beat;
  gy_rx_end_t [PORTS-1:0]                  mac_rxparse_end;
  gy_rxp_beat_t [PORTS-1:0]                rxparse_tcprx_beat;
  gy_rx_hdr_t [PORTS-1:0]                  rxparse_tcprx_hdr;
  gy_rx_verdict_t [PORTS-1:0]              rxparse_verdict;
  gy_acc_beat_t [PORTS-1:0]                tcprx_frame_beat;
  gy_room_t [PORTS-1:0]                    frame_tcprx_room;
  logic                                    tcprx_frame_clear_valid;
  gy_sess_t                                tcprx_frame_clear_session;
  gy_rx_seg_t [PORTS-1:0]                  tcprx_session_seg;
  gy_frame_commit_t [PORTS-1:0]            frame_session_commit;
  logic [PORTS-1:0]                        frame_session_rec_valid;
  gy_vrec_t [PORTS-1:0]                    frame_session_rec;
  logic [PORTS-1:0]                        session_frame_rec_ready;
  logic [PORTS-1:0]                        frame_ordtab_rec_valid;
  gy_vrec_t [PORTS-1:0]                    frame_ordtab_rec;
  logic [PORTS-1:0]                        ordtab_frame_rec_ready;
  logic [SESSIONS-1:0]                     tcprx_txsched_ack_req;
  gy_cnt_evt_t [PORTS-1:0]                 tcprx_csr_cnt;

  // session
  gy_sess_hot_t [SESSIONS-1:0]             session_hot;
  logic         [SESSIONS-1:0]             session_csr_wait;
  logic [SESSIONS-1:0]                     session_txsched_req_valid;
  gy_txk_e [SESSIONS-1:0]                  session_txsched_req_kind;
  logic                                    session_tcprx_reset_valid;
  gy_sess_t                                session_tcprx_reset_session;
  gy_rtx_cmd_t                             session_rtx_cmd;
  logic                                    rtx_session_cmd_ready;
  gy_rtx_free_t                            session_rtx_free;
  gy_ot_sweep_t                            session_ordtab_sweep;
  logic                                    ordtab_session_sweep_done_valid;
  gy_sess_t                                ordtab_session_sweep_done_session;
  logic                                    session_csr_cfg_done;
  logic                                    session_csr_event_valid;
  gy_sess_t                                session_csr_event_session;

  // transmit
  gy_tx_grant_t [PORTS-1:0]                txsched_txspec_grant;
  logic [PORTS-1:0]                        txspec_txsched_ready;
  logic [PORTS-1:0]                        txsched_txspec_late_valid;
  gy_late_t [PORTS-1:0]                    txsched_txspec_late;
  logic [PORTS-1:0]                        txsched_txspec_go_valid;
  gy_go_t [PORTS-1:0]                      txsched_txspec_go;
  logic [PORTS-1:0]                        txspec_mac_start;
  gy_tx_beat_t [PORTS-1:0]                 txspec_mac_beat;
  logic [PORTS-1:0]                        mac_txspec_ready;
  logic [PORTS-1:0]                        mac_txspec_lane4;
  gy_tx_commit_t [PORTS-1:0]               txspec_commit;
  gy_rtx_append_t [PORTS-1:0]              txspec_rtx_append;
  gy_sess_t [PORTS-1:0]                    txspec_tcprx_rcv_session;
  gy_rcv_rsp_t [PORTS-1:0]                 tcprx_txspec_rcv;
  gy_rtx_stage_t [PORTS-1:0]               rtx_txsched_stage;
  logic [PORTS-1:0]                        txsched_rtx_grant;
  logic [PORTS-1:0]                        txsched_rtx_discard;
  logic [PORTS-1:0][4:0]                   txspec_rtx_rd_addr;
  logic [PORTS-1:0][63:0]                  rtx_txspec_rd_data;
  gy_ot_arm_req_t                          txsched_ordtab_arm_req;
  gy_ot_arm_rsp_t                          ordtab_txsched_arm_rsp;
  logic                                    txsched_ordtab_arm_take;

  // host and configuration
  logic [PORTS-1:0]                        csr_txsched_host_req;
  logic [PORTS-1:0]                        txsched_csr_host_grant;
  gy_tx_beat_t [PORTS-1:0]                 csr_txspec_host_beat;
  logic [PORTS-1:0]                        txspec_csr_host_pop;
  gy_sess_cfg_wr_t                         csr_session_cfg;
  gy_sess_tmr_t                            csr_session_tmr;
  gy_sess_cmd_t                            csr_session_cmd;
  gy_tpl_wr_t                              csr_tpl_wr;
  gy_mtpl_wr_t                             csr_mtpl_wr;
  gy_cam_wr_t                              csr_rxparse_cam_wr;
  logic [PORTS-1:0]                        mac_csr_rx_good;
  logic [PORTS-1:0]                        mac_csr_rx_drop_valid;
  gy_rxdrop_e [PORTS-1:0]                  mac_csr_rx_drop;
  logic [PORTS-1:0]                        mac_csr_tx_frame;
  logic [PORTS-1:0]                        mac_csr_tx_killed;

  // ---- Time ----------------------------------------------------------------

  gy_time #(
    .PORTS (PORTS)
  ) u_time (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .time_in            (time_in),
    .csr_time_rx_offset (csr_time_rx_offset),
    .csr_time_tx_offset (csr_time_tx_offset),
    .csr_time_tick_step (csr_time_tick_step),
    .mac_time_rx_start  (mac_time_rx_start),
    .mac_time_rx_lane4  (mac_time_rx_lane4),
    .mac_time_tx_start  (mac_time_tx_start),
    .mac_time_tx_lane4  (mac_time_tx_lane4),
    .time_frame_rx_ts   (time_frame_rx_ts),
    .time_txsched_tx_ts (time_txsched_tx_ts),
    .time_cycle         (time_cycle),
    .time_us_tick       (time_us_tick),
    .time_ms_tick       (time_ms_tick)
  );

  // ---- Per-port units --------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    gy_mac u_mac (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .top_ready             (top_ready),
      .xgmii_rx_data         (xgmii_rx_data[p]),
      .xgmii_rx_ctrl         (xgmii_rx_ctrl[p]),
      .xgmii_tx_data         (xgmii_tx_data[p]),
      .xgmii_tx_ctrl         (xgmii_tx_ctrl[p]),
      .mac_rxparse_beat      (mac_rxparse_beat[p]),
      .mac_rxparse_end       (mac_rxparse_end[p]),
      .mac_time_rx_start     (mac_time_rx_start[p]),
      .mac_time_rx_lane4     (mac_time_rx_lane4[p]),
      .mac_time_tx_start     (mac_time_tx_start[p]),
      .mac_time_tx_lane4     (mac_time_tx_lane4[p]),
      .txspec_mac_start      (txspec_mac_start[p]),
      .txspec_mac_beat       (txspec_mac_beat[p]),
      .mac_txspec_ready      (mac_txspec_ready[p]),
      .mac_txspec_lane4      (mac_txspec_lane4[p]),
      .mac_csr_rx_good       (mac_csr_rx_good[p]),
      .mac_csr_rx_drop_valid (mac_csr_rx_drop_valid[p]),
      .mac_csr_rx_drop       (mac_csr_rx_drop[p]),
      .mac_csr_tx_frame      (mac_csr_tx_frame[p]),
      .mac_csr_tx_killed     (mac_csr_tx_killed[p])
    );

    gy_frame #(
      .SESSIONS (SESSIONS)
    ) u_frame (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .tcprx_frame_beat          (tcprx_frame_beat[p]),
      .rxparse_verdict           (rxparse_verdict[p]),
      .tcprx_frame_clear_valid   (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session (tcprx_frame_clear_session),
      .rxparse_frame_hdr_valid   (rxparse_tcprx_hdr[p].valid),
      .time_frame_rx_ts          (time_frame_rx_ts[p]),
      .frame_tcprx_room          (frame_tcprx_room[p]),
      .dec_tvalid                (dec_tvalid[p]),
      .dec_tdata                 (dec_tdata[p]),
      .dec_tkeep                 (dec_tkeep[p]),
      .dec_tlast                 (dec_tlast[p]),
      .dec_tuser                 (dec_tuser[p]),
      .frame_session_commit      (frame_session_commit[p]),
      .frame_session_rec_valid   (frame_session_rec_valid[p]),
      .frame_session_rec         (frame_session_rec[p]),
      .session_frame_rec_ready   (session_frame_rec_ready[p]),
      .frame_ordtab_rec_valid    (frame_ordtab_rec_valid[p]),
      .frame_ordtab_rec          (frame_ordtab_rec[p]),
      .ordtab_frame_rec_ready    (ordtab_frame_rec_ready[p]),
      .frame_init_done           (frame_init_done[p])
    );

    gy_txspec #(
      .SESSIONS (SESSIONS),
      .PORT     (p)
    ) u_txspec (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .txsched_txspec_grant         (txsched_txspec_grant[p]),
      .txspec_txsched_ready         (txspec_txsched_ready[p]),
      .txsched_txspec_late_valid    (txsched_txspec_late_valid[p]),
      .txsched_txspec_late          (txsched_txspec_late[p]),
      .txsched_txspec_go_valid      (txsched_txspec_go_valid[p]),
      .txsched_txspec_go            (txsched_txspec_go[p]),
      .session_hot                  (session_hot),
      .session_txspec_close_valid   (session_tcprx_reset_valid),
      .session_txspec_close_session (session_tcprx_reset_session),
      .txspec_tcprx_rcv_session     (txspec_tcprx_rcv_session[p]),
      .tcprx_txspec_rcv             (tcprx_txspec_rcv[p]),
      .rtx_txsched_stage            (rtx_txsched_stage[p]),
      .txspec_rtx_rd_addr           (txspec_rtx_rd_addr[p]),
      .rtx_txspec_rd_data           (rtx_txspec_rd_data[p]),
      .csr_txspec_host_beat         (csr_txspec_host_beat[p]),
      .txspec_csr_host_pop          (txspec_csr_host_pop[p]),
      .csr_tpl_wr                   (csr_tpl_wr),
      .csr_mtpl_wr                  (csr_mtpl_wr),
      .txspec_mac_start             (txspec_mac_start[p]),
      .txspec_mac_beat              (txspec_mac_beat[p]),
      .mac_txspec_ready             (mac_txspec_ready[p]),
      .mac_txspec_lane4             (mac_txspec_lane4[p]),
      .time_txsched_tx_ts           (time_txsched_tx_ts[p]),
      .txspec_commit                (txspec_commit[p]),
      .txspec_rtx_append            (txspec_rtx_append[p])
    );

  end : g_port

  // ---- Receive units -----------------------------------------------------------

  gy_rxparse #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS)
  ) u_rxparse (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .mac_rxparse_beat   (mac_rxparse_beat),
    .mac_rxparse_end    (mac_rxparse_end),
    .csr_rxparse_cam_wr (csr_rxparse_cam_wr),
    .rxparse_tcprx_beat (rxparse_tcprx_beat),
    .rxparse_tcprx_hdr  (rxparse_tcprx_hdr),
    .rxparse_verdict    (rxparse_verdict)
  );

  gy_tcprx #(
    .PORTS     (PORTS),
    .SESSIONS  (SESSIONS),
    .OOO_BYTES (OOO_BYTES)
  ) u_tcprx (
    .clk                         (clk),
    .rst_n                       (rst_sync_n),
    .rxparse_tcprx_beat          (rxparse_tcprx_beat),
    .rxparse_tcprx_hdr           (rxparse_tcprx_hdr),
    .rxparse_verdict             (rxparse_verdict),
    .session_hot                 (session_hot),
    .csr_session_cfg             (csr_session_cfg),
    .frame_tcprx_room            (frame_tcprx_room),
    .session_tcprx_reset_valid   (session_tcprx_reset_valid),
    .session_tcprx_reset_session (session_tcprx_reset_session),
    .tcprx_frame_beat            (tcprx_frame_beat),
    .tcprx_frame_clear_valid     (tcprx_frame_clear_valid),
    .tcprx_frame_clear_session   (tcprx_frame_clear_session),
    .tcprx_session_seg           (tcprx_session_seg),
    .txspec_tcprx_rcv_session    (txspec_tcprx_rcv_session),
    .tcprx_txspec_rcv            (tcprx_txspec_rcv),
    .tcprx_txsched_ack_req       (tcprx_txsched_ack_req),
    .txspec_commit               (txspec_commit),
    .time_us_tick                (time_us_tick),
    .tcprx_csr_cnt               (tcprx_csr_cnt),
    .tcprx_init_done             (tcprx_init_done)
  );

  // ---- Session -------------------------------------------------------------------

  gy_session #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS)
  ) u_session (
    .clk                               (clk),
    .rst_n                             (rst_sync_n),
    .csr_session_cfg                   (csr_session_cfg),
    .csr_session_tmr                   (csr_session_tmr),
    .csr_session_cmd                   (csr_session_cmd),
    .session_csr_cfg_done              (session_csr_cfg_done),
    .session_csr_event_valid           (session_csr_event_valid),
    .session_csr_event_session         (session_csr_event_session),
    .session_hot                       (session_hot),
    .session_csr_wait                  (session_csr_wait),
    .tcprx_session_seg                 (tcprx_session_seg),
    .frame_session_commit              (frame_session_commit),
    .frame_session_rec_valid           (frame_session_rec_valid),
    .frame_session_rec                 (frame_session_rec),
    .session_frame_rec_ready           (session_frame_rec_ready),
    .txspec_commit                     (txspec_commit),
    .session_txsched_req_valid         (session_txsched_req_valid),
    .session_txsched_req_kind          (session_txsched_req_kind),
    .session_tcprx_reset_valid         (session_tcprx_reset_valid),
    .session_tcprx_reset_session       (session_tcprx_reset_session),
    .session_rtx_cmd                   (session_rtx_cmd),
    .rtx_session_cmd_ready             (rtx_session_cmd_ready),
    .session_rtx_free                  (session_rtx_free),
    .session_ordtab_sweep              (session_ordtab_sweep),
    .ordtab_session_sweep_done_valid   (ordtab_session_sweep_done_valid),
    .ordtab_session_sweep_done_session (ordtab_session_sweep_done_session),
    .time_us_tick                      (time_us_tick),
    .time_ms_tick                      (time_ms_tick),
    .session_init_done                 (session_init_done)
  );

  // ---- Transmit units --------------------------------------------------------------

  gy_txsched #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS)
  ) u_txsched (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .top_ready                 (top_ready),
    .ord_arm_valid             (ord_arm_valid),
    .ord_arm_ready             (ord_arm_ready),
    .ord_arm                   (ord_arm),
    .ord_late_valid            (ord_late_valid),
    .ord_late                  (ord_late),
    .ord_go_valid              (ord_go_valid),
    .ord_go                    (ord_go),
    .ord_refuse_valid          (ord_refuse_valid),
    .ord_refuse                (ord_refuse),
    .ord_start_valid           (ord_start_valid),
    .ord_start                 (ord_start),
    .ord_status_valid          (ord_status_valid),
    .ord_status                (ord_status),
    .session_hot               (session_hot),
    .session_txsched_req_valid (session_txsched_req_valid),
    .session_txsched_req_kind  (session_txsched_req_kind),
    .tcprx_txsched_ack_req     (tcprx_txsched_ack_req),
    .rtx_txsched_stage         (rtx_txsched_stage),
    .txsched_rtx_grant         (txsched_rtx_grant),
    .txsched_rtx_discard       (txsched_rtx_discard),
    .csr_txsched_host_req      (csr_txsched_host_req),
    .txsched_csr_host_grant    (txsched_csr_host_grant),
    .txsched_txspec_grant      (txsched_txspec_grant),
    .txspec_txsched_ready      (txspec_txsched_ready),
    .txsched_txspec_late_valid (txsched_txspec_late_valid),
    .txsched_txspec_late       (txsched_txspec_late),
    .txsched_txspec_go_valid   (txsched_txspec_go_valid),
    .txsched_txspec_go         (txsched_txspec_go),
    .txsched_ordtab_arm_req    (txsched_ordtab_arm_req),
    .ordtab_txsched_arm_rsp    (ordtab_txsched_arm_rsp),
    .txsched_ordtab_arm_take   (txsched_ordtab_arm_take),
    .txspec_commit             (txspec_commit),
    .mac_time_tx_start         (mac_time_tx_start),
    .mac_time_tx_lane4         (mac_time_tx_lane4),
    .time_txsched_tx_ts        (time_txsched_tx_ts),
    .time_cycle                (time_cycle),
    .csr_session_cfg           (csr_session_cfg),
    .csr_tpl_wr                (csr_tpl_wr),
    .csr_mtpl_wr               (csr_mtpl_wr)
  );

  gy_rtx #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS)
  ) u_rtx (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .txspec_rtx_append     (txspec_rtx_append),
    .txspec_commit         (txspec_commit),
    .session_hot           (session_hot),
    .session_rtx_cmd       (session_rtx_cmd),
    .rtx_session_cmd_ready (rtx_session_cmd_ready),
    .session_rtx_free      (session_rtx_free),
    .rtx_txsched_stage     (rtx_txsched_stage),
    .txsched_rtx_grant     (txsched_rtx_grant),
    .txsched_rtx_discard   (txsched_rtx_discard),
    .txspec_rtx_rd_addr    (txspec_rtx_rd_addr),
    .rtx_txspec_rd_data    (rtx_txspec_rd_data),
    .csr_tpl_wr            (csr_tpl_wr),
    .rtx_init_done         (rtx_init_done)
  );

  // ---- Order table -----------------------------------------------------------------

  gy_ordtab #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS),
    .ORDERS   (ORDERS)
  ) u_ordtab (
    .clk                               (clk),
    .rst_n                             (rst_sync_n),
    .ord_arm_valid                     (ord_arm_valid),
    .ord_arm_ready                     (ord_arm_ready),
    .ord_arm                           (ord_arm),
    .txsched_ordtab_arm_req            (txsched_ordtab_arm_req),
    .ordtab_txsched_arm_rsp            (ordtab_txsched_arm_rsp),
    .txsched_ordtab_arm_take           (txsched_ordtab_arm_take),
    .txspec_commit                     (txspec_commit),
    .frame_ordtab_rec_valid            (frame_ordtab_rec_valid),
    .frame_ordtab_rec                  (frame_ordtab_rec),
    .ordtab_frame_rec_ready            (ordtab_frame_rec_ready),
    .session_ordtab_sweep              (session_ordtab_sweep),
    .ordtab_session_sweep_done_valid   (ordtab_session_sweep_done_valid),
    .ordtab_session_sweep_done_session (ordtab_session_sweep_done_session),
    .ord_evt_valid                     (ord_evt_valid),
    .ord_evt                           (ord_evt),
    .ordtab_init_done                  (ordtab_init_done)
  );

  // ---- Configuration and host ------------------------------------------------------

  gy_csr #(
    .PORTS    (PORTS),
    .SESSIONS (SESSIONS),
    .ORDERS   (ORDERS)
  ) u_csr (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .top_ready                 (top_ready),
    .s_axil_awvalid            (s_axil_awvalid),
    .s_axil_awready            (s_axil_awready),
    .s_axil_awaddr             (s_axil_awaddr),
    .s_axil_wvalid             (s_axil_wvalid),
    .s_axil_wready             (s_axil_wready),
    .s_axil_wdata              (s_axil_wdata),
    .s_axil_wstrb              (s_axil_wstrb),
    .s_axil_bvalid             (s_axil_bvalid),
    .s_axil_bready             (s_axil_bready),
    .s_axil_bresp              (s_axil_bresp),
    .s_axil_arvalid            (s_axil_arvalid),
    .s_axil_arready            (s_axil_arready),
    .s_axil_araddr             (s_axil_araddr),
    .s_axil_rvalid             (s_axil_rvalid),
    .s_axil_rready             (s_axil_rready),
    .s_axil_rdata              (s_axil_rdata),
    .s_axil_rresp              (s_axil_rresp),
    .irq                       (irq),
    .csr_session_cfg           (csr_session_cfg),
    .csr_session_tmr           (csr_session_tmr),
    .csr_session_cmd           (csr_session_cmd),
    .session_csr_cfg_done      (session_csr_cfg_done),
    .session_csr_event_valid   (session_csr_event_valid),
    .session_csr_event_session (session_csr_event_session),
    .session_hot               (session_hot),
    .session_csr_wait          (session_csr_wait),
    .csr_tpl_wr                (csr_tpl_wr),
    .csr_mtpl_wr               (csr_mtpl_wr),
    .csr_rxparse_cam_wr        (csr_rxparse_cam_wr),
    .csr_time_rx_offset        (csr_time_rx_offset),
    .csr_time_tx_offset        (csr_time_tx_offset),
    .csr_time_tick_step        (csr_time_tick_step),
    .mac_csr_rx_good           (mac_csr_rx_good),
    .mac_csr_rx_drop_valid     (mac_csr_rx_drop_valid),
    .mac_csr_rx_drop           (mac_csr_rx_drop),
    .mac_csr_tx_frame          (mac_csr_tx_frame),
    .mac_csr_tx_killed         (mac_csr_tx_killed),
    .rxparse_verdict           (rxparse_verdict),
    .tcprx_csr_cnt             (tcprx_csr_cnt),
    .txspec_commit             (txspec_commit),
    .mac_rxparse_beat          (mac_rxparse_beat),
    .time_frame_rx_ts          (time_frame_rx_ts),
    .host_rx_tvalid            (host_rx_tvalid),
    .host_rx_tready            (host_rx_tready),
    .host_rx_tdata             (host_rx_tdata),
    .host_rx_tkeep             (host_rx_tkeep),
    .host_rx_tlast             (host_rx_tlast),
    .host_rx_tuser             (host_rx_tuser),
    .host_tx_tvalid            (host_tx_tvalid),
    .host_tx_tready            (host_tx_tready),
    .host_tx_tdata             (host_tx_tdata),
    .host_tx_tkeep             (host_tx_tkeep),
    .host_tx_tlast             (host_tx_tlast),
    .host_tx_tuser             (host_tx_tuser),
    .csr_txsched_host_req      (csr_txsched_host_req),
    .txsched_csr_host_grant    (txsched_csr_host_grant),
    .csr_txspec_host_beat      (csr_txspec_host_beat),
    .txspec_csr_host_pop       (txspec_csr_host_pop),
    .csr_init_done             (csr_init_done)
  );

endmodule
