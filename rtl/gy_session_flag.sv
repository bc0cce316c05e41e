// =============================================================================
// gy_session_flag.sv : Per-session pending flags for low-rate session events
// =============================================================================

module gy_session_flag
  import gy_pkg::*;
  import gy_session_pkg::*;
#(
    parameter  int unsigned SESSIONS = 64,
    localparam int unsigned INDEX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Sources -----------------------------------------------------------------
    input gy_sess_cmd_t                       csr_session_cmd,
    input gy_sess_cfg_wr_t                    csr_session_cfg,
    input gy_sess_tmr_t                       csr_session_tmr,
    input logic                               ordtab_session_sweep_done_valid,
    input gy_sess_t                           ordtab_session_sweep_done_session,
    input logic                               timer_flag_post_valid,
    input logic            [     INDEX_W-1:0] timer_flag_post_index,
    input logic            [GY_SS_TIMERS-1:0] timer_flag_post_mask,
    input gy_ss_epoch_t    [GY_SS_TIMERS-1:0] timer_flag_post_epoch,

    // ---- Results from stage 7 ----------------------------------------------------
    input logic                        fb_rtx_valid_s7,
    input logic                        rtx_cmd_held,
    input logic                        fb_cmd_retry_s7,
    input gy_scmd_e                    fb_cmd_s7,
    input logic                        fb_err_post_s7,
    input logic                        fb_closed_s7,
    input logic                        fb_cfg_done_s7,
    input logic                        fb_cfg_retry_s7,
    input logic     [GY_SS_TIMERS-1:0] fb_tmr_write_s7,
    input logic     [     INDEX_W-1:0] fb_index_s7,

    // ---- Candidate event ---------------------------------------------------------
    output logic      flag_in_valid,
    output gy_ss_ev_t flag_in_ev,
    input  logic      flag_in_take
);

  typedef enum logic [2:0] {
    PickCmd,
    PickErr,
    PickCfg,
    PickSwd,
    PickTmr,
    PickRtx
  } pick_e;

  // ---- Flags -------------------------------------------------------------------

  logic         [SESSIONS-1:0]                   cmd_pend_q;
  gy_scmd_e     [SESSIONS-1:0]                   cmd_val_q;
  logic         [SESSIONS-1:0]                   cmd_again_q;
  logic         [SESSIONS-1:0]                   err_pend_q;
  logic         [SESSIONS-1:0]                   swd_pend_q;
  logic         [SESSIONS-1:0]                   rtx_pend_q;
  logic         [SESSIONS-1:0][GY_SS_TIMERS-1:0] tmr_pend_q;
  gy_ss_epoch_t [SESSIONS-1:0][GY_SS_TIMERS-1:0] tmr_epoch_q;

  logic                                          cfg_valid_q;
  logic                                          cfg_busy_q;
  logic         [ INDEX_W-1:0]                   cfg_index_q;
  gy_ss_cfg_t                                    cfg_q;

  // ---- Pick ----------------------------------------------------------------------
  // A session is picked in one cycle and its flag loaded into the candidate
  // register in the next, which keeps the 64-way search apart from the flag
  // clear. The session held in the pick register is left out of the search.

  logic         [SESSIONS-1:0]                   cfg_ready;
  logic         [SESSIONS-1:0]                   any_flag;
  logic         [SESSIONS-1:0]                   upper_flag;
  logic         [ INDEX_W-1:0]                   rr_index_q;
  logic                                          pick_found;
  logic         [ INDEX_W-1:0]                   pick_index;
  pick_e                                         pick_kind;
  gy_ss_tmr_e                                    pick_timer;

  logic                                          pick_valid_q;
  logic         [SESSIONS-1:0]                   pick_one_q;
  logic         [ INDEX_W-1:0]                   pick_index_q;
  pick_e                                         pick_kind_q;
  gy_ss_tmr_e                                    pick_timer_q;
  logic                                          still_set;
  logic                                          load;
  logic                                          consume;
  logic                                          advance;

  // A retransmission waits until the command register is empty, so that it
  // does not cycle through the pipeline while gy_rtx is busy
  logic         [SESSIONS-1:0]                   rtx_ready;

  assign rtx_ready = rtx_cmd_held ? '0 : rtx_pend_q;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      cfg_ready[s] = cfg_valid_q && !cfg_busy_q && (32'(cfg_index_q) == s);
      any_flag[s]   = (cmd_pend_q[s] || err_pend_q[s] || cfg_ready[s] || swd_pend_q[s]
                       || rtx_ready[s] || (tmr_pend_q[s] != '0))
                   && !(pick_valid_q && pick_one_q[s]);
      upper_flag[s] = any_flag[s] && (s >= 32'(rr_index_q));
    end
  end

  // Lowest set bit through a log-depth prefix OR, so that 64 sessions do not
  // become a 64-deep priority chain
  function automatic logic [SESSIONS-1:0] lowest_one(input logic [SESSIONS-1:0] flags);
    logic [SESSIONS-1:0] seen;
    seen = flags;
    for (int step = 1; step < SESSIONS; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return flags & ~(seen << 1);
  endfunction

  function automatic logic [INDEX_W-1:0] encode(input logic [SESSIONS-1:0] one_hot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      index = index | (one_hot[s] ? INDEX_W'(s) : '0);
    end
    return index;
  endfunction

  // Round robin over sessions: first flagged session at or after the pointer
  logic       [SESSIONS-1:0] upper_one;
  logic       [SESSIONS-1:0] any_one;
  logic       [SESSIONS-1:0] pick_one;
  pick_e                     session_kind [SESSIONS];
  gy_ss_tmr_e                session_timer[SESSIONS];

  assign upper_one  = lowest_one(upper_flag);
  assign any_one    = lowest_one(any_flag);
  assign pick_one   = (upper_flag != '0) ? upper_one : any_one;
  assign pick_found = (any_flag != '0);
  assign pick_index = encode(pick_one);

  // Highest-priority flag of every session, then the picked one by AND-OR
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      session_timer[s] = GY_SS_TMR_RTO;
      if (cmd_pend_q[s]) begin
        session_kind[s] = PickCmd;
      end else if (err_pend_q[s]) begin
        session_kind[s] = PickErr;
      end else if (cfg_ready[s]) begin
        session_kind[s] = PickCfg;
      end else if (swd_pend_q[s]) begin
        session_kind[s] = PickSwd;
      end else if (tmr_pend_q[s] != '0) begin
        session_kind[s] = PickTmr;
        if (tmr_pend_q[s][GY_SS_TMR_RTO]) begin
          session_timer[s] = GY_SS_TMR_RTO;
        end else if (tmr_pend_q[s][GY_SS_TMR_ST]) begin
          session_timer[s] = GY_SS_TMR_ST;
        end else if (tmr_pend_q[s][GY_SS_TMR_SIL]) begin
          session_timer[s] = GY_SS_TMR_SIL;
        end else begin
          session_timer[s] = GY_SS_TMR_HB;
        end
      end else begin
        session_kind[s] = PickRtx;
      end
    end
  end

  always_comb begin
    logic [2:0] kind_bits;
    logic [1:0] timer_bits;
    kind_bits  = '0;
    timer_bits = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      kind_bits  = kind_bits | (pick_one[s] ? 3'(session_kind[s]) : 3'd0);
      timer_bits = timer_bits | (pick_one[s] ? 2'(session_timer[s]) : 2'd0);
    end
    pick_kind  = pick_e'(kind_bits);
    pick_timer = gy_ss_tmr_e'(timer_bits);
  end

  // A timer flag can be withdrawn by a deadline write between pick and load
  always_comb begin
    unique case (pick_kind_q)
      PickCmd: still_set = cmd_pend_q[pick_index_q];
      PickErr: still_set = err_pend_q[pick_index_q];
      PickCfg: still_set = cfg_ready[pick_index_q];
      PickSwd: still_set = swd_pend_q[pick_index_q];
      PickTmr: still_set = tmr_pend_q[pick_index_q][pick_timer_q];
      default: still_set = rtx_pend_q[pick_index_q];
    endcase
  end

  assign load    = pick_valid_q && still_set && (!flag_in_valid || flag_in_take);
  assign consume = load || (pick_valid_q && !still_set);
  assign advance = !pick_valid_q || consume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_one_q   <= '0;
      pick_index_q <= '0;
      pick_kind_q  <= PickCmd;
      pick_timer_q <= GY_SS_TMR_RTO;
      rr_index_q   <= '0;
    end else if (advance) begin
      pick_valid_q <= pick_found;
      if (pick_found) begin
        pick_one_q   <= pick_one;
        pick_index_q <= pick_index;
        pick_kind_q  <= pick_kind;
        pick_timer_q <= pick_timer;
        rr_index_q   <= (32'(pick_index) == SESSIONS - 1) ? '0 : pick_index + 1'b1;
      end
    end
  end

  // ---- Candidate register ----------------------------------------------------------

  gy_ss_ev_t pick_ev;

  always_comb begin
    pick_ev         = '0;
    pick_ev.session = gy_sess_t'(pick_index_q);
    pick_ev.timer   = pick_timer_q;
    pick_ev.epoch   = tmr_epoch_q[pick_index_q][pick_timer_q];
    pick_ev.cmd       = cmd_val_q[pick_index_q];
    pick_ev.cmd_again = cmd_again_q[pick_index_q];
    pick_ev.cfg     = cfg_q;
    unique case (pick_kind_q)
      PickCmd: pick_ev.kind = GY_SS_EV_CMD;
      PickErr: pick_ev.kind = GY_SS_EV_ERR;
      PickCfg: pick_ev.kind = GY_SS_EV_CFG;
      PickSwd: pick_ev.kind = GY_SS_EV_SWD;
      PickTmr: pick_ev.kind = GY_SS_EV_TMR;
      default: pick_ev.kind = GY_SS_EV_RTX;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_in_valid <= 1'b0;
    end else if (load) begin
      flag_in_valid <= 1'b1;
    end else if (flag_in_take) begin
      flag_in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      flag_in_ev <= pick_ev;
    end
  end

  // ---- Flag updates ------------------------------------------------------------------
  // A new flag set in the cycle that the same flag is loaded stays set.

  logic [INDEX_W-1:0] cmd_index;
  logic [INDEX_W-1:0] swd_index;
  logic [INDEX_W-1:0] cfg_in_index;

  assign cmd_index    = INDEX_W'(csr_session_cmd.session);
  assign swd_index    = INDEX_W'(ordtab_session_sweep_done_session);
  assign cfg_in_index = INDEX_W'(csr_session_cfg.session);

  // Upper session bits are zero in the small build
  logic unused_session;

  assign unused_session = ^ordtab_session_sweep_done_session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pend_q  <= '0;
      cmd_val_q   <= '{default: GY_SCMD_NONE};
      cmd_again_q <= '0;
      err_pend_q  <= '0;
      swd_pend_q  <= '0;
      rtx_pend_q  <= '0;
      tmr_pend_q  <= '0;
      tmr_epoch_q <= '0;
    end else begin
      // Loaded into the candidate register
      if (load) begin
        unique case (pick_kind_q)
          PickCmd: cmd_pend_q[pick_index_q] <= 1'b0;
          PickErr: err_pend_q[pick_index_q] <= 1'b0;
          PickSwd: swd_pend_q[pick_index_q] <= 1'b0;
          PickTmr: tmr_pend_q[pick_index_q][pick_timer_q] <= 1'b0;
          PickRtx: rtx_pend_q[pick_index_q] <= 1'b0;
          default: begin
          end
        endcase
      end

      // A deadline rewritten by the pipeline makes an earlier expiry stale
      if (fb_tmr_write_s7 != '0) begin
        for (int t = 0; t < GY_SS_TIMERS; t++) begin
          if (fb_tmr_write_s7[t]) begin
            tmr_pend_q[fb_index_s7][t] <= 1'b0;
          end
        end
      end

      // Stage 7 results. A command posted again is marked, so that stage 2
      // can tell it from a later command of software.
      if (fb_cmd_retry_s7 && !cmd_pend_q[fb_index_s7]) begin
        cmd_pend_q[fb_index_s7]  <= 1'b1;
        cmd_val_q[fb_index_s7]   <= fb_cmd_s7;
        cmd_again_q[fb_index_s7] <= 1'b1;
      end
      if (fb_closed_s7) begin
        err_pend_q[fb_index_s7] <= 1'b0;
      end
      if (fb_err_post_s7) begin
        err_pend_q[fb_index_s7] <= 1'b1;
      end
      if (fb_rtx_valid_s7) begin
        rtx_pend_q[fb_index_s7] <= 1'b1;
      end

      // New events
      if (csr_session_cmd.valid && (csr_session_cmd.cmd != GY_SCMD_NONE)) begin
        cmd_pend_q[cmd_index]  <= 1'b1;
        cmd_val_q[cmd_index]   <= csr_session_cmd.cmd;
        cmd_again_q[cmd_index] <= 1'b0;
      end
      if (ordtab_session_sweep_done_valid) begin
        swd_pend_q[swd_index] <= 1'b1;
      end
      if (timer_flag_post_valid) begin
        for (int t = 0; t < GY_SS_TIMERS; t++) begin
          if (timer_flag_post_mask[t]) begin
            tmr_pend_q[timer_flag_post_index][t]  <= 1'b1;
            tmr_epoch_q[timer_flag_post_index][t] <= timer_flag_post_epoch[t];
          end
        end
      end
    end
  end

  // ---- Configuration commit --------------------------------------------------------------
  // gy_csr holds further commits off until session_csr_cfg_done.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_q <= 1'b0;
      cfg_busy_q  <= 1'b0;
      cfg_index_q <= '0;
      cfg_q       <= '0;
    end else if (csr_session_cfg.valid) begin
      cfg_valid_q       <= 1'b1;
      cfg_busy_q        <= 1'b0;
      cfg_index_q       <= cfg_in_index;
      cfg_q.port        <= csr_session_cfg.cfg.port;
      cfg_q.iss         <= csr_session_cfg.cfg.iss;
      cfg_q.hb_ms       <= csr_session_cfg.cfg.hb_interval_ms;
      cfg_q.sil_ms      <= csr_session_cfg.cfg.silence_ms;
      cfg_q.rto_min_ms  <= csr_session_cfg.cfg.rto_min_ms;
      cfg_q.retry_limit <= csr_session_cfg.cfg.retry_limit;
      cfg_q.tmr         <= csr_session_tmr;
    end else if (fb_cfg_done_s7) begin
      cfg_valid_q <= 1'b0;
      cfg_busy_q  <= 1'b0;
    end else if (fb_cfg_retry_s7) begin
      cfg_busy_q <= 1'b0;
    end else if (load && (pick_kind_q == PickCfg)) begin
      cfg_busy_q <= 1'b1;
    end
  end

endmodule
