// =============================================================================
// gy_csr_regs.sv : Register file, shadow set and write pulses
// =============================================================================

module gy_csr_regs
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS     = GY_LARGE_ORDERS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned OFFSET_W   = GY_NS_W + GY_FRAC_W
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Register access ----------------------------------------------------
    input  logic                  axil_regs_wr,
    input  gy_csr_decode_t        axil_regs_wr_decode,
    input  logic           [31:0] axil_regs_wr_data,
    input  logic           [ 3:0] axil_regs_wr_strb,
    input  gy_csr_decode_t        axil_regs_rd_decode,
    output logic           [31:0] regs_axil_rd_data,
    output logic                  regs_axil_cfg_pending,
    output logic                  regs_axil_commit_start,
    output gy_sess_t              regs_axil_select,
    output logic           [ 2:0] regs_axil_irq_status,
    output logic           [ 2:0] regs_axil_irq_enable,

    // ---- Session configuration and status -----------------------------------
    output gy_sess_cfg_wr_t                csr_session_cfg,
    output gy_sess_tmr_t                   csr_session_tmr,
    output gy_sess_cmd_t                   csr_session_cmd,
    input  logic                           session_csr_cfg_done,
    input  logic                           session_csr_event_valid,
    input  gy_sess_t                       session_csr_event_session,
    input  gy_sess_hot_t    [SESSIONS-1:0] session_hot,
    input  logic            [SESSIONS-1:0] session_csr_wait,

    // ---- Templates, CAM, time offsets and interrupt -------------------------
    output gy_tpl_wr_t                            csr_tpl_wr,
    output gy_mtpl_wr_t                           csr_mtpl_wr,
    output gy_cam_wr_t                            csr_rxparse_cam_wr,
    output logic        [PORTS-1:0][OFFSET_W-1:0] csr_time_rx_offset,
    output logic        [PORTS-1:0][OFFSET_W-1:0] csr_time_tx_offset,
    output logic                                  irq,

    // ---- Microsecond time base ---------------------------------------------
    output gy_tick_step_t csr_time_tick_step,

    // ---- Host queue events and port counters --------------------------------
    input logic         [PORTS-1:0] rxq_regs_queued,
    input logic         [PORTS-1:0] rxq_regs_dropped,
    input gy_pcnt_set_t [PORTS-1:0] cnt_regs_port
);

  localparam int unsigned IrqBits = 3;
  localparam int unsigned IrqSession = 0;
  localparam int unsigned IrqHostRx = 1;
  localparam int unsigned IrqHostDrop = 2;
  localparam int unsigned EventBits = 2 * GY_CNT_W;

  localparam logic [31:0] BuildValue = {16'(ORDERS), 1'b0, 7'(SESSIONS), 4'b0, 4'(PORTS)};

  function automatic logic in_range(input logic [GY_SESS_W-1:0] session);
    return 32'(session) < SESSIONS;
  endfunction

  // ---- Write strobes --------------------------------------------------------

  logic        wr_irq_status;
  logic        wr_irq_enable;
  logic        wr_event_lo;
  logic        wr_event_hi;
  logic        wr_time;
  logic        wr_shadow;
  logic        wr_commit;
  logic        wr_command;
  logic        wr_tpl_addr;
  logic        wr_tpl_data;
  logic        wr_mtpl_addr;
  logic        wr_mtpl_data;
  logic        wr_cam;
  logic        wr_cam_ctrl;
  logic        wr_select;
  logic        wr_tick_step;
  logic [31:0] wr_mask;
  logic [31:0] wr_value;

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign wr_mask[8*b+:8] = {8{axil_regs_wr_strb[b]}};
  end : g_mask

  // Write-only and W1C registers take the strobed bytes over zero, and the
  // others merge them into their current value
  logic [31:0] wr_view;
  logic [31:0] wr_merged;

  assign wr_value  = axil_regs_wr_data & wr_mask;
  assign wr_merged = (wr_view & ~wr_mask) | wr_value;

  always_comb begin
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_event_lo   = 1'b0;
    wr_event_hi   = 1'b0;
    wr_time       = 1'b0;
    wr_shadow     = 1'b0;
    wr_commit     = 1'b0;
    wr_command    = 1'b0;
    wr_tpl_addr   = 1'b0;
    wr_tpl_data   = 1'b0;
    wr_mtpl_addr  = 1'b0;
    wr_mtpl_data  = 1'b0;
    wr_cam        = 1'b0;
    wr_cam_ctrl   = 1'b0;
    wr_select     = 1'b0;
    wr_tick_step  = 1'b0;
    if (axil_regs_wr) begin
      unique case (axil_regs_wr_decode.reg_id)
        GY_CSR_REG_IRQ_STATUS: wr_irq_status = 1'b1;
        GY_CSR_REG_IRQ_ENABLE: wr_irq_enable = 1'b1;
        GY_CSR_REG_EVENT_LO: wr_event_lo = 1'b1;
        GY_CSR_REG_EVENT_HI: wr_event_hi = 1'b1;
        GY_CSR_REG_TIME_RX_NS,
        GY_CSR_REG_TIME_RX_FRAC,
        GY_CSR_REG_TIME_TX_NS,
        GY_CSR_REG_TIME_TX_FRAC:
        wr_time = 1'b1;
        GY_CSR_REG_SHADOW_PORT,
        GY_CSR_REG_SHADOW_ISS,
        GY_CSR_REG_SHADOW_TIMERS,
        GY_CSR_REG_SHADOW_THR_N,
        GY_CSR_REG_SHADOW_THR_W,
        GY_CSR_REG_SHADOW_RTO,
        GY_CSR_REG_SHADOW_KEEPALIVE,
        GY_CSR_REG_SHADOW_CLOSE,
        GY_CSR_REG_SHADOW_RECONNECT:
        wr_shadow = 1'b1;
        GY_CSR_REG_SHADOW_COMMIT: wr_commit = 1'b1;
        GY_CSR_REG_SESSION_CMD: wr_command = 1'b1;
        GY_CSR_REG_TPL_ADDR: wr_tpl_addr = 1'b1;
        GY_CSR_REG_TPL_DATA: wr_tpl_data = 1'b1;
        GY_CSR_REG_MTPL_ADDR: wr_mtpl_addr = 1'b1;
        GY_CSR_REG_MTPL_DATA: wr_mtpl_data = 1'b1;
        GY_CSR_REG_CAM_REMOTE_IP, GY_CSR_REG_CAM_LOCAL_IP, GY_CSR_REG_CAM_PORTS: wr_cam = 1'b1;
        GY_CSR_REG_CAM_CTRL: wr_cam_ctrl = 1'b1;
        GY_CSR_REG_SELECT: wr_select = 1'b1;
        GY_CSR_REG_TIME_TICK_STEP: wr_tick_step = 1'b1;
        default: ;
      endcase
    end
  end

  // ---- Interrupts and session events ----------------------------------------
  // A set in the cycle of a W1C write wins, so that no event is lost.

  logic [  IrqBits-1:0] irq_status_q;
  logic [  IrqBits-1:0] irq_enable_q;
  logic [  IrqBits-1:0] irq_set;
  logic [  IrqBits-1:0] irq_clear;
  logic [EventBits-1:0] event_q;
  logic [EventBits-1:0] event_set;
  logic [EventBits-1:0] event_clear;

  always_comb begin
    event_set = '0;
    if (session_csr_event_valid && in_range(session_csr_event_session)) begin
      event_set[session_csr_event_session] = 1'b1;
    end
  end

  assign event_clear          = {wr_event_hi ? wr_value : 32'h0, wr_event_lo ? wr_value : 32'h0};

  assign irq_set[IrqSession]  = session_csr_event_valid && in_range(session_csr_event_session);
  assign irq_set[IrqHostRx]   = |rxq_regs_queued;
  assign irq_set[IrqHostDrop] = |rxq_regs_dropped;
  assign irq_clear            = wr_irq_status ? wr_value[IrqBits-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      event_q      <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      event_q      <= (event_q & ~event_clear) | event_set;
      if (wr_irq_enable) begin
        irq_enable_q <= wr_merged[IrqBits-1:0];
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ---- Time offsets ---------------------------------------------------------

  logic [PORTS-1:0][  GY_NS_W-1:0] rx_ns_q;
  logic [PORTS-1:0][GY_FRAC_W-1:0] rx_frac_q;
  logic [PORTS-1:0][  GY_NS_W-1:0] tx_ns_q;
  logic [PORTS-1:0][GY_FRAC_W-1:0] tx_frac_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_time
    logic wr_port;

    assign wr_port = wr_time && (axil_regs_wr_decode.port == gy_port_t'(p));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_ns_q[p]   <= '0;
        rx_frac_q[p] <= '0;
        tx_ns_q[p]   <= '0;
        tx_frac_q[p] <= '0;
      end else if (wr_port) begin
        unique case (axil_regs_wr_decode.reg_id)
          GY_CSR_REG_TIME_RX_NS:   rx_ns_q[p] <= wr_merged[GY_NS_W-1:0];
          GY_CSR_REG_TIME_RX_FRAC: rx_frac_q[p] <= wr_merged[GY_FRAC_W-1:0];
          GY_CSR_REG_TIME_TX_NS:   tx_ns_q[p] <= wr_merged[GY_NS_W-1:0];
          default:                 tx_frac_q[p] <= wr_merged[GY_FRAC_W-1:0];
        endcase
      end
    end

    assign csr_time_rx_offset[p] = {rx_ns_q[p], rx_frac_q[p]};
    assign csr_time_tx_offset[p] = {tx_ns_q[p], tx_frac_q[p]};
  end : g_time

  // ---- Microsecond tick step ------------------------------------------------
  // A write of zero or of a step above the period is ignored, so the time
  // base never stops and never owes two ticks in one cycle.

  gy_tick_step_t tick_step_q;
  gy_tick_step_t tick_step_new;
  logic          tick_step_ok;

  assign tick_step_new = wr_merged[GY_TICK_STEP_W-1:0];
  assign tick_step_ok  = (tick_step_new != '0) && (32'(tick_step_new) <= GY_TICK_PERIOD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_step_q <= GY_TICK_STEP_RESET;
    end else if (wr_tick_step && tick_step_ok) begin
      tick_step_q <= tick_step_new;
    end
  end

  assign csr_time_tick_step = tick_step_q;

  // ---- Shadow set and commit ------------------------------------------------

  gy_csr_shadow_t shadow_q;
  gy_sess_tmr_t   shadow_tmr_q;
  gy_sess_t       commit_session_q;
  logic           cfg_pending_q;
  logic           commit_start;

  assign commit_start = wr_commit && wr_merged[31] && in_range(wr_merged[GY_SESS_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (wr_shadow) begin
      unique case (axil_regs_wr_decode.reg_id)
        GY_CSR_REG_SHADOW_PORT:  shadow_q.port <= (PORTS > 1) ? gy_port_t'(wr_merged[0]) : '0;
        GY_CSR_REG_SHADOW_ISS:   shadow_q.iss <= wr_merged;
        GY_CSR_REG_SHADOW_TIMERS: begin
          shadow_q.hb_interval_ms <= wr_merged[15:0];
          shadow_q.silence_ms     <= wr_merged[31:16];
        end
        GY_CSR_REG_SHADOW_THR_N: shadow_q.throttle_n <= wr_merged[4:0];
        GY_CSR_REG_SHADOW_THR_W: shadow_q.throttle_w <= wr_merged;
        GY_CSR_REG_SHADOW_RTO: begin
          shadow_q.rto_min_ms  <= wr_merged[15:0];
          shadow_q.retry_limit <= wr_merged[19:16];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tmr_q               <= '0;
      shadow_tmr_q.fin_wait_2_ms <= GY_CSR_CLOSE_DEFAULT_MS;
      shadow_tmr_q.time_wait_ms  <= GY_CSR_CLOSE_DEFAULT_MS;
    end else if (wr_shadow) begin
      unique case (axil_regs_wr_decode.reg_id)
        GY_CSR_REG_SHADOW_KEEPALIVE: shadow_tmr_q.keepalive_ms <= wr_merged[15:0];
        GY_CSR_REG_SHADOW_CLOSE: begin
          shadow_tmr_q.fin_wait_2_ms <= wr_merged[15:0];
          shadow_tmr_q.time_wait_ms  <= wr_merged[31:16];
        end
        GY_CSR_REG_SHADOW_RECONNECT: begin
          shadow_tmr_q.reconnect_first_ms <= wr_merged[15:0];
          shadow_tmr_q.reconnect_max_ms   <= wr_merged[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  // ---- MSS and window scale from header template word 10 ---------------------

  gy_sess_t                                 tpl_session_q;
  logic     [         3:0]                  tpl_word_q;
  logic     [SESSIONS-1:0][           15:0] mss_q;
  logic     [SESSIONS-1:0][GY_WSCALE_W-1:0] wscale_q;
  logic                                     wr_mss_word;

  assign wr_mss_word = wr_tpl_data && (tpl_word_q == GY_CSR_TPL_WORD_MSS) && in_range(
      tpl_session_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mss_q    <= '{default: GY_CSR_MSS_DEFAULT};
      wscale_q <= '0;
    end else if (wr_mss_word) begin
      mss_q[tpl_session_q[SESS_IDX_W-1:0]]    <= wr_value[15:0];
      wscale_q[tpl_session_q[SESS_IDX_W-1:0]] <= wr_value[16+:GY_WSCALE_W];
    end
  end

  // The commit pulse carries the shadow set, and the set cannot change until
  // gy_session reports the commit done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q    <= 1'b0;
      commit_session_q <= '0;
      csr_session_cfg  <= '0;
      csr_session_tmr  <= '0;
    end else begin
      csr_session_cfg.valid <= commit_start;
      if (wr_commit) begin
        commit_session_q <= wr_merged[GY_SESS_W-1:0];
      end
      if (commit_start) begin
        cfg_pending_q                      <= 1'b1;
        csr_session_cfg.session            <= wr_merged[GY_SESS_W-1:0];
        csr_session_cfg.cfg.port           <= shadow_q.port;
        csr_session_cfg.cfg.iss            <= shadow_q.iss;
        csr_session_cfg.cfg.mss            <= mss_q[wr_merged[SESS_IDX_W-1:0]];
        csr_session_cfg.cfg.rcv_wscale     <= wscale_q[wr_merged[SESS_IDX_W-1:0]];
        csr_session_cfg.cfg.hb_interval_ms <= shadow_q.hb_interval_ms;
        csr_session_cfg.cfg.silence_ms     <= shadow_q.silence_ms;
        csr_session_cfg.cfg.throttle_n     <= shadow_q.throttle_n;
        csr_session_cfg.cfg.throttle_w     <= shadow_q.throttle_w;
        csr_session_cfg.cfg.rto_min_ms     <= shadow_q.rto_min_ms;
        csr_session_cfg.cfg.retry_limit    <= shadow_q.retry_limit;
        csr_session_tmr                    <= shadow_tmr_q;
      end else if (session_csr_cfg_done) begin
        cfg_pending_q <= 1'b0;
      end
    end
  end

  // ---- Commands, templates and CAM ------------------------------------------

  logic     [GY_TPL_W-1:0] mtpl_tpl_q;
  logic     [         5:0] mtpl_word_q;
  logic     [        31:0] cam_remote_ip_q;
  logic     [        31:0] cam_local_ip_q;
  logic     [        31:0] cam_ports_q;
  gy_sess_t                select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_session_q   <= '0;
      tpl_word_q      <= '0;
      mtpl_tpl_q      <= '0;
      mtpl_word_q     <= '0;
      cam_remote_ip_q <= '0;
      cam_local_ip_q  <= '0;
      cam_ports_q     <= '0;
      select_q        <= '0;
    end else begin
      if (wr_tpl_addr) begin
        tpl_session_q <= wr_merged[5:0];
        tpl_word_q    <= wr_merged[11:8];
      end
      if (wr_mtpl_addr) begin
        mtpl_tpl_q  <= wr_merged[3:0];
        mtpl_word_q <= wr_merged[13:8];
      end
      if (wr_cam && (axil_regs_wr_decode.reg_id == GY_CSR_REG_CAM_REMOTE_IP)) begin
        cam_remote_ip_q <= wr_merged;
      end
      if (wr_cam && (axil_regs_wr_decode.reg_id == GY_CSR_REG_CAM_LOCAL_IP)) begin
        cam_local_ip_q <= wr_merged;
      end
      if (wr_cam && (axil_regs_wr_decode.reg_id == GY_CSR_REG_CAM_PORTS)) begin
        cam_ports_q <= wr_merged;
      end
      if (wr_select) begin
        select_q <= wr_merged[GY_SESS_W-1:0];
      end
    end
  end

  // Write pulses, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_session_cmd    <= '0;
      csr_tpl_wr         <= '0;
      csr_mtpl_wr        <= '0;
      csr_rxparse_cam_wr <= '0;
    end else begin
      csr_session_cmd.valid <= wr_command && (wr_value[9:8] != 2'(GY_SCMD_NONE)) && in_range(
          wr_value[GY_SESS_W-1:0]
      );
      csr_tpl_wr.valid <= wr_tpl_data;
      csr_mtpl_wr.valid <= wr_mtpl_data;
      csr_rxparse_cam_wr.valid <= wr_cam_ctrl;
      if (wr_command) begin
        csr_session_cmd.session <= wr_value[GY_SESS_W-1:0];
        csr_session_cmd.cmd     <= gy_scmd_e'(wr_value[9:8]);
      end
      if (wr_tpl_data) begin
        csr_tpl_wr.session <= tpl_session_q;
        csr_tpl_wr.word    <= tpl_word_q;
        csr_tpl_wr.data    <= wr_value;
      end
      if (wr_mtpl_data) begin
        csr_mtpl_wr.tpl  <= mtpl_tpl_q;
        csr_mtpl_wr.word <= mtpl_word_q;
        csr_mtpl_wr.data <= wr_value;
      end
      if (wr_cam_ctrl) begin
        csr_rxparse_cam_wr.session     <= wr_value[GY_SESS_W-1:0];
        csr_rxparse_cam_wr.port        <= gy_port_t'(wr_value[8]);
        csr_rxparse_cam_wr.enable      <= wr_value[16];
        csr_rxparse_cam_wr.remote_ip   <= cam_remote_ip_q;
        csr_rxparse_cam_wr.local_ip    <= cam_local_ip_q;
        csr_rxparse_cam_wr.remote_port <= cam_ports_q[31:16];
        csr_rxparse_cam_wr.local_port  <= cam_ports_q[15:0];
      end
    end
  end

  // Current value of the register being written
  always_comb begin
    unique case (axil_regs_wr_decode.reg_id)
      GY_CSR_REG_IRQ_ENABLE: wr_view = 32'(irq_enable_q);
      GY_CSR_REG_TIME_RX_NS: wr_view = 32'(rx_ns_q[axil_regs_wr_decode.port]);
      GY_CSR_REG_TIME_RX_FRAC: wr_view = 32'(rx_frac_q[axil_regs_wr_decode.port]);
      GY_CSR_REG_TIME_TX_NS: wr_view = 32'(tx_ns_q[axil_regs_wr_decode.port]);
      GY_CSR_REG_TIME_TX_FRAC: wr_view = 32'(tx_frac_q[axil_regs_wr_decode.port]);
      GY_CSR_REG_SHADOW_PORT: wr_view = 32'(shadow_q.port);
      GY_CSR_REG_SHADOW_ISS: wr_view = shadow_q.iss;
      GY_CSR_REG_SHADOW_KEEPALIVE: wr_view = 32'(shadow_tmr_q.keepalive_ms);
      GY_CSR_REG_SHADOW_CLOSE: wr_view = {shadow_tmr_q.time_wait_ms, shadow_tmr_q.fin_wait_2_ms};
      GY_CSR_REG_SHADOW_RECONNECT:
      wr_view = {shadow_tmr_q.reconnect_max_ms, shadow_tmr_q.reconnect_first_ms};
      GY_CSR_REG_SHADOW_TIMERS: wr_view = {shadow_q.silence_ms, shadow_q.hb_interval_ms};
      GY_CSR_REG_SHADOW_THR_N: wr_view = 32'(shadow_q.throttle_n);
      GY_CSR_REG_SHADOW_THR_W: wr_view = shadow_q.throttle_w;
      GY_CSR_REG_SHADOW_RTO: wr_view = {12'h0, shadow_q.retry_limit, shadow_q.rto_min_ms};
      GY_CSR_REG_SHADOW_COMMIT: wr_view = {cfg_pending_q, 25'h0, commit_session_q};
      GY_CSR_REG_TPL_ADDR: wr_view = {20'h0, tpl_word_q, 2'b0, tpl_session_q};
      GY_CSR_REG_MTPL_ADDR: wr_view = {18'h0, mtpl_word_q, 4'h0, mtpl_tpl_q};
      GY_CSR_REG_CAM_REMOTE_IP: wr_view = cam_remote_ip_q;
      GY_CSR_REG_CAM_LOCAL_IP: wr_view = cam_local_ip_q;
      GY_CSR_REG_CAM_PORTS: wr_view = cam_ports_q;
      GY_CSR_REG_TIME_TICK_STEP: wr_view = 32'(tick_step_q);
      GY_CSR_REG_SELECT: wr_view = 32'(select_q);
      default: wr_view = '0;
    endcase
  end

  // ---- Read view ------------------------------------------------------------
  // Session fields are taken from a registered copy of the selected session

  gy_sess_hot_t        hot_q;
  logic                wait_q;
  logic                select_ok;
  logic         [31:0] rd_view;

  assign select_ok = in_range(select_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_q  <= '0;
      wait_q <= 1'b0;
    end else begin
      hot_q  <= select_ok ? session_hot[select_q[SESS_IDX_W-1:0]] : '0;
      wait_q <= select_ok && session_csr_wait[select_q[SESS_IDX_W-1:0]];
    end
  end

  always_comb begin
    logic [PORTS-1:0][31:0] time_view;
    time_view = '0;
    for (int p = 0; p < PORTS; p++) begin
      unique case (axil_regs_rd_decode.reg_id)
        GY_CSR_REG_TIME_RX_NS:   time_view[p] = 32'(rx_ns_q[p]);
        GY_CSR_REG_TIME_RX_FRAC: time_view[p] = 32'(rx_frac_q[p]);
        GY_CSR_REG_TIME_TX_NS:   time_view[p] = 32'(tx_ns_q[p]);
        default:                 time_view[p] = 32'(tx_frac_q[p]);
      endcase
    end

    unique case (axil_regs_rd_decode.reg_id)
      GY_CSR_REG_ID: rd_view = GY_CSR_ID;
      GY_CSR_REG_VERSION: rd_view = GY_CSR_VERSION;
      GY_CSR_REG_BUILD: rd_view = BuildValue;
      GY_CSR_REG_STATUS: rd_view = 32'(top_ready);
      GY_CSR_REG_IRQ_STATUS: rd_view = 32'(irq_status_q);
      GY_CSR_REG_IRQ_ENABLE: rd_view = 32'(irq_enable_q);
      GY_CSR_REG_EVENT_LO: rd_view = event_q[31:0];
      GY_CSR_REG_EVENT_HI: rd_view = event_q[63:32];
      GY_CSR_REG_TIME_RX_NS,
      GY_CSR_REG_TIME_RX_FRAC,
      GY_CSR_REG_TIME_TX_NS,
      GY_CSR_REG_TIME_TX_FRAC:
      rd_view = time_view[axil_regs_rd_decode.port];
      GY_CSR_REG_SHADOW_PORT: rd_view = 32'(shadow_q.port);
      GY_CSR_REG_SHADOW_ISS: rd_view = shadow_q.iss;
      GY_CSR_REG_SHADOW_KEEPALIVE: rd_view = 32'(shadow_tmr_q.keepalive_ms);
      GY_CSR_REG_SHADOW_CLOSE: rd_view = {shadow_tmr_q.time_wait_ms, shadow_tmr_q.fin_wait_2_ms};
      GY_CSR_REG_SHADOW_RECONNECT:
      rd_view = {shadow_tmr_q.reconnect_max_ms, shadow_tmr_q.reconnect_first_ms};
      GY_CSR_REG_SHADOW_TIMERS: rd_view = {shadow_q.silence_ms, shadow_q.hb_interval_ms};
      GY_CSR_REG_SHADOW_THR_N: rd_view = 32'(shadow_q.throttle_n);
      GY_CSR_REG_SHADOW_THR_W: rd_view = shadow_q.throttle_w;
      GY_CSR_REG_SHADOW_RTO: rd_view = {12'h0, shadow_q.retry_limit, shadow_q.rto_min_ms};
      GY_CSR_REG_SHADOW_COMMIT: rd_view = {cfg_pending_q, 25'h0, commit_session_q};
      GY_CSR_REG_TPL_ADDR: rd_view = {20'h0, tpl_word_q, 2'b0, tpl_session_q};
      GY_CSR_REG_MTPL_ADDR: rd_view = {18'h0, mtpl_word_q, 4'h0, mtpl_tpl_q};
      GY_CSR_REG_CAM_REMOTE_IP: rd_view = cam_remote_ip_q;
      GY_CSR_REG_CAM_LOCAL_IP: rd_view = cam_local_ip_q;
      GY_CSR_REG_CAM_PORTS: rd_view = cam_ports_q;
      GY_CSR_REG_SELECT: rd_view = 32'(select_q);
      GY_CSR_REG_SESS_STATE:
      rd_view = {22'h0, wait_q, hot_q.arm_ok, 1'b0, hot_q.ven_state, hot_q.tcp_state};
      GY_CSR_REG_SESS_SND_UNA: rd_view = hot_q.snd_una;
      GY_CSR_REG_SESS_SND_NXT: rd_view = hot_q.snd_nxt;
      GY_CSR_REG_SESS_OUT_VSEQ: rd_view = hot_q.out_vseq;
      GY_CSR_REG_SESS_IN_VSEQ: rd_view = hot_q.in_vseq;
      GY_CSR_REG_PORT_CNT:
      rd_view = cnt_regs_port[axil_regs_rd_decode.port][axil_regs_rd_decode.index];
      GY_CSR_REG_TIME_TICK_STEP: rd_view = 32'(tick_step_q);
      default: rd_view = '0;
    endcase
  end


  assign regs_axil_rd_data      = rd_view;
  assign regs_axil_cfg_pending  = cfg_pending_q;
  assign regs_axil_commit_start = commit_start;
  assign regs_axil_select       = select_q;
  assign regs_axil_irq_status   = irq_status_q;
  assign regs_axil_irq_enable   = irq_enable_q;

  logic unused_regs;
  assign unused_regs = ^{axil_regs_wr_decode.index, hot_q.port, hot_q.send_limit};

endmodule
