// =============================================================================
// gy_session.sv : TCP and venue session state, event pipeline, timers
// =============================================================================

module gy_session
  import gy_pkg::*;
  import gy_session_pkg::*;
#(
    parameter  int unsigned PORTS    = 2,
    parameter  int unsigned SESSIONS = 64,
    localparam int unsigned INDEX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Configuration -----------------------------------------------------------
    input  gy_sess_cfg_wr_t csr_session_cfg,
    input  gy_sess_tmr_t    csr_session_tmr,
    input  gy_sess_cmd_t    csr_session_cmd,
    output logic            session_csr_cfg_done,
    output logic            session_csr_event_valid,
    output gy_sess_t        session_csr_event_session,

    // ---- Hot fields ----------------------------------------------------------------
    output gy_sess_hot_t [SESSIONS-1:0] session_hot,
    output logic         [SESSIONS-1:0] session_csr_wait,

    // ---- Receive side --------------------------------------------------------------
    input  gy_rx_seg_t       [PORTS-1:0] tcprx_session_seg,
    input  gy_frame_commit_t [PORTS-1:0] frame_session_commit,
    input  logic             [PORTS-1:0] frame_session_rec_valid,
    input  gy_vrec_t         [PORTS-1:0] frame_session_rec,
    output logic             [PORTS-1:0] session_frame_rec_ready,

    // ---- Transmit side -------------------------------------------------------------
    input  gy_tx_commit_t [   PORTS-1:0] txspec_commit,
    output logic          [SESSIONS-1:0] session_txsched_req_valid,
    output gy_txk_e       [SESSIONS-1:0] session_txsched_req_kind,
    output logic                         session_tcprx_reset_valid,
    output gy_sess_t                     session_tcprx_reset_session,
    output gy_rtx_cmd_t                  session_rtx_cmd,
    input  logic                         rtx_session_cmd_ready,
    output gy_rtx_free_t                 session_rtx_free,

    // ---- Order table ---------------------------------------------------------------
    output gy_ot_sweep_t session_ordtab_sweep,
    input  logic         ordtab_session_sweep_done_valid,
    input  gy_sess_t     ordtab_session_sweep_done_session,

    // ---- Time and start-up ---------------------------------------------------------
    input  logic time_us_tick,
    input  logic time_ms_tick,
    output logic session_init_done
);

  // Session numbers above the build's count never arrive (bound checker), so
  // the upper bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] index_of(input gy_sess_t session);
    return INDEX_W'(session);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Time bases ------------------------------------------------------------

  gy_ss_us_t now_us;
  gy_ss_ms_t now_ms;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_us <= '0;
    end else if (time_us_tick) begin
      now_us <= now_us + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_ms <= '0;
    end else if (time_ms_tick) begin
      now_ms <= now_ms + 1'b1;
    end
  end

  // ---- Context clear after reset ---------------------------------------------

  logic               init_valid;
  logic [INDEX_W-1:0] init_index;

  assign init_valid = !session_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index        <= '0;
      session_init_done <= 1'b0;
    end else if (init_valid) begin
      init_index        <= init_index + 1'b1;
      session_init_done <= (32'(init_index) == SESSIONS - 1);
    end
  end

  gy_ss_ram_t ram_default;

  always_comb begin
    ram_default                  = '0;
    ram_default.cold.rto_min_us  = GY_SS_RTO_FLOOR_US;
    ram_default.cold.retry_limit = GY_SS_RETRY_DEFAULT;
    ram_default.cold.smss        = GY_SS_SMSS_MAX;
    ram_default.cold.fw2_ms      = GY_SS_FIN_WAIT_2_MS;
    ram_default.cold.tw_ms       = GY_SS_TIME_WAIT_MS;
    ram_default.cong.ssthresh    = GY_SS_SSTHRESH_MAX;
    ram_default.rto.rto_us       = GY_SS_RTO_FLOOR_US;
  end

  // ---- Pending flags and timers ----------------------------------------------

  logic                                                   flag_in_valid;
  gy_ss_ev_t                                              flag_in_ev;
  logic                                                   flag_in_take;
  logic                                                   timer_flag_post_valid;
  logic         [     INDEX_W-1:0]                        timer_flag_post_index;
  logic         [GY_SS_TIMERS-1:0]                        timer_flag_post_mask;
  gy_ss_epoch_t [GY_SS_TIMERS-1:0]                        timer_flag_post_epoch;

  logic                                                   fb_rtx_valid_s7;
  logic                                                   fb_cmd_retry_s7;
  logic                                                   fb_err_post_s7;
  logic                                                   fb_closed_s7;
  logic                                                   fb_cfg_done_s7;
  logic                                                   fb_cfg_retry_s7;
  logic         [GY_SS_TIMERS-1:0]                        fb_tmr_write_s7;

  // ---- Event queues and arbiter ----------------------------------------------

  logic                                                   in_pipe_valid;
  gy_ss_ev_t                                              in_pipe_ev;
  logic         [       PORTS-1:0]                        seg_overflow;
  logic         [       PORTS-1:0]                        txc_overflow;
  logic         [       PORTS-1:0]                        frc_overflow;
  logic                                                   unused_overflow;

  logic         [       PORTS-1:0][GY_SS_SEG_COUNT_W-1:0] seg_count;
  logic         [       PORTS-1:0][GY_SS_TXC_COUNT_W-1:0] txc_count;
  logic         [       PORTS-1:0][GY_SS_FRC_COUNT_W-1:0] frc_count;

  // Watched by the bound checker
  assign unused_overflow = ^{seg_overflow, txc_overflow, frc_overflow, seg_count, txc_count,
                             frc_count};

  gy_session_in #(
      .PORTS    (PORTS),
      .SEG_DEPTH(GY_SS_SEG_DEPTH),
      .TXC_DEPTH(GY_SS_TXC_DEPTH),
      .FRC_DEPTH(GY_SS_FRC_DEPTH)
  ) u_in (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .issue_enable           (session_init_done),
      .tcprx_session_seg      (tcprx_session_seg),
      .txspec_commit          (txspec_commit),
      .frame_session_commit   (frame_session_commit),
      .frame_session_rec_valid(frame_session_rec_valid),
      .frame_session_rec      (frame_session_rec),
      .session_frame_rec_ready(session_frame_rec_ready),
      .flag_in_valid          (flag_in_valid),
      .flag_in_ev             (flag_in_ev),
      .flag_in_take           (flag_in_take),
      .in_pipe_valid          (in_pipe_valid),
      .in_pipe_ev             (in_pipe_ev),
      .seg_overflow           (seg_overflow),
      .txc_overflow           (txc_overflow),
      .frc_overflow           (frc_overflow),
      .seg_count              (seg_count),
      .txc_count              (txc_count),
      .frc_count              (frc_count)
  );

  // ---- Pipeline registers ------------------------------------------------------
  // s1 read, s2 control group, s3 SRTT, s4 congestion group, s5 sums,
  // s6 timeout group, s7 write, s8 written last cycle (forwarding only)

  localparam int unsigned Stages = 8;

  logic         [Stages:1] vld;
  gy_ss_stage_t            pipe_s1;
  gy_ss_stage_t            pipe_s2;
  gy_ss_stage_t            pipe_s3;
  gy_ss_stage_t            pipe_s4;
  gy_ss_stage_t            pipe_s5;
  gy_ss_stage_t            pipe_s6;
  gy_ss_stage_t            pipe_s7;
  gy_ss_stage_t            pipe_s8;
  gy_ss_stage_t            next_s1;
  gy_ss_stage_t            next_s2;
  gy_ss_stage_t            next_s3;
  gy_ss_stage_t            next_s4;
  gy_ss_stage_t            next_s5;
  gy_ss_stage_t            next_s6;
  gy_ss_stage_t            next_s7;

  logic                    unused_s8;

  // Stage 8 only forwards the context groups
  assign unused_s8 = ^{pipe_s8.adj, pipe_s8.ev, pipe_s8.dec, pipe_s8.calc};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld <= '0;
    end else begin
      vld <= {vld[Stages-1:1], in_pipe_valid};
    end
  end

  always_ff @(posedge clk) begin
    pipe_s1 <= next_s1;
    pipe_s2 <= next_s2;
    pipe_s3 <= next_s3;
    pipe_s4 <= next_s4;
    pipe_s5 <= next_s5;
    pipe_s6 <= next_s6;
    pipe_s7 <= next_s7;
    pipe_s8 <= pipe_s7;
  end

  always_comb begin
    next_s1         = '0;
    next_s1.session = in_pipe_ev.session;
    next_s1.ev      = in_pipe_ev;
  end

  // ---- Context RAM -------------------------------------------------------------

  logic                     ram_we;
  logic       [INDEX_W-1:0] ram_waddr;
  gy_ss_ram_t               ram_wdata;
  gy_ss_ram_t               ram_rdata;

  // Reads of a word written in the same cycle return the old word. The s7
  // and s8 forwards replace it. The word is split in two arrays so that the
  // small build keeps both in flops.
  localparam int unsigned CtxW = $bits(gy_ss_ram_t);
  localparam int unsigned CtxLowW = 512;

  gy_ram_1r1w #(
      .WIDTH          (CtxLowW),
      .DEPTH          (SESSIONS),
      .ALLOW_COLLISION(1'b1)
  ) u_ctx_ram (
      .clk  (clk),
      .re   (in_pipe_valid),
      .raddr(index_of(in_pipe_ev.session)),
      .rdata(ram_rdata[CtxLowW-1:0]),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata[CtxLowW-1:0])
  );

  gy_ram_1r1w #(
      .WIDTH          (CtxW - CtxLowW),
      .DEPTH          (SESSIONS),
      .ALLOW_COLLISION(1'b1)
  ) u_ctx_ext_ram (
      .clk  (clk),
      .re   (in_pipe_valid),
      .raddr(index_of(in_pipe_ev.session)),
      .rdata(ram_rdata[CtxW-1:CtxLowW]),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata[CtxW-1:CtxLowW])
  );

  // ---- Hot flops -----------------------------------------------------------------

  gy_ss_req_t [SESSIONS-1:0] req_q;

  // ---- Session matches -------------------------------------------------------------

  function automatic logic same(input logic valid_a, input gy_sess_t session_a, input logic valid_b,
                                input gy_sess_t session_b);
    return valid_a && valid_b && (session_a == session_b);
  endfunction

  // ---- s1: context read and forwarding ---------------------------------------------
  // A group is final in every stage after its home stage, so the youngest
  // such copy of the session replaces the RAM and flop values.

  gy_sess_hot_t hot_read_s1;
  gy_ss_ctl_t   ctl_read_s1;
  logic         unused_hot_read;

  // Derived fields are recomputed by every event
  assign unused_hot_read = ^{hot_read_s1.arm_ok, hot_read_s1.send_limit};

  always_comb begin
    hot_read_s1               = session_hot[index_of(pipe_s1.session)];
    ctl_read_s1.hot.tcp_state = hot_read_s1.tcp_state;
    ctl_read_s1.hot.ven_state = hot_read_s1.ven_state;
    ctl_read_s1.hot.port      = hot_read_s1.port;
    ctl_read_s1.hot.una       = hot_read_s1.snd_una;
    ctl_read_s1.hot.nxt       = hot_read_s1.snd_nxt;
    ctl_read_s1.hot.out_vseq  = hot_read_s1.out_vseq;
    ctl_read_s1.hot.in_vseq   = hot_read_s1.in_vseq;
    ctl_read_s1.hot.req       = req_q[index_of(pipe_s1.session)];
    ctl_read_s1.cold          = ram_rdata.cold;

    next_s2                   = pipe_s1;
    next_s2.adj               = same(vld[1], pipe_s1.session, vld[2], pipe_s2.session);
    next_s2.ctl               = ctl_read_s1;
    next_s2.srtt8             = ram_rdata.srtt8;
    next_s2.cong              = ram_rdata.cong;
    next_s2.rto               = ram_rdata.rto;

    // Oldest first, so that the youngest match is applied last
    if (same(vld[1], pipe_s1.session, vld[8], pipe_s8.session)) begin
      next_s2.ctl   = pipe_s8.ctl;
      next_s2.srtt8 = pipe_s8.srtt8;
      next_s2.cong  = pipe_s8.cong;
      next_s2.rto   = pipe_s8.rto;
    end
    if (same(vld[1], pipe_s1.session, vld[7], pipe_s7.session)) begin
      next_s2.ctl   = pipe_s7.ctl;
      next_s2.srtt8 = pipe_s7.srtt8;
      next_s2.cong  = pipe_s7.cong;
      next_s2.rto   = pipe_s7.rto;
    end
    if (same(vld[1], pipe_s1.session, vld[6], pipe_s6.session)) begin
      next_s2.ctl   = pipe_s6.ctl;
      next_s2.srtt8 = pipe_s6.srtt8;
      next_s2.cong  = pipe_s6.cong;
    end
    if (same(vld[1], pipe_s1.session, vld[5], pipe_s5.session)) begin
      next_s2.ctl   = pipe_s5.ctl;
      next_s2.srtt8 = pipe_s5.srtt8;
      next_s2.cong  = pipe_s5.cong;
    end
    if (same(vld[1], pipe_s1.session, vld[4], pipe_s4.session)) begin
      next_s2.ctl   = pipe_s4.ctl;
      next_s2.srtt8 = pipe_s4.srtt8;
    end
    if (same(vld[1], pipe_s1.session, vld[3], pipe_s3.session)) begin
      next_s2.ctl = pipe_s3.ctl;
    end
  end

  // ---- s2: control group ---------------------------------------------------------

  gy_ss_cmp_t cmp_s2;
  gy_ss_ctl_t ctl_next_s2;
  gy_ss_dec_t dec_s2;

  gy_session_cmp u_cmp (
      .ev_s2     (pipe_s2.ev),
      .ctl_own_s2(pipe_s2.ctl),
      .ctl_fwd_s2(pipe_s3.ctl),
      .adj_s2    (pipe_s2.adj),
      .now_us    (now_us),
      .cmp_s2    (cmp_s2)
  );

  gy_session_ctl u_ctl (
      .ev_s2      (pipe_s2.ev),
      .ctl_own_s2 (pipe_s2.ctl),
      .ctl_fwd_s2 (pipe_s3.ctl),
      .adj_s2     (pipe_s2.adj),
      .cmp_s2     (cmp_s2),
      .now_us     (now_us),
      .ctl_next_s2(ctl_next_s2),
      .dec_s2     (dec_s2)
  );

  // ---- s2: lapsed requests ------------------------------------------------------
  // A received segment that rewrites the state timer restarts the keepalive
  // time, which makes a keepalive still waiting to be sent stale.

  gy_ss_ctl_t ctl_kept_s2;
  logic       ka_restart_s2;

  assign ka_restart_s2 = (pipe_s2.ev.kind == GY_SS_EV_SEG)
                      && (dec_s2.tmr_op[GY_SS_TMR_ST] != GY_SS_TOP_KEEP);

  always_comb begin
    ctl_kept_s2         = ctl_next_s2;
    ctl_kept_s2.hot.req = gy_ss_req_kept(ctl_next_s2, ka_restart_s2);
  end

  // ---- s3 to s6: arithmetic groups ---------------------------------------------

  gy_ss_srtt_t    srtt_in_s3;
  gy_ss_srtt_t    srtt_next_s3;
  gy_ss_calc_t    calc_next_s3;
  gy_ss_cong_t    cong_in_s4;
  gy_ss_cong_t    cong_next_s4;
  gy_ss_calc_t    calc_next_s5;
  gy_ss_rto_grp_t rto_in_s6;
  gy_ss_rto_grp_t rto_next_s6;
  gy_ss_calc_t    calc_next_s6;

  assign srtt_in_s3 = pipe_s3.adj ? pipe_s4.srtt8 : pipe_s3.srtt8;
  assign cong_in_s4 = pipe_s4.adj ? pipe_s5.cong : pipe_s4.cong;
  assign rto_in_s6  = pipe_s6.adj ? pipe_s7.rto : pipe_s6.rto;

  gy_session_calc u_calc (
      .now_ms      (now_ms),
      .ctl_s3      (pipe_s3.ctl),
      .dec_s3      (pipe_s3.dec),
      .srtt_s3     (srtt_in_s3),
      .srtt_next_s3(srtt_next_s3),
      .calc_next_s3(calc_next_s3),
      .ctl_s4      (pipe_s4.ctl),
      .dec_s4      (pipe_s4.dec),
      .calc_s4     (pipe_s4.calc),
      .cong_s4     (cong_in_s4),
      .cong_next_s4(cong_next_s4),
      .ctl_s5      (pipe_s5.ctl),
      .dec_s5      (pipe_s5.dec),
      .calc_s5     (pipe_s5.calc),
      .srtt_s5     (pipe_s5.srtt8),
      .cong_s5     (pipe_s5.cong),
      .calc_next_s5(calc_next_s5),
      .ctl_s6      (pipe_s6.ctl),
      .dec_s6      (pipe_s6.dec),
      .calc_s6     (pipe_s6.calc),
      .rto_s6      (rto_in_s6),
      .rto_next_s6 (rto_next_s6),
      .calc_next_s6(calc_next_s6)
  );

  // ---- Stage advance with forwarding --------------------------------------------
  // A group that is not final yet in a stage takes the copy of an older event
  // of the session that has just passed the group's home stage.

  always_comb begin
    next_s3     = pipe_s2;
    next_s3.ctl = ctl_kept_s2;
    next_s3.dec = dec_s2;
    if (same(vld[2], pipe_s2.session, vld[4], pipe_s4.session)) begin
      next_s3.srtt8 = pipe_s4.srtt8;
    end
    if (same(vld[2], pipe_s2.session, vld[5], pipe_s5.session)) begin
      next_s3.cong = pipe_s5.cong;
    end
    if (same(vld[2], pipe_s2.session, vld[7], pipe_s7.session)) begin
      next_s3.rto = pipe_s7.rto;
    end

    next_s4       = pipe_s3;
    next_s4.srtt8 = srtt_next_s3;
    next_s4.calc  = calc_next_s3;
    if (same(vld[3], pipe_s3.session, vld[5], pipe_s5.session)) begin
      next_s4.cong = pipe_s5.cong;
    end
    if (same(vld[3], pipe_s3.session, vld[7], pipe_s7.session)) begin
      next_s4.rto = pipe_s7.rto;
    end

    next_s5      = pipe_s4;
    next_s5.cong = cong_next_s4;
    if (same(vld[4], pipe_s4.session, vld[7], pipe_s7.session)) begin
      next_s5.rto = pipe_s7.rto;
    end

    next_s6      = pipe_s5;
    next_s6.calc = calc_next_s5;
    if (same(vld[5], pipe_s5.session, vld[7], pipe_s7.session)) begin
      next_s6.rto = pipe_s7.rto;
    end

    next_s7      = pipe_s6;
    next_s7.rto  = rto_next_s6;
    next_s7.calc = calc_next_s6;
  end

  // ---- s7: write back ------------------------------------------------------------

  logic                         write_s7;
  logic      [     INDEX_W-1:0] index_s7;
  gy_ss_req_t                   offer_s7;
  gy_ss_us_t                    dl_us_s7;
  gy_ss_ms_t [GY_SS_TIMERS-1:1] dl_ms_s7;

  assign write_s7 = vld[7];
  assign index_s7 = index_of(pipe_s7.session);
  assign dl_us_s7 = now_us + GY_SS_US_W'(pipe_s7.rto.rto_us);
  assign dl_ms_s7[GY_SS_TMR_HB] = pipe_s7.calc.dl_hb;
  assign dl_ms_s7[GY_SS_TMR_SIL] = pipe_s7.calc.dl_sil;
  assign dl_ms_s7[GY_SS_TMR_ST] = pipe_s7.calc.dl_st;

  // The send limit and SND.NXT that gy_txsched checks change only here, so
  // the offer made with them holds until the next write of the session.
  assign offer_s7 = gy_ss_req_ready(pipe_s7.ctl.hot.req, pipe_s7.ctl.hot.nxt,
                                    pipe_s7.calc.send_limit);

  always_comb begin
    ram_we    = init_valid || write_s7;
    ram_waddr = init_valid ? init_index : index_s7;
    ram_wdata = ram_default;
    if (!init_valid) begin
      ram_wdata.cold  = pipe_s7.ctl.cold;
      ram_wdata.srtt8 = pipe_s7.srtt8;
      ram_wdata.cong  = pipe_s7.cong;
      ram_wdata.rto   = pipe_s7.rto;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        session_hot[s]               <= '0;
        session_hot[s].tcp_state     <= GY_TCP_CLOSED;
        session_hot[s].ven_state     <= GY_VEN_IDLE;
        req_q[s]                     <= '0;
        session_csr_wait[s]          <= 1'b0;
        session_txsched_req_valid[s] <= 1'b0;
        session_txsched_req_kind[s]  <= GY_TXK_KEEPALIVE;
      end
    end else if (write_s7) begin
      session_hot[index_s7].tcp_state     <= pipe_s7.ctl.hot.tcp_state;
      session_hot[index_s7].ven_state     <= pipe_s7.ctl.hot.ven_state;
      session_hot[index_s7].port          <= pipe_s7.ctl.hot.port;
      session_hot[index_s7].arm_ok        <= pipe_s7.calc.arm_ok;
      session_hot[index_s7].snd_una       <= pipe_s7.ctl.hot.una;
      session_hot[index_s7].snd_nxt       <= pipe_s7.ctl.hot.nxt;
      session_hot[index_s7].send_limit    <= pipe_s7.calc.send_limit;
      session_hot[index_s7].out_vseq      <= pipe_s7.ctl.hot.out_vseq;
      session_hot[index_s7].in_vseq       <= pipe_s7.ctl.hot.in_vseq;
      req_q[index_s7]                     <= pipe_s7.ctl.hot.req;
      session_csr_wait[index_s7]          <= pipe_s7.ctl.cold.rc_wait;
      session_txsched_req_valid[index_s7] <= (offer_s7 != '0);
      session_txsched_req_kind[index_s7]  <= gy_ss_req_pick(offer_s7);
    end
  end

  // ---- Retransmit command --------------------------------------------------------
  // A command that meets a full output register is flagged and recomputed
  // from SND.UNA by a later event of the session.

  logic rtx_issue_s7;
  logic rtx_slot_free;

  assign rtx_issue_s7  = write_s7 && pipe_s7.calc.rtx_valid;
  assign rtx_slot_free = !session_rtx_cmd.valid || rtx_session_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_rtx_cmd <= '0;
    end else if (rtx_issue_s7 && rtx_slot_free) begin
      session_rtx_cmd.valid   <= 1'b1;
      session_rtx_cmd.session <= pipe_s7.session;
      session_rtx_cmd.start   <= pipe_s7.calc.rtx_start;
      session_rtx_cmd.stop    <= pipe_s7.calc.rtx_stop;
    end else if (rtx_session_cmd_ready) begin
      session_rtx_cmd.valid <= 1'b0;
    end
  end

  // ---- Pulses ----------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_rtx_free            <= '0;
      session_ordtab_sweep        <= '0;
      session_tcprx_reset_valid   <= 1'b0;
      session_tcprx_reset_session <= '0;
      session_csr_event_valid     <= 1'b0;
      session_csr_event_session   <= '0;
      session_csr_cfg_done        <= 1'b0;
    end else begin
      session_rtx_free.valid       <= write_s7 && pipe_s7.dec.free;
      session_rtx_free.session     <= pipe_s7.session;
      session_rtx_free.snd_una     <= pipe_s7.ctl.hot.una;
      session_ordtab_sweep.valid   <= write_s7 && pipe_s7.dec.sweep;
      session_ordtab_sweep.session <= pipe_s7.session;
      session_ordtab_sweep.vseq    <= pipe_s7.ctl.hot.out_vseq;
      session_tcprx_reset_valid    <= write_s7 && pipe_s7.dec.tcprx_reset;
      session_tcprx_reset_session  <= pipe_s7.session;
      session_csr_event_valid      <= write_s7 && pipe_s7.dec.csr_event;
      session_csr_event_session    <= pipe_s7.session;
      session_csr_cfg_done         <= write_s7 && pipe_s7.dec.cfg_done;
    end
  end

  // ---- Feedback to the flags -------------------------------------------------------

  assign fb_rtx_valid_s7 = rtx_issue_s7 && !rtx_slot_free;
  assign fb_cmd_retry_s7 = write_s7 && pipe_s7.dec.cmd_retry;
  assign fb_err_post_s7  = write_s7 && pipe_s7.dec.err_post;
  assign fb_closed_s7    = write_s7 && pipe_s7.dec.tcprx_reset;
  assign fb_cfg_done_s7  = write_s7 && pipe_s7.dec.cfg_done;
  assign fb_cfg_retry_s7 = write_s7 && pipe_s7.dec.cfg_retry;

  always_comb begin
    for (int t = 0; t < GY_SS_TIMERS; t++) begin
      fb_tmr_write_s7[t] = write_s7 && (pipe_s7.dec.tmr_op[t] != GY_SS_TOP_KEEP);
    end
  end

  gy_session_flag #(
      .SESSIONS(SESSIONS)
  ) u_flag (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .csr_session_cmd                  (csr_session_cmd),
      .csr_session_cfg                  (csr_session_cfg),
      .csr_session_tmr                  (csr_session_tmr),
      .ordtab_session_sweep_done_valid  (ordtab_session_sweep_done_valid),
      .ordtab_session_sweep_done_session(ordtab_session_sweep_done_session),
      .timer_flag_post_valid            (timer_flag_post_valid),
      .timer_flag_post_index            (timer_flag_post_index),
      .timer_flag_post_mask             (timer_flag_post_mask),
      .timer_flag_post_epoch            (timer_flag_post_epoch),
      .fb_rtx_valid_s7                  (fb_rtx_valid_s7),
      .rtx_cmd_held                     (session_rtx_cmd.valid),
      .fb_cmd_retry_s7                  (fb_cmd_retry_s7),
      .fb_cmd_s7                        (pipe_s7.dec.cmd),
      .fb_err_post_s7                   (fb_err_post_s7),
      .fb_closed_s7                     (fb_closed_s7),
      .fb_cfg_done_s7                   (fb_cfg_done_s7),
      .fb_cfg_retry_s7                  (fb_cfg_retry_s7),
      .fb_tmr_write_s7                  (fb_tmr_write_s7),
      .fb_index_s7                      (index_s7),
      .flag_in_valid                    (flag_in_valid),
      .flag_in_ev                       (flag_in_ev),
      .flag_in_take                     (flag_in_take)
  );

  gy_session_timer #(
      .SESSIONS(SESSIONS)
  ) u_timer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .now_us               (now_us),
      .now_ms               (now_ms),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .wr_valid_s7          (write_s7),
      .wr_index_s7          (index_s7),
      .wr_op_s7             (pipe_s7.dec.tmr_op),
      .wr_epoch_s7          (pipe_s7.ctl.cold.epoch),
      .wr_dl_us_s7          (dl_us_s7),
      .wr_dl_ms_s7          (dl_ms_s7),
      .timer_flag_post_valid(timer_flag_post_valid),
      .timer_flag_post_index(timer_flag_post_index),
      .timer_flag_post_mask (timer_flag_post_mask),
      .timer_flag_post_epoch(timer_flag_post_epoch)
  );

endmodule
