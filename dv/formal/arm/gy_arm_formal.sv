// =============================================================================
// gy_arm_formal.sv : proof harness of the arm-to-wire bound
// =============================================================================

module gy_arm_formal
  import gy_pkg::*;
#(
    localparam int unsigned SESSIONS   = 2,
    localparam int unsigned SESS_IDX_W = 1,
    localparam int unsigned BODY_MIN   = 14,
    localparam int unsigned BODY_MAX   = 252,
    localparam int unsigned ORDER_MAX  = 288
) (
    input logic clk,

    // ---- Strategy ----------------------------------------------------------------
    input logic           env_arm_valid,
    input gy_arm_t        env_arm,
    input logic           env_late_valid,
    input gy_late_t       env_late,
    input logic           env_go_valid,
    input gy_go_t         env_go,
    input gy_ot_arm_rsp_t env_ordtab_rsp,

    // ---- Other sources of frames -------------------------------------------------
    input gy_sess_hot_t  [SESSIONS-1:0] env_hot,
    input logic          [SESSIONS-1:0] env_req_valid,
    input gy_txk_e       [SESSIONS-1:0] env_req_kind,
    input logic          [SESSIONS-1:0] env_ack_req,
    input gy_rtx_stage_t                env_stage,
    input logic                         env_host_req,

    // ---- Assembler and configuration ---------------------------------------------
    input logic [10:0] env_body,
    input logic        env_commit,
    input gy_ts_t      env_ts,
    input gy_cyc_t     env_cycle,
    input gy_sess_cfg_wr_t env_cfg,
    input gy_tpl_wr_t      env_tpl_wr,
    input gy_mtpl_wr_t     env_mtpl_wr
);

  // ---- Reset -----------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // ---- Environment rules -----------------------------------------------------
  // Sessions sit on the one port. A staged retransmission is held until it is
  // granted or discarded. Everything else, session state included, may change
  // in any cycle.
  gy_rtx_stage_t stage_q;
  logic          stage_wait_q;
  logic          rtx_grant;
  logic          rtx_discard;

  always_ff @(posedge clk) begin
    stage_q      <= env_stage;
    stage_wait_q <= rst_n && env_stage.valid && !rtx_grant && !rtx_discard;
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        assume (env_hot[s].port == '0);
        assume (!env_req_valid[s] || gy_txspec_pkg::gy_txk_session_msg(env_req_kind[s]));
      end
      assume (32'(env_arm.session) < SESSIONS);
      assume (!env_stage.valid || (32'(env_stage.session) < SESSIONS));
      assume (!stage_wait_q || (env_stage == stage_q));
    end
  end

  // ---- Assembler model -------------------------------------------------------
  // A grant in cycle g starts the frame: the body beats follow from cycle g + 1
  // without a gap, lane-0 aligned, and the assembler takes no new grant until
  // it has passed the last beat and committed. A frame other than an order
  // carries at most 252 body bytes, 256 with the FCS. An order carries at
  // most 288, which is a 230-byte message in a tagged frame with its FCS.
  gy_tx_grant_t  grant;
  logic          asm_busy_q;
  logic [10:0]   asm_left_q;
  logic          asm_first_q;
  gy_tx_grant_t  asm_grant_q;
  logic [ 5:0]   asm_step_q;
  logic          asm_committed_q;
  gy_tx_beat_t   beat;
  gy_tx_commit_t commit;
  logic          mac_ready;
  logic          mac_lane4;
  logic          asm_ready;

  assign asm_ready = !asm_busy_q && mac_ready;

  always_comb begin
    if (rst_n && grant.valid) begin
      assume (env_body >= 11'(BODY_MIN));
      assume (env_body <= ((grant.kind == GY_TXK_ORDER) ? 11'(ORDER_MAX) : 11'(BODY_MAX)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asm_busy_q      <= 1'b0;
      asm_left_q      <= '0;
      asm_first_q     <= 1'b0;
      asm_grant_q     <= '0;
      asm_step_q      <= '0;
      asm_committed_q <= 1'b0;
    end else if (grant.valid) begin
      asm_busy_q      <= 1'b1;
      asm_left_q      <= env_body;
      asm_first_q     <= 1'b1;
      asm_grant_q     <= grant;
      asm_step_q      <= 6'd1;
      asm_committed_q <= 1'b0;
    end else if (asm_busy_q) begin
      asm_first_q <= 1'b0;
      asm_left_q  <= (asm_left_q > 11'd8) ? asm_left_q - 11'd8 : '0;
      asm_busy_q  <= (asm_left_q > 11'd8) || !(asm_committed_q || commit.valid);
      asm_step_q  <= (asm_step_q == '1) ? asm_step_q : asm_step_q + 1'b1;
      if (commit.valid) begin
        asm_committed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    beat       = '0;
    beat.valid = asm_busy_q && (asm_left_q != '0);
    beat.sof   = asm_first_q;
    beat.eof   = asm_busy_q && (asm_left_q != '0) && (asm_left_q <= 11'd8);
    beat.bytes = (asm_left_q >= 11'd8) ? 4'd8 : asm_left_q[3:0];
  end

  // Every granted frame commits or aborts once, from step 8 and no later
  // than its last beat.
  always_comb begin
    commit         = '0;
    commit.valid   = asm_busy_q && !asm_committed_q && (asm_step_q >= 6'd8)
                  && (env_commit || (asm_left_q <= 11'd8));
    commit.commit  = 1'b1;
    commit.session = asm_grant_q.session;
    commit.kind    = asm_grant_q.kind;
  end

  // ---- Units -----------------------------------------------------------------
  // The cycle count reaches only the throttle, which can then refuse or admit
  // any arm. That covers every throttle setting.
  logic           arm_ready;
  logic           refuse_valid;
  gy_refuse_t     refuse;
  logic           start_valid;
  gy_ord_start_t  start_report;
  logic           status_valid;
  gy_ord_status_t status_report;
  logic           host_grant;
  logic           late_valid;
  gy_late_t       late;
  logic           go_valid;
  gy_go_t         go;
  gy_ot_arm_req_t ordtab_req;
  logic           ordtab_take;
  logic           mac_start;
  logic           mac_start_lane4;
  logic [63:0]    xgmii_data;
  logic [ 7:0]    xgmii_ctrl;
  logic           mac_frame;
  logic           mac_killed;

  gy_txsched #(
      .PORTS   (1),
      .SESSIONS(SESSIONS)
  ) u_txsched (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (rst_n),
      .ord_arm_valid            (env_arm_valid),
      .ord_arm_ready            (arm_ready),
      .ord_arm                  (env_arm),
      .ord_late_valid           (env_late_valid),
      .ord_late                 (env_late),
      .ord_go_valid             (env_go_valid),
      .ord_go                   (env_go),
      .ord_refuse_valid         (refuse_valid),
      .ord_refuse               (refuse),
      .ord_start_valid          (start_valid),
      .ord_start                (start_report),
      .ord_status_valid         (status_valid),
      .ord_status               (status_report),
      .session_hot              (env_hot),
      .session_txsched_req_valid(env_req_valid),
      .session_txsched_req_kind (env_req_kind),
      .tcprx_txsched_ack_req    (env_ack_req),
      .rtx_txsched_stage        (env_stage),
      .txsched_rtx_grant        (rtx_grant),
      .txsched_rtx_discard      (rtx_discard),
      .csr_txsched_host_req     (env_host_req),
      .txsched_csr_host_grant   (host_grant),
      .txsched_txspec_grant     (grant),
      .txspec_txsched_ready     (asm_ready),
      .txsched_txspec_late_valid(late_valid),
      .txsched_txspec_late      (late),
      .txsched_txspec_go_valid  (go_valid),
      .txsched_txspec_go        (go),
      .txsched_ordtab_arm_req   (ordtab_req),
      .ordtab_txsched_arm_rsp   (env_ordtab_rsp),
      .txsched_ordtab_arm_take  (ordtab_take),
      .txspec_commit            (commit),
      .mac_time_tx_start        (mac_start),
      .mac_time_tx_lane4        (mac_start_lane4),
      .time_txsched_tx_ts       (env_ts),
      .time_cycle               (env_cycle),
      .csr_session_cfg          (env_cfg),
      .csr_tpl_wr               (env_tpl_wr),
      .csr_mtpl_wr              (env_mtpl_wr)
  );

  gy_mac_tx u_mac_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_ready        (rst_n),
      .txspec_mac_start (grant.valid),
      .txspec_mac_beat  (beat),
      .mac_txspec_ready (mac_ready),
      .mac_txspec_lane4 (mac_lane4),
      .xgmii_tx_data    (xgmii_data),
      .xgmii_tx_ctrl    (xgmii_ctrl),
      .mac_time_tx_start(mac_start),
      .mac_time_tx_lane4(mac_start_lane4),
      .mac_csr_tx_frame (mac_frame),
      .mac_csr_tx_killed(mac_killed)
  );

  // ---- Idle port -------------------------------------------------------------
  // A port is idle when no frame is granted or on the wire and at least 12
  // idle bytes have followed the last terminate. Control lanes are counted
  // from the last data lane, so the terminate is the first of them.
  localparam int unsigned RunW = 5;

  logic [RunW-1:0] ctrl_run_q;
  logic [RunW-1:0] ctrl_run;
  logic            wire_idle;

  always_comb begin
    ctrl_run = ctrl_run_q;
    for (int l = 0; l < 8; l++) begin
      if (!xgmii_ctrl[l]) begin
        ctrl_run = '0;
      end else if (ctrl_run != '1) begin
        ctrl_run = ctrl_run + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_run_q <= '1;
    end else begin
      ctrl_run_q <= ctrl_run;
    end
  end

  assign wire_idle = !asm_busy_q && !grant.valid && !mac_start && (ctrl_run >= RunW'(13));

  // ---- Arm on an idle port ---------------------------------------------------
  // An arm taken in cycle 2 that found the port idle in cycle 0 starts in
  // cycle 4, in lane 0, and no other start comes between.
  logic       arm_idle;
  logic [3:0] idle_pipe_q;
  logic [1:0] start_hist_q;

  assign arm_idle = env_arm_valid && arm_ready && wire_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_pipe_q  <= '0;
      start_hist_q <= '0;
    end else begin
      idle_pipe_q[0] <= arm_idle;
      idle_pipe_q[1] <= idle_pipe_q[0];
      idle_pipe_q[2] <= idle_pipe_q[1] && ordtab_take;
      idle_pipe_q[3] <= idle_pipe_q[2];
      start_hist_q   <= {start_hist_q[0], mac_start};
    end
  end

  f_idle_start_cycle_4 :
  assert property (@(posedge clk)
    !rst_n || !idle_pipe_q[3] || (mac_start && !mac_start_lane4 && xgmii_ctrl[0]));

  f_idle_no_early_start :
  assert property (@(posedge clk)
    !rst_n || !idle_pipe_q[2] || !(mac_start || (|start_hist_q)));

  logic unused_harness;
  assign unused_harness = ^{refuse_valid, refuse, start_valid, start_report, status_valid,
                            status_report, host_grant, late_valid, late, go_valid, go,
                            ordtab_req, xgmii_data, mac_frame, mac_killed, mac_lane4};

endmodule
