// =============================================================================
// gy_session_apply.sv : Session stage 2, open, close and timer operations
// =============================================================================

module gy_session_apply
  import gy_pkg::*;
  import gy_session_pkg::*;
(
    input  gy_ss_ctl_t ctl_s2,
    input  gy_ss_ctl_t ctl_step_s2,
    input  gy_ss_dec_t dec_step_s2,
    input  gy_ss_act_t act_s2,
    output gy_ss_ctl_t ctl_next_s2,
    output gy_ss_dec_t dec_s2
);

  gy_ss_mode_e  mode_old;
  gy_ss_after_e logout_after;
  logic         go_close;
  logic         send_rst;
  logic         do_logout;
  logic         do_open;
  logic         lost;
  logic         rto_restart;
  logic         rto_explicit;
  logic         st_rearm;
  logic         rc_disarm;
  logic         rc_extend;
  logic         rc_cancel;

  assign mode_old     = act_s2.mode_old;
  assign logout_after = act_s2.logout_after;
  assign go_close     = act_s2.go_close;
  assign send_rst     = act_s2.send_rst;
  assign do_logout    = act_s2.do_logout;
  assign do_open      = act_s2.do_open;
  assign lost         = act_s2.lost;
  assign rto_restart  = act_s2.rto_restart;
  assign rto_explicit = act_s2.rto_explicit;
  assign st_rearm     = act_s2.st_rearm;
  assign rc_disarm    = act_s2.rc_disarm;
  assign rc_extend    = act_s2.rc_extend;
  assign rc_cancel    = act_s2.rc_cancel;

  gy_ss_ctl_t           next;
  gy_ss_dec_t           dec;
  gy_tcp_state_e        state_step;
  logic                 busy_next;
  logic                 wnd_zero_next;
  gy_ss_mode_e          mode_new;
  logic                 rc_start;
  logic          [16:0] rc_double;

  always_comb begin
    next          = ctl_step_s2;
    dec           = dec_step_s2;
    state_step    = act_s2.state_step;
    busy_next     = act_s2.busy_next;
    wnd_zero_next = act_s2.wnd_zero_next;
    mode_new      = GY_SS_MODE_OFF;
    rc_start      = 1'b0;
    rc_double     = {ctl_s2.cold.rc_wait_ms, 1'b0};

    // ---- Open ------------------------------------------------------------------
    if (do_open) begin
      state_step                  = GY_TCP_SYN_SENT;
      next.hot.ven_state          = GY_VEN_IDLE;
      next.hot.una                = ctl_s2.cold.iss;
      next.hot.nxt                = ctl_s2.cold.iss;
      next.hot.req                = '0;
      next.hot.req[GY_SS_REQ_SYN] = 1'b1;
      next.cold.wnd               = '0;
      next.cold.wl1               = ctl_s2.cold.iss;
      next.cold.wl2               = ctl_s2.cold.iss;
      next.cold.peer_wscale       = '0;
      next.cold.smss              = GY_SS_SMSS_MAX;
      next.cold.dupacks           = '0;
      next.cold.fast_rec          = 1'b0;
      next.cold.rto_rec           = 1'b0;
      next.cold.recover           = ctl_s2.cold.iss;
      next.cold.rtt_active        = 1'b0;
      next.cold.have_sample       = 1'b0;
      next.cold.retries           = '0;
      next.cold.ka_count          = '0;
      next.cold.after             = GY_SS_AFTER_NONE;
      busy_next                   = 1'b0;
      wnd_zero_next               = 1'b1;
      dec.cc_reset                = 1'b1;
      dec.rto_init                = 1'b1;
      dec.free                    = 1'b1;
      next.cold.rc_wait           = 1'b0;
      next.cold.rc_lost           = 1'b0;
      next.cold.fin_rtx           = 1'b0;
    end

    if (rc_disarm) begin
      next.cold.rc_armed = 1'b0;
    end

    next.hot.tcp_state = state_step;

    // ---- Logout ---------------------------------------------------------------
    if (do_logout) begin
      next.hot.ven_state                = GY_VEN_LOGOUT_SENT;
      next.hot.req[GY_SS_REQ_LOGIN]     = 1'b0;
      next.hot.req[GY_SS_REQ_HEARTBEAT] = 1'b0;
      next.hot.req[GY_SS_REQ_LOGOUT]    = 1'b1;
      next.cold.after                   = logout_after;
      dec.tmr_op[GY_SS_TMR_HB]          = GY_SS_TOP_DISARM;
      dec.tmr_op[GY_SS_TMR_SIL]         = GY_SS_TOP_ARM;
    end

    // ---- Close ----------------------------------------------------------------
    if (go_close) begin
      next.hot.tcp_state          = GY_TCP_CLOSED;
      next.hot.ven_state          = GY_VEN_IDLE;
      next.hot.una                = next.hot.nxt;
      next.hot.req                = '0;
      next.hot.req[GY_SS_REQ_RST] = send_rst;
      next.cold.fast_rec          = 1'b0;
      next.cold.rto_rec           = 1'b0;
      next.cold.dupacks           = '0;
      next.cold.rtt_active        = 1'b0;
      next.cold.retries           = '0;
      next.cold.ka_count          = '0;
      next.cold.after             = GY_SS_AFTER_NONE;
      next.cold.fin_rtx           = 1'b0;
      dec.free                    = 1'b1;
      dec.tcprx_reset             = 1'b1;
      dec.cc_reset                = 1'b1;
      dec.sample                  = 1'b0;
      dec.rtx_eval                = 1'b0;
      dec.rto_backoff             = 1'b0;
      dec.rto_restore             = 1'b0;
      dec.sweep                   = 1'b0;
      for (int t = 0; t < GY_SS_TIMERS; t++) begin
        dec.tmr_op[t] = GY_SS_TOP_DISARM;
      end

      // Reconnect wait
      rc_start = next.cold.rc_armed && (next.cold.rc_lost || lost) && (next.cold.rc_first_ms != '0);
      next.cold.rc_lost = 1'b0;
      if (rc_start) begin
        next.cold.rc_wait = 1'b1;
        next.cold.iss = ctl_s2.cold.iss + GY_SS_ISS_STEP;
        next.cold.rc_wait_ms     = (ctl_s2.cold.rc_wait_ms == '0) ? next.cold.rc_first_ms
                                 : (rc_double > 17'(next.cold.rc_max_ms)) ? next.cold.rc_max_ms
                                 : rc_double[15:0];
        dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_ARM;
        dec.st_mode = GY_SS_ST_RECONNECT;
      end
    end else begin
      // Retransmission or persist timer follows what is outstanding
      mode_new = gy_ss_rto_mode(next.hot.tcp_state, busy_next, wnd_zero_next);
      if (!rto_explicit) begin
        if (mode_new == GY_SS_MODE_OFF) begin
          if (mode_old != GY_SS_MODE_OFF) begin
            dec.tmr_op[GY_SS_TMR_RTO] = GY_SS_TOP_DISARM;
          end
        end else if ((mode_new != mode_old) || rto_restart) begin
          dec.tmr_op[GY_SS_TMR_RTO] = GY_SS_TOP_ARM;
        end
      end

      // State timer follows the TCP state
      if ((next.hot.tcp_state != ctl_s2.hot.tcp_state) || st_rearm) begin
        unique case (next.hot.tcp_state)
          GY_TCP_TIME_WAIT: begin
            dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_ARM;
            dec.st_mode              = GY_SS_ST_TIME_WAIT;
          end
          GY_TCP_FIN_WAIT_2: begin
            dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_ARM;
            dec.st_mode              = GY_SS_ST_FIN_WAIT_2;
          end
          GY_TCP_ESTABLISHED: begin
            dec.tmr_op[GY_SS_TMR_ST] = ((next.cold.hb_ms != '0) || (next.cold.ka_ms != '0))
                                     ? GY_SS_TOP_ARM : GY_SS_TOP_DISARM;
            dec.st_mode = GY_SS_ST_KEEPALIVE;
          end
          default: dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_DISARM;
        endcase
      end

      // Reconnect wait extended or ended
      if (rc_extend) begin
        dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_ARM;
        dec.st_mode              = GY_SS_ST_EXTEND;
      end
      if (rc_cancel) begin
        next.cold.rc_wait        = 1'b0;
        dec.tmr_op[GY_SS_TMR_ST] = GY_SS_TOP_DISARM;
      end

      // A zero interval disables the venue timers
      if ((dec.tmr_op[GY_SS_TMR_HB] == GY_SS_TOP_ARM) && (next.cold.hb_ms == '0)) begin
        dec.tmr_op[GY_SS_TMR_HB] = GY_SS_TOP_DISARM;
      end
      if ((dec.tmr_op[GY_SS_TMR_SIL] == GY_SS_TOP_ARM) && (next.cold.sil_ms == '0)) begin
        dec.tmr_op[GY_SS_TMR_SIL] = GY_SS_TOP_DISARM;
      end
    end

    // ---- Timer epochs ----------------------------------------------------------
    for (int t = 0; t < GY_SS_TIMERS; t++) begin
      if (dec.tmr_op[t] != GY_SS_TOP_KEEP) begin
        next.cold.epoch[t] = ctl_s2.cold.epoch[t] + 1'b1;
      end
    end

    dec.csr_event = (next.hot.tcp_state != ctl_s2.hot.tcp_state) || (next.hot.ven_state != ctl_s2.hot.ven_state)
                 || (gy_ss_arm_ok(next) != gy_ss_arm_ok(ctl_s2)) ||
        (next.cold.rc_wait != ctl_s2.cold.rc_wait);
  end

  assign ctl_next_s2 = next;
  assign dec_s2      = dec;

endmodule
