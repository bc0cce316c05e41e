// =============================================================================
// gy_csr.sv : AXI4-Lite registers, shadow configuration and host queues
// =============================================================================

module gy_csr
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter int unsigned PORTS = GY_LARGE_PORTS,
    parameter int unsigned SESSIONS = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS     = (SESSIONS > GY_SMALL_SESSIONS) ? GY_LARGE_ORDERS
                                                                      : GY_SMALL_ORDERS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned OFFSET_W = GY_NS_W + GY_FRAC_W
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- AXI4-Lite ----------------------------------------------------------
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    // ---- Session configuration and status -----------------------------------
    output gy_sess_cfg_wr_t                csr_session_cfg,
    output gy_sess_tmr_t                   csr_session_tmr,
    output gy_sess_cmd_t                   csr_session_cmd,
    input  logic                           session_csr_cfg_done,
    input  logic                           session_csr_event_valid,
    input  gy_sess_t                       session_csr_event_session,
    input  gy_sess_hot_t    [SESSIONS-1:0] session_hot,
    input  logic            [SESSIONS-1:0] session_csr_wait,

    // ---- Templates, CAM and time offsets ------------------------------------
    output gy_tpl_wr_t                            csr_tpl_wr,
    output gy_mtpl_wr_t                           csr_mtpl_wr,
    output gy_cam_wr_t                            csr_rxparse_cam_wr,
    output logic        [PORTS-1:0][OFFSET_W-1:0] csr_time_rx_offset,
    output logic        [PORTS-1:0][OFFSET_W-1:0] csr_time_tx_offset,

    // ---- Counter events -----------------------------------------------------
    input logic           [PORTS-1:0] mac_csr_rx_good,
    input logic           [PORTS-1:0] mac_csr_rx_drop_valid,
    input gy_rxdrop_e     [PORTS-1:0] mac_csr_rx_drop,
    input logic           [PORTS-1:0] mac_csr_tx_frame,
    input logic           [PORTS-1:0] mac_csr_tx_killed,
    input gy_rx_verdict_t [PORTS-1:0] rxparse_verdict,
    input gy_cnt_evt_t    [PORTS-1:0] tcprx_csr_cnt,
    input gy_tx_commit_t  [PORTS-1:0] txspec_commit,

    // ---- Microsecond time base ---------------------------------------------
    output gy_tick_step_t csr_time_tick_step,

    // ---- Host receive queue -------------------------------------------------
    input  gy_rx_beat_t      [PORTS-1:0] mac_rxparse_beat,
    input  gy_ts_t           [PORTS-1:0] time_frame_rx_ts,
    output logic                         host_rx_tvalid,
    input  logic                         host_rx_tready,
    output logic             [     63:0] host_rx_tdata,
    output logic             [      7:0] host_rx_tkeep,
    output logic                         host_rx_tlast,
    output gy_host_rx_user_t             host_rx_tuser,

    // ---- Host transmit queue ------------------------------------------------
    input  logic                    host_tx_tvalid,
    output logic                    host_tx_tready,
    input  logic        [     63:0] host_tx_tdata,
    input  logic        [      7:0] host_tx_tkeep,
    input  logic                    host_tx_tlast,
    input  gy_port_t                host_tx_tuser,
    output logic        [PORTS-1:0] csr_txsched_host_req,
    input  logic        [PORTS-1:0] txsched_csr_host_grant,
    output gy_tx_beat_t [PORTS-1:0] csr_txspec_host_beat,
    input  logic        [PORTS-1:0] txspec_csr_host_pop,

    output logic csr_init_done
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ---- Write channels -------------------------------------------------------
  // AW and W are taken in either order into one buffer each. While a shadow
  // commit is pending, AWREADY stays low for the shadow set and SHADOW_COMMIT.

  logic                  aw_valid_q;
  logic           [15:0] aw_addr_q;
  logic                  w_valid_q;
  logic           [31:0] w_data_q;
  logic           [ 3:0] w_strb_q;
  logic                  aw_shadow;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  wr_fire;
  gy_csr_decode_t        wr_decode;
  logic                  cfg_pending;

  assign aw_shadow = gy_csr_is_shadow(s_axil_awaddr);
  assign s_axil_awready = top_ready && !aw_valid_q && !s_axil_bvalid && !(cfg_pending && aw_shadow);
  assign s_axil_wready = top_ready && !w_valid_q && !s_axil_bvalid;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign wr_fire = aw_valid_q && w_valid_q;
  assign wr_decode = gy_csr_decode(aw_addr_q, PORTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (aw_fire || wr_fire) begin
        aw_valid_q <= aw_fire;
      end
      if (w_fire || wr_fire) begin
        w_valid_q <= w_fire;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if (wr_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (wr_decode.reg_id == GY_CSR_REG_NONE) ? RespSlverr : RespOkay;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // ---- Registers ------------------------------------------------------------

  gy_csr_decode_t             rd_decode;
  logic           [     31:0] rd_view;
  logic                       commit_start;
  gy_sess_t                   select;
  logic           [      2:0] irq_status;
  logic           [      2:0] irq_enable;
  logic           [PORTS-1:0] rxq_cnt_queued;
  logic           [PORTS-1:0] rxq_cnt_dropped;
  gy_pcnt_set_t   [PORTS-1:0] cnt_axil_port;

  gy_csr_regs #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .ORDERS  (ORDERS)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (top_ready),
      .axil_regs_wr             (wr_fire),
      .axil_regs_wr_decode      (wr_decode),
      .axil_regs_wr_data        (w_data_q),
      .axil_regs_wr_strb        (w_strb_q),
      .axil_regs_rd_decode      (rd_decode),
      .regs_axil_rd_data        (rd_view),
      .regs_axil_cfg_pending    (cfg_pending),
      .regs_axil_commit_start   (commit_start),
      .regs_axil_select         (select),
      .regs_axil_irq_status     (irq_status),
      .regs_axil_irq_enable     (irq_enable),
      .csr_session_cfg          (csr_session_cfg),
      .csr_session_tmr          (csr_session_tmr),
      .csr_session_cmd          (csr_session_cmd),
      .session_csr_cfg_done     (session_csr_cfg_done),
      .session_csr_event_valid  (session_csr_event_valid),
      .session_csr_event_session(session_csr_event_session),
      .session_hot              (session_hot),
      .session_csr_wait         (session_csr_wait),
      .csr_tpl_wr               (csr_tpl_wr),
      .csr_mtpl_wr              (csr_mtpl_wr),
      .csr_rxparse_cam_wr       (csr_rxparse_cam_wr),
      .csr_time_rx_offset       (csr_time_rx_offset),
      .csr_time_tx_offset       (csr_time_tx_offset),
      .csr_time_tick_step       (csr_time_tick_step),
      .irq                      (irq),
      .rxq_regs_queued          (rxq_cnt_queued),
      .rxq_regs_dropped         (rxq_cnt_dropped),
      .cnt_regs_port            (cnt_axil_port)
  );

  // ---- Counters -------------------------------------------------------------

  logic                     axil_cnt_rd_req;
  logic    [SESS_IDX_W-1:0] axil_cnt_rd_index;
  gy_cnt_e                  axil_cnt_rd_counter;
  logic                     cnt_axil_rd_take;
  logic                     cnt_axil_rd_done;
  logic    [  GY_CNT_W-1:0] cnt_axil_rd_data;
  logic    [     PORTS-1:0] txq_cnt_dropped;

  gy_csr_cnt #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_cnt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .txspec_commit        (txspec_commit),
      .tcprx_csr_cnt        (tcprx_csr_cnt),
      .rxparse_verdict      (rxparse_verdict),
      .mac_csr_rx_good      (mac_csr_rx_good),
      .mac_csr_rx_drop_valid(mac_csr_rx_drop_valid),
      .mac_csr_rx_drop      (mac_csr_rx_drop),
      .mac_csr_tx_frame     (mac_csr_tx_frame),
      .mac_csr_tx_killed    (mac_csr_tx_killed),
      .rxq_cnt_queued       (rxq_cnt_queued),
      .rxq_cnt_dropped      (rxq_cnt_dropped),
      .txq_cnt_dropped      (txq_cnt_dropped),
      .axil_cnt_rd_req      (axil_cnt_rd_req),
      .axil_cnt_rd_index    (axil_cnt_rd_index),
      .axil_cnt_rd_counter  (axil_cnt_rd_counter),
      .cnt_axil_rd_take     (cnt_axil_rd_take),
      .cnt_axil_rd_done     (cnt_axil_rd_done),
      .cnt_axil_rd_data     (cnt_axil_rd_data),
      .cnt_axil_port        (cnt_axil_port),
      .cnt_init_done        (csr_init_done)
  );

  // ---- Read channel ---------------------------------------------------------
  // The decode and the read mux take one cycle. A session counter read waits
  // for a free slot in the counter pipeline and returns from its stage 2.

  logic        ar_pend_q;
  logic [15:0] ar_addr_q;
  logic        rd_wait_q;
  logic        ar_fire;
  logic        rd_fire;
  logic        rd_counter;
  logic        select_ok;

  assign s_axil_arready      = top_ready && !ar_pend_q && !s_axil_rvalid;
  assign ar_fire             = s_axil_arvalid && s_axil_arready;
  assign rd_decode           = gy_csr_decode(ar_addr_q, PORTS);
  assign select_ok           = (32'(select) < SESSIONS);
  assign rd_counter          = (rd_decode.reg_id == GY_CSR_REG_SESS_CNT) && select_ok;
  assign rd_fire             = ar_pend_q && !rd_wait_q && !rd_counter;

  // Counter request, held until the pipeline takes it
  assign axil_cnt_rd_index   = select[SESS_IDX_W-1:0];
  assign axil_cnt_rd_counter = gy_cnt_e'(rd_decode.index[1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pend_q       <= 1'b0;
      ar_addr_q       <= '0;
      rd_wait_q       <= 1'b0;
      axil_cnt_rd_req <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_pend_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (rd_fire || cnt_axil_rd_done) begin
        ar_pend_q <= 1'b0;
      end
      if (ar_pend_q && !rd_wait_q && rd_counter) begin
        rd_wait_q       <= 1'b1;
        axil_cnt_rd_req <= 1'b1;
      end else begin
        if (cnt_axil_rd_take) begin
          axil_cnt_rd_req <= 1'b0;
        end
        if (cnt_axil_rd_done) begin
          rd_wait_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RespOkay;
    end else if (rd_fire || cnt_axil_rd_done) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= rd_fire ? rd_view : cnt_axil_rd_data;
      s_axil_rresp  <= (rd_fire && (rd_decode.reg_id == GY_CSR_REG_NONE)) ? RespSlverr : RespOkay;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // ---- Host queues ----------------------------------------------------------

  gy_csr_rxq #(
      .PORTS(PORTS)
  ) u_rxq (
      .clk             (clk),
      .rst_n           (rst_n),
      .mac_rxparse_beat(mac_rxparse_beat),
      .rxparse_verdict (rxparse_verdict),
      .time_frame_rx_ts(time_frame_rx_ts),
      .host_rx_tvalid  (host_rx_tvalid),
      .host_rx_tready  (host_rx_tready),
      .host_rx_tdata   (host_rx_tdata),
      .host_rx_tkeep   (host_rx_tkeep),
      .host_rx_tlast   (host_rx_tlast),
      .host_rx_tuser   (host_rx_tuser),
      .rxq_cnt_queued  (rxq_cnt_queued),
      .rxq_cnt_dropped (rxq_cnt_dropped)
  );

  gy_csr_txq #(
      .PORTS(PORTS)
  ) u_txq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_ready             (top_ready),
      .host_tx_tvalid        (host_tx_tvalid),
      .host_tx_tready        (host_tx_tready),
      .host_tx_tdata         (host_tx_tdata),
      .host_tx_tkeep         (host_tx_tkeep),
      .host_tx_tlast         (host_tx_tlast),
      .host_tx_tuser         (host_tx_tuser),
      .csr_txsched_host_req  (csr_txsched_host_req),
      .txsched_csr_host_grant(txsched_csr_host_grant),
      .csr_txspec_host_beat  (csr_txspec_host_beat),
      .txspec_csr_host_pop   (txspec_csr_host_pop),
      .txq_cnt_dropped       (txq_cnt_dropped)
  );

endmodule
