// =============================================================================
// gy_txsched_throttle.sv : Per-session sliding-window order throttle
// =============================================================================

module gy_txsched_throttle
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned SLOT_W     = $clog2(GY_THROTTLE_N_MAX),
    localparam int unsigned COUNT_W    = SLOT_W + 1
) (
    input logic clk,
    input logic rst_n,

    input gy_cyc_t         time_cycle,
    input gy_sess_cfg_wr_t csr_session_cfg,

    // ---- Arm check, cycle 1 in and cycle 2 out -----------------------------------
    input  logic     arm_throttle_check_valid,
    input  gy_sess_t arm_throttle_check_session,
    output logic     throttle_arm_fail,

    // ---- Admission in cycle 2 ----------------------------------------------------
    input  logic     arm_throttle_admit,
    input  gy_sess_t arm_throttle_admit_session,
    output logic     throttle_arm_admitted,
    output logic     throttle_arm_was_full,
    output gy_cyc_t  throttle_arm_oldest,

    // ---- Restore of an aborted order ---------------------------------------------
    input logic     [PORTS-1:0] arm_throttle_restore,
    input gy_sess_t [PORTS-1:0] arm_throttle_restore_session,
    input logic     [PORTS-1:0] arm_throttle_restore_was_full,
    input gy_cyc_t  [PORTS-1:0] arm_throttle_restore_oldest,

    // ---- Ring cleared by a change of N -------------------------------------------
    output logic     throttle_arm_cleared,
    output gy_sess_t throttle_arm_cleared_session
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ---- Per-session state ---------------------------------------------------------
  // count_q is the number of admissions held (at most N) and slot_q the ring
  // slot the next admission writes. When count_q equals N, oldest_q is the time
  // held in slot_q, so the check needs no RAM read.

  count_t  [  SESSIONS-1:0]       limit_q;
  logic    [  SESSIONS-1:0][31:0] window_q;
  count_t  [  SESSIONS-1:0]       count_q;
  slot_t   [  SESSIONS-1:0]       slot_q;
  gy_cyc_t [  SESSIONS-1:0]       oldest_q;

  // ---- Configuration -------------------------------------------------------------

  logic                           cfg_hit;
  logic    [SESS_IDX_W-1:0]       cfg_index;
  count_t                         cfg_limit;
  logic                           cfg_clear;

  assign cfg_hit = csr_session_cfg.valid && (32'(csr_session_cfg.session) < SESSIONS);
  assign cfg_index = csr_session_cfg.session[SESS_IDX_W-1:0];
  assign cfg_limit = (csr_session_cfg.cfg.throttle_n > 5'(GY_THROTTLE_N_MAX))
                   ? count_t'(GY_THROTTLE_N_MAX) : count_t'(csr_session_cfg.cfg.throttle_n);
  assign cfg_clear = cfg_hit && (cfg_limit != limit_q[cfg_index]);

  assign throttle_arm_cleared = cfg_clear;
  assign throttle_arm_cleared_session = csr_session_cfg.session;

  // ---- Check -----------------------------------------------------------------------
  // Cycle 1 takes the age of the oldest admission, cycle 2 compares it with W.
  // The age is split at bit 32: the upper part only needs to be zero or not,
  // and both of its borrow cases are formed beside the lower subtract, which
  // keeps cycle 1 to one 32-bit carry chain after the session select.

  logic    [SESS_IDX_W-1:0] check_index;
  logic                     check_full_q;
  logic    [          31:0] check_age_low_q;
  logic                     check_age_high_q;
  gy_cyc_t                  check_oldest;
  logic    [          32:0] age_low;
  logic    [ GY_CYC_W-33:0] age_high;
  logic    [ GY_CYC_W-33:0] age_high_borrow;
  logic    [          31:0] check_window_q;
  gy_cyc_t                  check_now_q;

  assign check_index     = arm_throttle_check_session[SESS_IDX_W-1:0];
  assign check_oldest    = oldest_q[check_index];
  assign age_low         = {1'b0, time_cycle[31:0]} - {1'b0, check_oldest[31:0]};
  assign age_high        = time_cycle[GY_CYC_W-1:32] - check_oldest[GY_CYC_W-1:32];
  assign age_high_borrow = age_high - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_full_q <= 1'b0;
    end else begin
      check_full_q <= arm_throttle_check_valid && (limit_q[check_index] != '0)
                    && (count_q[check_index] == limit_q[check_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (arm_throttle_check_valid) begin
      check_age_low_q  <= age_low[31:0];
      check_age_high_q <= age_low[32] ? (age_high_borrow != '0) : (age_high != '0);
      check_window_q   <= window_q[check_index];
    end
  end

  // The admission time is the cycle-1 time of the arm, the same time base the
  // check uses, so exactly N arms pass in any W cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_now_q <= '0;
    end else if (arm_throttle_check_valid) begin
      check_now_q <= time_cycle;
    end
  end

  assign throttle_arm_fail = check_full_q && !check_age_high_q
                           && (check_age_low_q < check_window_q);

  // ---- Admission --------------------------------------------------------------------

  logic [SESS_IDX_W-1:0] admit_index;
  logic                  admit_now;

  assign admit_index = arm_throttle_admit_session[SESS_IDX_W-1:0];
  assign admit_now   = arm_throttle_admit && (limit_q[admit_index] != '0)
                     && !(cfg_clear && (cfg_index == admit_index));

  assign throttle_arm_admitted = admit_now;
  assign throttle_arm_was_full = (count_q[admit_index] == limit_q[admit_index]);
  assign throttle_arm_oldest = oldest_q[admit_index];

  // Ring update one cycle after the admission
  logic                     upd_valid_q;
  logic    [SESS_IDX_W-1:0] upd_index_q;
  gy_cyc_t                  upd_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= admit_now;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_now) begin
      upd_index_q <= admit_index;
      upd_time_q  <= check_now_q;
    end
  end

  count_t upd_limit;
  slot_t  upd_slot;
  slot_t  upd_slot_next;
  count_t upd_count_next;
  logic   upd_full_next;
  logic   upd_single;

  assign upd_limit = limit_q[upd_index_q];
  assign upd_slot = slot_q[upd_index_q];
  assign upd_slot_next = (count_t'(upd_slot) == upd_limit - 1'b1) ? '0 : upd_slot + 1'b1;
  assign upd_count_next = (count_q[upd_index_q] == upd_limit) ? upd_limit
                                                              : count_q[upd_index_q] + 1'b1;
  assign upd_full_next = (upd_count_next == upd_limit);
  assign upd_single = (upd_limit == count_t'(1));

  // ---- Ring RAM ------------------------------------------------------------------------
  // An admission writes its time and, once the ring is full, reads the slot that
  // becomes the oldest. A restore never writes: the restored oldest sits in the
  // slot the next admission overwrites, which is never read before that.

  localparam int unsigned RingDepth = SESSIONS * GY_THROTTLE_N_MAX;
  localparam int unsigned RingAddrW = SESS_IDX_W + SLOT_W;

  logic                    ring_we;
  logic                    ring_re;
  logic    [RingAddrW-1:0] ring_waddr;
  logic    [RingAddrW-1:0] ring_raddr;
  gy_cyc_t                 ring_rdata;

  assign ring_we    = upd_valid_q;
  assign ring_waddr = {upd_index_q, upd_slot};
  assign ring_re    = upd_valid_q && upd_full_next && !upd_single;
  assign ring_raddr = {upd_index_q, upd_slot_next};

  gy_ram_1r1w #(
      .WIDTH(GY_CYC_W),
      .DEPTH(RingDepth)
  ) u_ring (
      .clk  (clk),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(ring_rdata),
      .we   (ring_we),
      .waddr(ring_waddr),
      .wdata(upd_time_q)
  );

  logic                  load_valid_q;
  logic [SESS_IDX_W-1:0] load_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_index_q <= '0;
    end else begin
      load_valid_q <= ring_re;
      if (ring_re) begin
        load_index_q <= upd_index_q;
      end
    end
  end

  // ---- State update ----------------------------------------------------------------------
  // A change of N clears the ring of its session and wins over every other
  // update of that session in the same cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q  <= '0;
      window_q <= '0;
      count_q  <= '0;
      slot_q   <= '0;
      oldest_q <= '0;
    end else begin
      if (load_valid_q) begin
        oldest_q[load_index_q] <= ring_rdata;
      end

      if (upd_valid_q) begin
        count_q[upd_index_q] <= upd_count_next;
        slot_q[upd_index_q]  <= upd_slot_next;
        if (upd_full_next && upd_single) begin
          oldest_q[upd_index_q] <= upd_time_q;
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (arm_throttle_restore[p]) begin
          slot_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] <=
              (slot_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] == '0)
              ? slot_t'(limit_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] - 1'b1)
              : slot_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] - 1'b1;
          if (arm_throttle_restore_was_full[p]) begin
            oldest_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] <=
                arm_throttle_restore_oldest[p];
          end else begin
            count_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] <=
                count_q[arm_throttle_restore_session[p][SESS_IDX_W-1:0]] - 1'b1;
          end
        end
      end

      if (cfg_hit) begin
        window_q[cfg_index] <= csr_session_cfg.cfg.throttle_w;
        if (cfg_clear) begin
          limit_q[cfg_index] <= cfg_limit;
          count_q[cfg_index] <= '0;
          slot_q[cfg_index]  <= '0;
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{csr_session_cfg.cfg.port, csr_session_cfg.cfg.iss,
                        csr_session_cfg.cfg.mss, csr_session_cfg.cfg.rcv_wscale,
                        csr_session_cfg.cfg.hb_interval_ms,
                        csr_session_cfg.cfg.silence_ms, csr_session_cfg.cfg.rto_min_ms,
                        csr_session_cfg.cfg.retry_limit, arm_throttle_check_session,
                        arm_throttle_admit_session};

endmodule
