// =============================================================================
// tb_gy_csr.sv : gy_csr unit testbench
// =============================================================================

module tb_gy_csr;
  import gy_pkg::*;

  parameter bit SMALL = 1'b0;

  localparam int unsigned PORTS = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS;
  localparam int unsigned SESSIONS = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS;
  localparam int unsigned ORDERS = SMALL ? GY_SMALL_ORDERS : GY_LARGE_ORDERS;
  localparam int unsigned OFFSET_W = GY_NS_W + GY_FRAC_W;

  // ---- Register map, typed from the interface specification -----------------
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] BUILD = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] EVENT_LO = 16'h0018;
  localparam logic [15:0] EVENT_HI = 16'h001C;
  localparam logic [15:0] TIME_RX_NS_0 = 16'h0020;
  localparam logic [15:0] TIME_TICK_STEP = 16'h00F0;
  localparam logic [15:0] SHADOW_PORT = 16'h0040;
  localparam logic [15:0] SHADOW_ISS = 16'h0044;
  localparam logic [15:0] RESERVED_0 = 16'h0048;
  localparam logic [15:0] RESERVED_1 = 16'h004C;
  localparam logic [15:0] RESERVED_2 = 16'h0050;
  localparam logic [15:0] SHADOW_TIMERS = 16'h0054;
  localparam logic [15:0] SHADOW_THR_N = 16'h0058;
  localparam logic [15:0] SHADOW_THR_W = 16'h005C;
  localparam logic [15:0] SHADOW_RTO = 16'h0060;
  localparam logic [15:0] SHADOW_COMMIT = 16'h0064;
  localparam logic [15:0] SHADOW_KEEPALIVE = 16'h0090;
  localparam logic [15:0] SHADOW_CLOSE = 16'h0094;
  localparam logic [15:0] SHADOW_RECONNECT = 16'h0098;
  localparam logic [15:0] SESSION_CMD = 16'h0068;
  localparam logic [15:0] TPL_ADDR = 16'h0070;
  localparam logic [15:0] TPL_DATA = 16'h0074;
  localparam logic [15:0] MTPL_ADDR = 16'h0078;
  localparam logic [15:0] MTPL_DATA = 16'h007C;
  localparam logic [15:0] CAM_REMOTE_IP = 16'h0080;
  localparam logic [15:0] CAM_LOCAL_IP = 16'h0084;
  localparam logic [15:0] CAM_PORTS = 16'h0088;
  localparam logic [15:0] CAM_CTRL = 16'h008C;
  localparam logic [15:0] SESSION_SELECT = 16'h0100;
  localparam logic [15:0] SESSION_STATE = 16'h0104;
  localparam logic [15:0] SESSION_SND_UNA = 16'h0108;
  localparam logic [15:0] SESSION_SND_NXT = 16'h010C;
  localparam logic [15:0] SESSION_OUT_VSEQ = 16'h0110;
  localparam logic [15:0] SESSION_IN_VSEQ = 16'h0114;
  localparam logic [15:0] CNT_RETRANSMIT = 16'h0118;
  localparam logic [15:0] PORT_CNT_BASE = 16'h0200;

  // Port counter offsets
  localparam int RX_GOOD = 0;
  localparam int RX_RUNT = 1;
  localparam int RX_HOST = 5;
  localparam int RX_HOST_DROP = 6;
  localparam int TX_FRAMES = 7;
  localparam int TX_KILLED = 8;
  localparam int TX_HOST_DROP = 9;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ---- Clock, reset and start-up --------------------------------------------
  logic clk;
  logic rst_n = 1'b0;
  logic top_ready;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---- DUT signals ----------------------------------------------------------
  logic                                          s_axil_awvalid = 1'b0;
  logic                                          s_axil_awready;
  logic             [        15:0]               s_axil_awaddr = '0;
  logic                                          s_axil_wvalid = 1'b0;
  logic                                          s_axil_wready;
  logic             [        31:0]               s_axil_wdata = '0;
  logic             [         3:0]               s_axil_wstrb = '0;
  logic                                          s_axil_bvalid;
  logic                                          s_axil_bready = 1'b0;
  logic             [         1:0]               s_axil_bresp;
  logic                                          s_axil_arvalid = 1'b0;
  logic                                          s_axil_arready;
  logic             [        15:0]               s_axil_araddr = '0;
  logic                                          s_axil_rvalid;
  logic                                          s_axil_rready = 1'b0;
  logic             [        31:0]               s_axil_rdata;
  logic             [         1:0]               s_axil_rresp;
  logic                                          irq;
  gy_sess_cfg_wr_t                               csr_session_cfg;
  gy_sess_tmr_t                                  csr_session_tmr;
  logic             [SESSIONS-1:0]               session_csr_wait = '0;
  gy_sess_cmd_t                                  csr_session_cmd;
  logic                                          session_csr_cfg_done = 1'b0;
  logic                                          session_csr_event_valid = 1'b0;
  gy_sess_t                                      session_csr_event_session = '0;
  gy_sess_hot_t     [SESSIONS-1:0]               session_hot;
  gy_tpl_wr_t                                    csr_tpl_wr;
  gy_mtpl_wr_t                                   csr_mtpl_wr;
  gy_cam_wr_t                                    csr_rxparse_cam_wr;
  logic             [   PORTS-1:0][OFFSET_W-1:0] csr_time_rx_offset;
  logic             [   PORTS-1:0][OFFSET_W-1:0] csr_time_tx_offset;
  gy_tick_step_t                                 csr_time_tick_step;
  logic             [   PORTS-1:0]               mac_csr_rx_good = '0;
  logic             [   PORTS-1:0]               mac_csr_rx_drop_valid = '0;
  gy_rxdrop_e       [   PORTS-1:0]               mac_csr_rx_drop = '0;
  logic             [   PORTS-1:0]               mac_csr_tx_frame = '0;
  logic             [   PORTS-1:0]               mac_csr_tx_killed = '0;
  gy_rx_verdict_t   [   PORTS-1:0]               rxparse_verdict;
  gy_cnt_evt_t      [   PORTS-1:0]               tcprx_csr_cnt = '0;
  gy_tx_commit_t    [   PORTS-1:0]               txspec_commit = '0;
  gy_rx_beat_t      [   PORTS-1:0]               mac_rxparse_beat;
  gy_ts_t           [   PORTS-1:0]               time_frame_rx_ts;
  logic                                          host_rx_tvalid;
  logic                                          host_rx_tready = 1'b0;
  logic             [        63:0]               host_rx_tdata;
  logic             [         7:0]               host_rx_tkeep;
  logic                                          host_rx_tlast;
  gy_host_rx_user_t                              host_rx_tuser;
  logic                                          host_tx_tvalid = 1'b0;
  logic                                          host_tx_tready;
  logic             [        63:0]               host_tx_tdata = '0;
  logic             [         7:0]               host_tx_tkeep = '0;
  logic                                          host_tx_tlast = 1'b0;
  gy_port_t                                      host_tx_tuser = '0;
  logic             [   PORTS-1:0]               csr_txsched_host_req;
  logic             [   PORTS-1:0]               txsched_csr_host_grant;
  gy_tx_beat_t      [   PORTS-1:0]               csr_txspec_host_beat;
  logic             [   PORTS-1:0]               txspec_csr_host_pop;
  logic                                          csr_init_done;

  gy_csr #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (top_ready),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .irq                      (irq),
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
      .mac_csr_rx_good          (mac_csr_rx_good),
      .mac_csr_rx_drop_valid    (mac_csr_rx_drop_valid),
      .mac_csr_rx_drop          (mac_csr_rx_drop),
      .mac_csr_tx_frame         (mac_csr_tx_frame),
      .mac_csr_tx_killed        (mac_csr_tx_killed),
      .rxparse_verdict          (rxparse_verdict),
      .tcprx_csr_cnt            (tcprx_csr_cnt),
      .txspec_commit            (txspec_commit),
      .mac_rxparse_beat         (mac_rxparse_beat),
      .time_frame_rx_ts         (time_frame_rx_ts),
      .host_rx_tvalid           (host_rx_tvalid),
      .host_rx_tready           (host_rx_tready),
      .host_rx_tdata            (host_rx_tdata),
      .host_rx_tkeep            (host_rx_tkeep),
      .host_rx_tlast            (host_rx_tlast),
      .host_rx_tuser            (host_rx_tuser),
      .host_tx_tvalid           (host_tx_tvalid),
      .host_tx_tready           (host_tx_tready),
      .host_tx_tdata            (host_tx_tdata),
      .host_tx_tkeep            (host_tx_tkeep),
      .host_tx_tlast            (host_tx_tlast),
      .host_tx_tuser            (host_tx_tuser),
      .csr_txsched_host_req     (csr_txsched_host_req),
      .txsched_csr_host_grant   (txsched_csr_host_grant),
      .csr_txspec_host_beat     (csr_txspec_host_beat),
      .txspec_csr_host_pop      (txspec_csr_host_pop),
      .csr_init_done            (csr_init_done)
  );

  // Per-port stimulus lives in unpacked arrays, one element per driving process
  gy_rx_beat_t tb_beat [PORTS];
  gy_ts_t      tb_ts   [PORTS];
  logic        tb_grant[PORTS];
  logic        tb_pop  [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_stim
    assign mac_rxparse_beat[p]       = tb_beat[p];
    assign time_frame_rx_ts[p]       = tb_ts[p];
    assign txsched_csr_host_grant[p] = tb_grant[p];
    assign txspec_csr_host_pop[p]    = tb_pop[p];
  end : g_stim

  // Ports open one cycle after the clearing sweep, as at the top level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_ready <= 1'b0;
    end else begin
      top_ready <= csr_init_done;
    end
  end

  // ---- Bookkeeping ----------------------------------------------------------
  int    errors = 0;
  string test_name;
  string case_name;
  int    seed = 1;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR: [%0t] %s", $time, msg);
  endfunction

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] exp);
    if (got !== exp) begin
      fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
    end
  endtask

  // ---- AXI4-Lite master -----------------------------------------------------
  // Mode 0 presents AW and W together, 1 AW first, 2 W first.

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int mode = 0);
    fork
      begin
        if (mode == 2) repeat (3) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        if (mode == 1) repeat (3) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input int mode = 0);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp, mode);
    if (resp !== OKAY) fail($sformatf("write 0x%04h: response %0d", addr, resp));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] exp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read 0x%04h: response %0d", addr, resp));
    check32($sformatf("read 0x%04h", addr), data, exp);
  endtask

  task automatic rd_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read 0x%04h: response %0d", addr, resp));
  endtask

  function automatic logic [15:0] port_cnt_addr(input int port, input int index);
    return PORT_CNT_BASE + 16'(64 * port) + 16'(4 * index);
  endfunction

  // ---- Reset and start-up ---------------------------------------------------
  // Ready signals must stay low until top_ready, and the sweep must end.

  task automatic start_up();
    int waited;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    waited = 0;
    while (!top_ready) begin
      @(posedge clk);
      waited++;
      if (!top_ready && (s_axil_awready || s_axil_wready || s_axil_arready || host_tx_tready)) begin
        fail("a ready is high before top_ready");
      end
      if (waited > SESSIONS + 20) begin
        fail("csr_init_done did not rise");
        break;
      end
    end
  endtask

  // ---- Write pulse monitor --------------------------------------------------

  gy_sess_cfg_wr_t cfg_seen [$];
  gy_sess_tmr_t    tmr_seen [$];
  gy_sess_cmd_t    cmd_seen [$];
  gy_tpl_wr_t      tpl_seen [$];
  gy_mtpl_wr_t     mtpl_seen[$];
  gy_cam_wr_t      cam_seen [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (csr_session_cfg.valid) cfg_seen.push_back(csr_session_cfg);
      if (csr_session_cfg.valid) tmr_seen.push_back(csr_session_tmr);
      if (csr_session_cmd.valid) cmd_seen.push_back(csr_session_cmd);
      if (csr_tpl_wr.valid) tpl_seen.push_back(csr_tpl_wr);
      if (csr_mtpl_wr.valid) mtpl_seen.push_back(csr_mtpl_wr);
      if (csr_rxparse_cam_wr.valid) cam_seen.push_back(csr_rxparse_cam_wr);
    end
  end

  // ===========================================================================
  // ---- Test: registers ------------------------------------------------------
  // ===========================================================================

  task automatic test_regs();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [15:0] bad_addr[$];

    // Identification
    rd_check(ID, 32'h4759_544F);
    rd_check(VERSION, 32'h0001_0000);
    rd_check(BUILD, (32'(ORDERS) << 16) | (32'(SESSIONS) << 8) | 32'(PORTS));
    rd_check(STATUS, 32'h1);

    // RO registers ignore writes and answer OKAY
    wr(ID, 32'hFFFF_FFFF);
    rd_check(ID, 32'h4759_544F);
    wr(SESSION_STATE, 32'hFFFF_FFFF);

    // Reset values of the timer registers
    rd_check(SHADOW_KEEPALIVE, 32'h0);
    rd_check(SHADOW_CLOSE, 32'h03E8_03E8);
    rd_check(SHADOW_RECONNECT, 32'h0);

    // Reserved addresses read zero, ignore writes and answer OKAY
    wr(RESERVED_0, 32'hFFFF_FFFF);
    wr(RESERVED_1, 32'hFFFF_FFFF);
    wr(RESERVED_2, 32'hFFFF_FFFF);
    rd_check(RESERVED_0, 32'h0);
    rd_check(RESERVED_1, 32'h0);
    rd_check(RESERVED_2, 32'h0);
    // RW registers, read back through their field masks, in all channel orders
    for (int i = 0; i < 3; i++) begin
      value = $urandom();
      wr(IRQ_ENABLE, value, i);
      rd_check(IRQ_ENABLE, value & 32'h7);
      value = $urandom();
      wr(SHADOW_PORT, value, i);
      rd_check(SHADOW_PORT, (PORTS > 1) ? (value & 32'h1) : 32'h0);
      value = $urandom();
      wr(SHADOW_ISS, value, i);
      rd_check(SHADOW_ISS, value);
      value = $urandom();
      wr(SHADOW_KEEPALIVE, value, i);
      rd_check(SHADOW_KEEPALIVE, value & 32'h0000_FFFF);
      value = $urandom();
      wr(SHADOW_CLOSE, value, i);
      rd_check(SHADOW_CLOSE, value);
      value = $urandom();
      wr(SHADOW_RECONNECT, value, i);
      rd_check(SHADOW_RECONNECT, value);
      value = $urandom();
      wr(SHADOW_TIMERS, value, i);
      rd_check(SHADOW_TIMERS, value);
      value = $urandom();
      wr(SHADOW_THR_N, value, i);
      rd_check(SHADOW_THR_N, value & 32'h1F);
      value = $urandom();
      wr(SHADOW_THR_W, value, i);
      rd_check(SHADOW_THR_W, value);
      value = $urandom();
      wr(SHADOW_RTO, value, i);
      rd_check(SHADOW_RTO, value & 32'h000F_FFFF);
      value = $urandom();
      wr(TPL_ADDR, value, i);
      rd_check(TPL_ADDR, value & 32'h0000_0F3F);
      value = $urandom();
      wr(MTPL_ADDR, value, i);
      rd_check(MTPL_ADDR, value & 32'h0000_3F0F);
      value = $urandom();
      wr(CAM_REMOTE_IP, value, i);
      rd_check(CAM_REMOTE_IP, value);
      value = $urandom();
      wr(CAM_LOCAL_IP, value, i);
      rd_check(CAM_LOCAL_IP, value);
      value = $urandom();
      wr(CAM_PORTS, value, i);
      rd_check(CAM_PORTS, value);
      value = $urandom();
      wr(SESSION_SELECT, value, i);
      rd_check(SESSION_SELECT, value & 32'h3F);
    end

    // Byte strobes
    wr(SHADOW_ISS, 32'h1122_3344);
    axi_write(SHADOW_ISS, 32'hAABB_CCDD, 4'b0101, resp);
    if (resp !== OKAY) fail("strobed write response");
    rd_check(SHADOW_ISS, 32'h11BB_33DD);

    // Time offsets reach the outputs as {ns, frac}
    for (int p = 0; p < PORTS; p++) begin
      logic [31:0] rx_ns;
      logic [31:0] rx_frac;
      logic [31:0] tx_ns;
      logic [31:0] tx_frac;
      rx_ns   = $urandom();
      rx_frac = $urandom();
      tx_ns   = $urandom();
      tx_frac = $urandom();
      wr(TIME_RX_NS_0 + 16'(16 * p), rx_ns);
      wr(TIME_RX_NS_0 + 16'(16 * p) + 16'h4, rx_frac);
      wr(TIME_RX_NS_0 + 16'(16 * p) + 16'h8, tx_ns);
      wr(TIME_RX_NS_0 + 16'(16 * p) + 16'hC, tx_frac);
      rd_check(TIME_RX_NS_0 + 16'(16 * p), rx_ns & 32'h3FFF_FFFF);
      rd_check(TIME_RX_NS_0 + 16'(16 * p) + 16'h4, rx_frac & 32'hFFFF);
      rd_check(TIME_RX_NS_0 + 16'(16 * p) + 16'h8, tx_ns & 32'h3FFF_FFFF);
      rd_check(TIME_RX_NS_0 + 16'(16 * p) + 16'hC, tx_frac & 32'hFFFF);
      if (csr_time_rx_offset[p] !== {rx_ns[29:0], rx_frac[15:0]}) fail("receive offset output");
      if (csr_time_tx_offset[p] !== {tx_ns[29:0], tx_frac[15:0]}) fail("transmit offset output");
    end

    // Tick step: reset value, a write, and writes out of range ignored
    if (csr_time_tick_step !== gy_tick_step_t'(8)) fail("tick step reset value");
    rd_check(TIME_TICK_STEP, 32'd8);
    wr(TIME_TICK_STEP, 32'd64);
    rd_check(TIME_TICK_STEP, 32'd64);
    if (csr_time_tick_step !== gy_tick_step_t'(64)) fail("tick step output");
    wr(TIME_TICK_STEP, 32'd0);
    rd_check(TIME_TICK_STEP, 32'd64);
    wr(TIME_TICK_STEP, 32'd3126);
    rd_check(TIME_TICK_STEP, 32'd64);
    wr(TIME_TICK_STEP, 32'd8);
    rd_check(TIME_TICK_STEP, 32'd8);

    // Write-only registers read as zero
    rd_check(SESSION_CMD, 32'h0);
    rd_check(TPL_DATA, 32'h0);
    rd_check(MTPL_DATA, 32'h0);
    rd_check(CAM_CTRL, 32'h0);

    // Unmapped addresses answer SLVERR and have no effect
    bad_addr = '{
        16'h009C,
        16'h00FC,
        16'h006C,
        16'h0128,
        16'h0045,
        16'h0102,
        16'h01FC,
        16'h0228,
        16'h023C,
        16'h1000,
        16'hFFFC,
        16'h8000,
        16'h0001,
        16'h0022,
        16'h0119,
        16'h0203,
        16'h0206,
        16'h01FE
    };
    if (PORTS == 1) begin
      bad_addr.push_back(16'h0030);
      bad_addr.push_back(16'h003C);
      bad_addr.push_back(16'h0240);
      bad_addr.push_back(16'h0260);
    end
    wr(SHADOW_ISS, 32'h5555_AAAA);
    foreach (bad_addr[i]) begin
      axi_read(bad_addr[i], data, resp);
      if (resp !== SLVERR) fail($sformatf("read 0x%04h: no SLVERR", bad_addr[i]));
      axi_write(bad_addr[i], 32'hFFFF_FFFF, 4'hF, resp, i % 3);
      if (resp !== SLVERR) fail($sformatf("write 0x%04h: no SLVERR", bad_addr[i]));
    end
    rd_check(SHADOW_ISS, 32'h5555_AAAA);
    if (tpl_seen.size() + mtpl_seen.size() + cam_seen.size() + cmd_seen.size() + cfg_seen.size()
        != 0) begin
      fail("a pulse followed a write");
    end

    // Session events, interrupt status and enable
    wr(IRQ_ENABLE, 32'h0);
    wr(IRQ_STATUS, 32'h7);
    rd_check(IRQ_STATUS, 32'h0);
    begin
      int s_a;
      int s_b;
      logic [63:0] expect_events;
      s_a = 3;
      s_b = (SESSIONS > 32) ? 40 : 6;
      expect_events = (64'd1 << s_a) | (64'd1 << s_b);
      @(posedge clk);
      session_csr_event_valid   <= 1'b1;
      session_csr_event_session <= gy_sess_t'(s_a);
      @(posedge clk);
      session_csr_event_session <= gy_sess_t'(s_b);
      @(posedge clk);
      session_csr_event_valid <= 1'b0;
      repeat (2) @(posedge clk);
      rd_check(EVENT_LO, expect_events[31:0]);
      rd_check(EVENT_HI, expect_events[63:32]);
      rd_check(IRQ_STATUS, 32'h1);
      if (irq !== 1'b0) fail("irq high while disabled");
      wr(IRQ_ENABLE, 32'h1);
      repeat (3) @(posedge clk);
      if (irq !== 1'b1) fail("irq low while enabled and pending");
      wr(EVENT_LO, 32'(1 << s_a));
      rd_check(EVENT_LO, expect_events[31:0] & ~32'(1 << s_a));
      wr(IRQ_STATUS, 32'h1);
      repeat (3) @(posedge clk);
      if (irq !== 1'b0) fail("irq high after W1C");
      rd_check(IRQ_STATUS, 32'h0);
    end

    // An event in the cycle of its W1C write stays set
    begin
      logic [1:0] resp_ev;
      fork
        axi_write(EVENT_LO, 32'h4, 4'hF, resp_ev);
        begin
          // The write completes at the edge after both handshakes
          do @(posedge clk); while (!(s_axil_awvalid && s_axil_awready));
          session_csr_event_valid   <= 1'b1;
          session_csr_event_session <= gy_sess_t'(2);
          @(posedge clk);
          session_csr_event_valid <= 1'b0;
        end
      join
      if (resp_ev !== OKAY) fail("W1C write response");
      rd_value(EVENT_LO, data);
      if (data[2] !== 1'b1) fail("event lost against its W1C write");
      wr(EVENT_LO, data);
      rd_check(EVENT_LO, 32'h0);
    end

    // Session status from the hot fields of SESSION_SELECT
    for (int i = 0; i < 6; i++) begin
      int           s;
      gy_sess_hot_t hot;
      s              = $urandom_range(SESSIONS - 1);
      hot.tcp_state  = gy_tcp_state_e'($urandom_range(8));
      hot.ven_state  = gy_ven_state_e'($urandom_range(4));
      hot.port       = gy_port_t'($urandom_range(PORTS - 1));
      hot.arm_ok     = 1'($urandom());
      hot.snd_una    = $urandom();
      hot.snd_nxt    = $urandom();
      hot.send_limit = $urandom();
      hot.out_vseq   = $urandom();
      hot.in_vseq    = $urandom();
      session_hot[s] <= hot;
      session_csr_wait[s] <= 1'(i);
      wr(SESSION_SELECT, 32'(s));
      rd_check(SESSION_STATE, (32'(i % 2) << 9) | (32'(hot.arm_ok) << 8) | (32'(hot.ven_state) << 4)
               | 32'(hot.tcp_state));
      rd_check(SESSION_SND_UNA, hot.snd_una);
      rd_check(SESSION_SND_NXT, hot.snd_nxt);
      rd_check(SESSION_OUT_VSEQ, hot.out_vseq);
      rd_check(SESSION_IN_VSEQ, hot.in_vseq);
    end
  endtask

  // ===========================================================================
  // ---- Test: shadow commit --------------------------------------------------
  // ===========================================================================

  typedef struct {
    logic [31:0] port;
    logic [31:0] iss;
    logic [31:0] timers;
    logic [31:0] thr_n;
    logic [31:0] thr_w;
    logic [31:0] rto;
    logic [31:0] keepalive;
    logic [31:0] close;
    logic [31:0] reconnect;
  } shadow_t;

  function automatic shadow_t random_shadow();
    shadow_t value;
    value.port    = $urandom();
    value.iss     = $urandom();
    value.timers  = $urandom();
    value.thr_n   = $urandom();
    value.thr_w   = $urandom();
    value.rto       = $urandom();
    value.keepalive = $urandom();
    value.close     = $urandom();
    value.reconnect = $urandom();
    return value;
  endfunction

  task automatic write_shadow(input shadow_t value);
    wr(SHADOW_PORT, value.port);
    wr(SHADOW_ISS, value.iss);
    wr(SHADOW_TIMERS, value.timers);
    wr(SHADOW_THR_N, value.thr_n);
    wr(SHADOW_THR_W, value.thr_w);
    wr(SHADOW_RTO, value.rto);
    wr(SHADOW_KEEPALIVE, value.keepalive);
    wr(SHADOW_CLOSE, value.close);
    wr(SHADOW_RECONNECT, value.reconnect);
  endtask

  // Header template word 10 of a session, the only source of MSS and scale
  task automatic write_mss_word(input int session, input logic [31:0] word);
    wr(TPL_ADDR, 32'(session) | (32'd10 << 8));
    wr(TPL_DATA, word);
  endtask

  task automatic check_cfg(input gy_sess_cfg_wr_t got, input gy_sess_tmr_t got_tmr, input int session,
                           input shadow_t value, input logic [31:0] mss_word);
    if (!got.valid) fail("commit pulse without valid");
    if (got.session !== gy_sess_t'(session))
      fail($sformatf("commit session %0d, expected %0d", got.session, session));
    if (got.cfg.port !== ((PORTS > 1) ? gy_port_t'(value.port[0]) : '0)) fail("commit port");
    check32("commit iss", got.cfg.iss, value.iss);
    check32("commit mss", 32'(got.cfg.mss), mss_word & 32'hFFFF);
    check32("commit wscale", 32'(got.cfg.rcv_wscale), (mss_word >> 16) & 32'hF);
    check32("commit keepalive", 32'(got_tmr.keepalive_ms), value.keepalive & 32'hFFFF);
    check32("commit fin-wait-2", 32'(got_tmr.fin_wait_2_ms), value.close & 32'hFFFF);
    check32("commit time-wait", 32'(got_tmr.time_wait_ms), value.close >> 16);
    check32("commit first wait", 32'(got_tmr.reconnect_first_ms), value.reconnect & 32'hFFFF);
    check32("commit max wait", 32'(got_tmr.reconnect_max_ms), value.reconnect >> 16);
    check32("commit heartbeat", 32'(got.cfg.hb_interval_ms), value.timers & 32'hFFFF);
    check32("commit silence", 32'(got.cfg.silence_ms), value.timers >> 16);
    check32("commit throttle n", 32'(got.cfg.throttle_n), value.thr_n & 32'h1F);
    check32("commit throttle w", got.cfg.throttle_w, value.thr_w);
    check32("commit rto", 32'(got.cfg.rto_min_ms), value.rto & 32'hFFFF);
    check32("commit retries", 32'(got.cfg.retry_limit), (value.rto >> 16) & 32'hF);
  endtask

  task automatic test_shadow();
    shadow_t first;
    shadow_t second;
    int      s_a;
    int      s_b;
    bit          held_done;
    bit          commit_done;
    bit          timer_done;
    int          held_cycles;
    logic [31:0] mss_a;
    logic [31:0] mss_a_next;

    s_a = 5;
    s_b = SESSIONS - 2;
    first = random_shadow();
    second = random_shadow();

    // Word 10 of session A, while session B keeps 536 and scale 0
    mss_a      = $urandom();
    mss_a_next = $urandom();
    write_mss_word(s_a, mss_a);

    // A write with bit 31 clear commits nothing
    write_shadow(first);
    wr(SHADOW_COMMIT, 32'(s_a));
    repeat (4) @(posedge clk);
    if (cfg_seen.size() != 0) fail("commit without bit 31");

    // Commit session A
    wr(SHADOW_COMMIT, 32'h8000_0000 | 32'(s_a));
    repeat (2) @(posedge clk);
    if (cfg_seen.size() != 1) fail($sformatf("%0d commit pulses", cfg_seen.size()));
    else check_cfg(cfg_seen.pop_front(), tmr_seen.pop_front(), s_a, first, mss_a);
    rd_check(SHADOW_COMMIT, 32'h8000_0000 | 32'(s_a));

    // While pending, a shadow write for another session and a commit are held
    // off, and other registers stay writable.
    held_done   = 0;
    commit_done = 0;
    held_cycles = 0;
    fork
      begin
        wr(SHADOW_ISS, second.iss);
        held_done = 1;
      end
      begin
        repeat (30) begin
          @(posedge clk);
          if (s_axil_awvalid && s_axil_awready) fail("shadow write accepted while pending");
          held_cycles++;
        end
        if (held_done) fail("held shadow write completed before the commit ended");
        // Release the commit: the held write goes ahead afterwards
        session_csr_cfg_done <= 1'b1;
        @(posedge clk);
        session_csr_cfg_done <= 1'b0;
      end
    join
    if (cfg_seen.size() != 0) fail("pulse while a commit was pending");
    rd_check(SHADOW_COMMIT, 32'(s_a));
    rd_check(SHADOW_ISS, second.iss);

    // Non-shadow writes pass a pending commit
    write_shadow(second);
    wr(SHADOW_COMMIT, 32'h8000_0000 | 32'(s_b));
    repeat (2) @(posedge clk);
    if (cfg_seen.size() != 1) fail("second commit pulse missing");
    else check_cfg(cfg_seen.pop_front(), tmr_seen.pop_front(), s_b, second, 32'd536);
    wr(SESSION_SELECT, 32'h3);
    rd_check(SESSION_SELECT, 32'h3);
    wr(TPL_ADDR, 32'h0000_0201);
    rd_check(TPL_ADDR, 32'h0000_0201);
    write_mss_word(s_a, mss_a_next);

    // A timer register write and a commit for the next session wait for done
    timer_done = 0;
    fork
      begin
        wr(SHADOW_RECONNECT, second.reconnect);
        timer_done = 1;
        wr(SHADOW_COMMIT, 32'h8000_0000 | 32'(s_a));
        commit_done = 1;
      end
      begin
        repeat (12) @(posedge clk);
        if (timer_done) fail("timer register write accepted while pending");
        if (commit_done || (cfg_seen.size() != 0)) fail("commit accepted while pending");
        session_csr_cfg_done <= 1'b1;
        @(posedge clk);
        session_csr_cfg_done <= 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    if (cfg_seen.size() != 1) fail("third commit pulse missing");
    else check_cfg(cfg_seen.pop_front(), tmr_seen.pop_front(), s_a, second, mss_a_next);
    rd_check(SHADOW_COMMIT, 32'h8000_0000 | 32'(s_a));
    session_csr_cfg_done <= 1'b1;
    @(posedge clk);
    session_csr_cfg_done <= 1'b0;
    rd_check(SHADOW_COMMIT, 32'(s_a));

    // A session outside the build is not committed
    if (SESSIONS < 64) begin
      wr(SHADOW_COMMIT, 32'h8000_0000 | 32'(SESSIONS));
      repeat (3) @(posedge clk);
      if (cfg_seen.size() != 0) fail("commit of a session outside the build");
      rd_check(SHADOW_COMMIT, 32'(SESSIONS));
    end
    if (held_cycles == 0) fail("hold-off window not observed");
  endtask

  // ===========================================================================
  // ---- Test: command, template and CAM pulses -------------------------------
  // ===========================================================================

  task automatic test_pulses();
    logic [31:0] data;
    logic [31:0] tpl_addr;
    logic [31:0] mtpl_addr;
    logic [31:0] remote_ip;
    logic [31:0] local_ip;
    logic [31:0] ports;
    logic [31:0] ctrl;

    // Session commands
    for (int cmd = 0; cmd < 4; cmd++) begin
      int s;
      s = $urandom_range(SESSIONS - 1);
      wr(SESSION_CMD, 32'(s) | (32'(cmd) << 8) | 32'hFFFF_0000, cmd % 3);
      repeat (2) @(posedge clk);
      if (cmd == 0) begin
        if (cmd_seen.size() != 0) fail("pulse for command 0");
      end else if (cmd_seen.size() != 1) begin
        fail($sformatf("%0d command pulses", cmd_seen.size()));
      end else begin
        gy_sess_cmd_t got;
        got = cmd_seen.pop_front();
        if (!got.valid || got.session !== gy_sess_t'(s) || got.cmd !== gy_scmd_e'(cmd)) begin
          fail($sformatf("command pulse %0d/%0d, expected %0d/%0d", got.session, got.cmd, s, cmd));
        end
      end
    end
    if (SESSIONS < 64) begin
      wr(SESSION_CMD, 32'(SESSIONS) | 32'h100);
      repeat (2) @(posedge clk);
      if (cmd_seen.size() != 0) fail("command for a session outside the build");
    end

    // Header templates
    for (int i = 0; i < 8; i++) begin
      tpl_addr = $urandom();
      data     = $urandom();
      wr(TPL_ADDR, tpl_addr);
      wr(TPL_DATA, data, i % 3);
      repeat (2) @(posedge clk);
      if (tpl_seen.size() != 1) begin
        fail($sformatf("%0d template pulses", tpl_seen.size()));
      end else begin
        gy_tpl_wr_t got;
        got = tpl_seen.pop_front();
        if (!got.valid || got.session !== tpl_addr[5:0] || got.word !== tpl_addr[11:8]
            || got.data !== data) begin
          fail("template pulse fields");
        end
      end
    end

    // Message templates
    for (int i = 0; i < 8; i++) begin
      mtpl_addr = $urandom();
      data      = $urandom();
      wr(MTPL_ADDR, mtpl_addr);
      wr(MTPL_DATA, data, i % 3);
      repeat (2) @(posedge clk);
      if (mtpl_seen.size() != 1) begin
        fail($sformatf("%0d message template pulses", mtpl_seen.size()));
      end else begin
        gy_mtpl_wr_t got;
        got = mtpl_seen.pop_front();
        if (!got.valid || got.tpl !== mtpl_addr[3:0] || got.word !== mtpl_addr[13:8]
            || got.data !== data) begin
          fail("message template pulse fields");
        end
      end
    end

    // CAM entries
    for (int i = 0; i < 6; i++) begin
      remote_ip = $urandom();
      local_ip  = $urandom();
      ports     = $urandom();
      ctrl      = $urandom();
      wr(CAM_REMOTE_IP, remote_ip);
      wr(CAM_LOCAL_IP, local_ip);
      wr(CAM_PORTS, ports);
      wr(CAM_CTRL, ctrl, i % 3);
      repeat (2) @(posedge clk);
      if (cam_seen.size() != 1) begin
        fail($sformatf("%0d CAM pulses", cam_seen.size()));
      end else begin
        gy_cam_wr_t got;
        got = cam_seen.pop_front();
        if (!got.valid || got.session !== ctrl[5:0] || got.port !== gy_port_t'(ctrl[8])
            || got.enable !== ctrl[16] || got.remote_ip !== remote_ip || got.local_ip !== local_ip
            || got.remote_port !== ports[31:16] || got.local_port !== ports[15:0]) begin
          fail("CAM pulse fields");
        end
      end
    end
  endtask

  // ===========================================================================
  // ---- Test: counters -------------------------------------------------------
  // ===========================================================================

  int unsigned    sess_count[SESSIONS][4];
  int unsigned    port_count[PORTS][10];

  // Random event sources with the model counting as it drives
  // A verdict comes with a one-beat frame of no host class, because gy_rxparse
  // gives exactly one verdict per frame.
  task automatic drive_events(input int cycles, input int hot_session, input bit verdicts);
    repeat (cycles) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        gy_tx_commit_t  commit;
        gy_cnt_evt_t    drop;
        gy_rx_verdict_t verdict;
        commit  = '0;
        drop    = '0;
        verdict = '0;
        // A source fires at most once in seven cycles, as frames do
        if ($urandom_range(6) == 0) begin
          commit.valid = 1'b1;
          commit.commit = 1'($urandom());
          commit.kind = ($urandom_range(2) == 0) ?
              GY_TXK_ACK : (($urandom_range(1) == 0) ? GY_TXK_RTX : GY_TXK_ORDER);
          commit.session =
              gy_sess_t'(($urandom_range(1) == 0) ? hot_session : $urandom_range(SESSIONS - 1));
          if (commit.commit && commit.kind == GY_TXK_RTX) sess_count[int'(commit.session)][0]++;
          if (!commit.commit && commit.kind == GY_TXK_ORDER) sess_count[int'(commit.session)][1]++;
        end
        if ($urandom_range(6) == 0) begin
          drop.valid = 1'b1;
          drop.session =
              gy_sess_t'(($urandom_range(1) == 0) ? hot_session : $urandom_range(SESSIONS - 1));
          drop.counter = GY_CNT_DROP;
          sess_count[int'(drop.session)][2]++;
        end
        if (verdicts && $urandom_range(6) == 0) begin
          gy_rx_beat_t beat;
          beat       = '0;
          beat.valid = 1'b1;
          beat.sof   = 1'b1;
          beat.eof   = 1'b1;
          beat.keep  = 8'hFF;
          tb_beat[p] <= beat;
          verdict.valid = 1'b1;
          verdict.hit = 1'($urandom());
          verdict.tcp_csum_bad = 1'($urandom());
          verdict.ip_csum_bad = ($urandom_range(3) == 0);
          verdict.drop = ($urandom_range(3) == 0) ? GY_RXDROP_ERROR : GY_RXDROP_NONE;
          verdict.session =
              gy_sess_t'(($urandom_range(1) == 0) ? hot_session : $urandom_range(SESSIONS - 1));
          if (verdict.hit && (verdict.drop == GY_RXDROP_NONE)
              && (verdict.tcp_csum_bad || verdict.ip_csum_bad))
            sess_count[int'(verdict.session)][3]++;
        end
        txspec_commit[p] <= commit;
        tcprx_csr_cnt[p] <= drop;
        if (verdicts) begin
          verdict_stage0[p] <= verdict;
          if (!verdict.valid) tb_beat[p] <= '0;
        end

        // Port events
        mac_csr_rx_good[p]       <= 1'b0;
        mac_csr_rx_drop_valid[p] <= 1'b0;
        mac_csr_tx_frame[p]      <= 1'b0;
        mac_csr_tx_killed[p]     <= 1'b0;
        if ($urandom_range(3) == 0) begin
          mac_csr_rx_good[p] <= 1'b1;
          port_count[p][RX_GOOD]++;
        end else if ($urandom_range(3) == 0) begin
          gy_rxdrop_e kind;
          kind = gy_rxdrop_e'($urandom_range(1, 4));
          mac_csr_rx_drop_valid[p] <= 1'b1;
          mac_csr_rx_drop[p]       <= kind;
          port_count[p][RX_RUNT+int'(kind)-1]++;
        end
        if ($urandom_range(3) == 0) begin
          mac_csr_tx_frame[p] <= 1'b1;
          port_count[p][TX_FRAMES]++;
        end else if ($urandom_range(5) == 0) begin
          mac_csr_tx_killed[p] <= 1'b1;
          port_count[p][TX_KILLED]++;
        end
      end
    end
    @(posedge clk);
    txspec_commit <= '0;
    tcprx_csr_cnt <= '0;
    if (verdicts) begin
      verdict_stage0 <= '{default: '0};
      tb_beat <= '{default: '0};
    end
    mac_csr_rx_good       <= '0;
    mac_csr_rx_drop_valid <= '0;
    mac_csr_tx_frame      <= '0;
    mac_csr_tx_killed     <= '0;
  endtask

  task automatic check_session_counters(input int s);
    wr(SESSION_SELECT, 32'(s));
    for (int k = 0; k < 4; k++) begin
      rd_check(CNT_RETRANSMIT + 16'(4 * k), sess_count[s][k]);
    end
  endtask

  task automatic check_port_counters();
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 10; k++) begin
        rd_check(port_cnt_addr(p, k), port_count[p][k]);
      end
    end
  endtask

  task automatic test_counters();
    int hot_session;
    hot_session = $urandom_range(SESSIONS - 1);

    // Counters start from zero
    check_session_counters(0);
    check_session_counters(SESSIONS - 1);

    // Bursts on one session exercise the forwarding, reads run meanwhile
    fork
      drive_events(3000, hot_session, 1'b1);
      begin
        repeat (40) begin
          logic [31:0] value;
          int unsigned count_low;
          int unsigned count_high;
          wr(SESSION_SELECT, 32'(hot_session));
          count_low = sess_count[hot_session][2];
          rd_value(CNT_RETRANSMIT + 16'h8, value);
          count_high = sess_count[hot_session][2];
          if (value > count_high || value + 8 < count_low) begin
            fail($sformatf(
                 "drop count %0d read during traffic, model %0d..%0d", value, count_low, count_high
                 ));
          end
          repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join
    repeat (20) @(posedge clk);

    for (int s = 0; s < SESSIONS; s++) begin
      check_session_counters(s);
    end
    check_port_counters();
  endtask

  // ===========================================================================
  // ---- Host receive ---------------------------------------------------------
  // ===========================================================================

  typedef struct {
    int       port;
    byte      data[];
    gy_host_e reason;
    gy_ts_t   ts;
  } host_frame_t;

  host_frame_t    rx_expect          [PORTS] [$];
  int             rx_received = 0;
  int             rx_skipped         [PORTS];
  bit             rx_allow_drop = 0;
  int             rx_ready_pct = 100;
  gy_rx_verdict_t verdict_stage0     [PORTS];
  gy_rx_verdict_t verdict_stage1     [PORTS];

  // Verdicts leave two cycles after the eof beat, as from gy_rxparse
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      verdict_stage1[p]  <= verdict_stage0[p];
      rxparse_verdict[p] <= verdict_stage1[p];
    end
  end

  // Each stimulus variable takes one assignment per cycle at most, so an idle
  // cycle is driven only where no frame follows in the same cycle.
  task automatic rx_idle(input int p);
    if (p >= PORTS) fail($sformatf("no port %0d", p));
    tb_beat[p]        <= '0;
    verdict_stage0[p] <= '0;
    @(posedge clk);
  endtask

  // One frame on mac_rxparse_beat, lanes unshifted, keep marks frame bytes
  // with the FCS, eof on the beat of the terminate.
  task automatic send_rx_frame(input int p, input int len, input bit lane4, input gy_host_e host,
                               input gy_rxdrop_e drop, input int gap);
    byte         bytes  [];
    int          offset;
    int          beats;
    gy_ts_t      ts;
    host_frame_t frame;

    bytes = new[len];
    foreach (bytes[i]) bytes[i] = byte'($urandom());
    offset  = lane4 ? 4 : 0;
    beats   = (len + offset) / 8 + 1;
    ts.sec  = {16'h0, 32'($urandom())};
    ts.ns   = 30'($urandom_range(999_999_999));
    ts.frac = 16'($urandom());

    // The frame is expected before it is sent, because it can leave early
    if (host != GY_HOST_NONE && drop == GY_RXDROP_NONE) begin
      frame.port   = p;
      frame.reason = host;
      frame.ts     = ts;
      frame.data   = new[len - 4];
      foreach (frame.data[i]) frame.data[i] = bytes[i];
      rx_expect[p].push_back(frame);
    end

    for (int k = 0; k < beats; k++) begin
      gy_rx_beat_t    beat;
      gy_rx_verdict_t verdict;
      beat       = '0;
      beat.valid = 1'b1;
      beat.sof   = (k == 0);
      beat.eof   = (k == beats - 1);
      beat.lane4 = lane4;
      for (int i = 0; i < 8; i++) begin
        int pos;
        pos = 8 * k + i - offset;
        if (pos >= 0 && pos < len) begin
          beat.keep[i]      = 1'b1;
          beat.data[8*i+:8] = bytes[pos];
        end else begin
          beat.data[8*i+:8] = 8'($urandom());
        end
      end
      verdict = '0;
      if (beat.eof) begin
        verdict.valid = 1'b1;
        verdict.good  = (drop == GY_RXDROP_NONE);
        verdict.drop  = drop;
        verdict.host  = host;
      end
      tb_beat[p]        <= beat;
      verdict_stage0[p] <= verdict;
      if (k == 1) tb_ts[p] <= ts;
      @(posedge clk);
    end
    repeat (gap) rx_idle(p);
  endtask

  // Host-side sink, compares every frame with the next expected one of its port
  task automatic rx_sink();
    byte              got      [$];
    gy_host_rx_user_t user;
    bit               in_frame;
    in_frame = 0;
    forever begin
      host_rx_tready <= ($urandom_range(99) < rx_ready_pct);
      @(posedge clk);
      if (host_rx_tvalid && host_rx_tready) begin
        if (!in_frame) user = host_rx_tuser;
        in_frame = 1;
        for (int i = 0; i < 8; i++) begin
          if (host_rx_tkeep[i]) got.push_back(byte'(host_rx_tdata[8*i+:8]));
        end
        if (host_rx_tlast) begin
          int p;
          bit matched;
          p       = int'(user.port);
          matched = 0;
          while (rx_expect[p].size() > 0 && !matched) begin
            host_frame_t exp;
            bit          same;
            exp = rx_expect[p].pop_front();
            same = (got.size() == exp.data.size()) && (user.reason == exp.reason)
                   && (user.ts == exp.ts);
            if (same) foreach (exp.data[i]) if (got[i] != exp.data[i]) same = 0;
            if (same) begin
              matched = 1;
            end else if (rx_allow_drop) begin
              rx_skipped[p]++;
            end else begin
              fail($sformatf(
                   "host rx port %0d: frame of %0d bytes reason %0d, expected %0d bytes reason %0d",
                   p,
                   got.size(),
                   user.reason,
                   exp.data.size(),
                   exp.reason
                   ));
              matched = 1;
            end
          end
          if (!matched) fail($sformatf("host rx port %0d: unexpected frame", p));
          rx_received++;
          got.delete();
          in_frame = 0;
        end
      end
    end
  endtask

  task automatic rx_traffic(input int p, input int frames, input int max_len, input int min_gap,
                            input int max_gap);
    for (int f = 0; f < frames; f++) begin
      int         kind;
      gy_host_e   host;
      gy_rxdrop_e drop;
      int         len;
      kind = $urandom_range(9);
      host = (kind < 5) ? gy_host_e'($urandom_range(1, 7)) : GY_HOST_NONE;
      drop = (kind == 2) ? gy_rxdrop_e'($urandom_range(1, 4)) : GY_RXDROP_NONE;
      len  = ($urandom_range(3) == 0) ? $urandom_range(64, max_len) : $urandom_range(64, 200);
      if (drop == GY_RXDROP_RUNT) len = $urandom_range(8, 63);
      send_rx_frame(p, len, 1'($urandom()), host, drop, $urandom_range(min_gap, max_gap));
    end
    rx_idle(p);
  endtask

  task automatic wait_rx_drain(input int limit);
    int waited;
    waited = 0;
    forever begin
      bit empty;
      empty = 1;
      for (int p = 0; p < PORTS; p++) if (rx_expect[p].size() != 0) empty = 0;
      if (empty || waited > limit) break;
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic run_rx_ports(input int frames, input int max_len, input int min_gap,
                              input int max_gap);
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        rx_traffic(port, frames, max_len, min_gap, max_gap);
      join_none
    end
    wait fork;
  endtask

  // One host frame per port after a drop phase, so that the sink passes every
  // dropped frame before it
  task automatic rx_markers();
    repeat (1000) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      send_rx_frame(p, 64, 1'b0, GY_HOST_OTHER, GY_RXDROP_NONE, 1);
    end
  endtask

  task automatic test_host_rx();
    logic [31:0] value;

    fork
      rx_sink();
    join_none

    // Spaced frames with backpressure: nothing may be dropped
    rx_ready_pct = 70;
    fork
      run_rx_ports(60, 300, 10, 40);
    join
    wait_rx_drain(20000);
    for (int p = 0; p < PORTS; p++) begin
      if (rx_expect[p].size() != 0)
        fail($sformatf("port %0d: %0d frames not delivered", p, rx_expect[p].size()));
      rd_check(port_cnt_addr(p, RX_HOST_DROP), 32'h0);
    end
    rd_check(IRQ_STATUS, 32'h2);
    wr(IRQ_STATUS, 32'h2);
    rd_check(IRQ_STATUS, 32'h0);

    // Back-to-back frames of every size: drops are whole frames and counted
    rx_ready_pct  = 50;
    rx_allow_drop = 1;
    fork
      run_rx_ports(80, 1518, 0, 3);
    join
    rx_ready_pct = 100;
    rx_markers();
    wait_rx_drain(20000);

    // The host stalls until the store is full
    rx_ready_pct = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int f = 0; f < 12; f++) begin
        send_rx_frame(p, $urandom_range(300, 1000), 1'($urandom()), GY_HOST_UNMATCHED,
                      GY_RXDROP_NONE, 1);
      end
    end
    repeat (50) @(posedge clk);
    rx_ready_pct = 100;
    rx_markers();
    wait_rx_drain(20000);

    for (int p = 0; p < PORTS; p++) begin
      if (rx_expect[p].size() != 0)
        fail($sformatf("port %0d: %0d frames not delivered", p, rx_expect[p].size()));
      rd_value(port_cnt_addr(p, RX_HOST_DROP), value);
      if (value == 0) fail($sformatf("port %0d: no drop counted on a full store", p));
      if (value != 32'(rx_skipped[p]))
        fail($sformatf("port %0d: %0d drops counted, %0d frames missing", p, value, rx_skipped[p]));
    end
    rd_check(IRQ_STATUS, 32'h6);

    // Frames received and counted agree
    begin
      int total;
      total = 0;
      for (int p = 0; p < PORTS; p++) begin
        rd_value(port_cnt_addr(p, RX_HOST), value);
        total += int'(value);
      end
      if (total != rx_received)
        fail($sformatf("RX_HOST total %0d, %0d frames received", total, rx_received));
    end
  endtask

  // ===========================================================================
  // ---- Host transmit --------------------------------------------------------
  // ===========================================================================

  typedef struct {byte data[];} tx_frame_t;

  tx_frame_t tx_expect        [PORTS] [$];
  int        tx_dropped       [PORTS];
  int        tx_delivered = 0;
  int        tx_pop_pct = 70;

  task automatic send_tx_frame(input int port, input int len, input bit bad_keep,
                               input int gap_pct);
    byte       bytes   [];
    int        words;
    tx_frame_t frame;
    bit        dropped;

    bytes = new[len];
    foreach (bytes[i]) bytes[i] = byte'($urandom());
    words = (len + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [ 7:0] keep;
      logic [63:0] data;
      keep = '0;
      data = {$urandom(), $urandom()};
      for (int i = 0; i < 8; i++) begin
        if (8 * w + i < len) begin
          keep[i]      = 1'b1;
          data[8*i+:8] = bytes[8*w+i];
        end
      end
      if (bad_keep && w == 0) keep = 8'hEF;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        host_tx_tvalid <= 1'b0;
        @(posedge clk);
      end
      host_tx_tvalid <= 1'b1;
      host_tx_tdata  <= data;
      host_tx_tkeep  <= keep;
      host_tx_tlast  <= (w == words - 1);
      host_tx_tuser  <= gy_port_t'(port);
      do @(posedge clk); while (!host_tx_tready);
    end

    dropped = (len > 256) || bad_keep || (port >= PORTS);
    if (dropped) begin
      tx_dropped[(port<PORTS)?port : 0]++;
    end else begin
      frame.data = bytes;
      tx_expect[port].push_back(frame);
    end
  endtask

  // Scheduler and assembler model of one port: grant a request, pop the beats
  task automatic tx_sink(input int p);
    forever begin
      byte got  [$];
      bit  done;
      @(posedge clk);
      if (!csr_txsched_host_req[p]) continue;
      repeat ($urandom_range(5)) @(posedge clk);
      if (!csr_txsched_host_req[p]) fail("host request dropped before its grant");
      tb_grant[p] <= 1'b1;
      @(posedge clk);
      tb_grant[p] <= 1'b0;
      done = 0;
      while (!done) begin
        bit pop;
        pop = ($urandom_range(99) < tx_pop_pct);
        tb_pop[p] <= pop;
        @(posedge clk);
        if (csr_txsched_host_req[p]) fail("host request high during its frame");
        if (pop) begin
          gy_tx_beat_t beat;
          beat = csr_txspec_host_beat[p];
          if (!beat.valid || beat.kill) fail("pop of an invalid host beat");
          if (beat.sof !== (got.size() == 0)) fail("host beat sof");
          for (int i = 0; i < (beat.eof ? int'(beat.bytes) : 8); i++) begin
            got.push_back(byte'(beat.data[8*i+:8]));
          end
          done = beat.eof;
        end
      end
      tb_pop[p] <= 1'b0;
      if (tx_expect[p].size() == 0) begin
        fail($sformatf("host tx port %0d: unexpected frame", p));
      end else begin
        tx_frame_t exp;
        bit        same;
        exp  = tx_expect[p].pop_front();
        same = (exp.data.size() == got.size());
        if (same) foreach (exp.data[i]) if (exp.data[i] != got[i]) same = 0;
        if (!same) begin
          int first_diff;
          first_diff = -1;
          foreach (exp.data[i])
          if (first_diff < 0 && (i >= got.size() || exp.data[i] != got[i])) first_diff = i;
          fail($sformatf(
               "host tx port %0d: frame of %0d bytes, expected %0d, first difference at %0d",
               p,
               got.size(),
               exp.data.size(),
               first_diff
               ));
        end
      end
      tx_delivered++;
    end
  endtask

  task automatic test_host_tx();
    logic [31:0] value;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      tx_dropped[p] = 0;
      fork
        tx_sink(port);
      join_none
    end

    for (int f = 0; f < 150; f++) begin
      int port;
      int len;
      int kind;
      kind = $urandom_range(19);
      port = $urandom_range(PORTS - 1);
      if (kind == 0) len = $urandom_range(257, 400);
      else if (kind == 1) len = 256;
      else if (kind == 2) len = $urandom_range(1, 8);
      else len = $urandom_range(14, 256);
      if (kind == 3 && PORTS == 1) port = 1;
      send_tx_frame(port, len, (kind == 4), (f < 75) ? 30 : 0);
    end
    host_tx_tvalid <= 1'b0;
    begin
      int waited;
      waited = 0;
      forever begin
        bit empty;
        empty = 1;
        for (int p = 0; p < PORTS; p++) if (tx_expect[p].size() != 0) empty = 0;
        if (empty || waited > 20000) break;
        @(posedge clk);
        waited++;
      end
    end
    repeat (20) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (tx_expect[p].size() != 0)
        fail($sformatf("port %0d: %0d host frames not sent", p, tx_expect[p].size()));
      rd_value(port_cnt_addr(p, TX_HOST_DROP), value);
      if (value != 32'(tx_dropped[p]))
        fail($sformatf("port %0d: %0d host drops counted, %0d expected", p, value, tx_dropped[p]));
    end
    if (tx_delivered < 100) fail($sformatf("only %0d host frames sent", tx_delivered));
  endtask

  // ===========================================================================
  // ---- Test: reset in mid-traffic -------------------------------------------
  // ===========================================================================

  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;

    wr(SHADOW_ISS, 32'hDEAD_BEEF);
    wr(IRQ_ENABLE, 32'h7);
    rx_ready_pct = 50;
    fork
      rx_sink();
    join_none
    for (int p = 0; p < PORTS; p++) tx_dropped[p] = 0;

    // Traffic everywhere, then reset at a random point
    fork
      begin
        fork
          rx_traffic(0, 20, 1518, 0, 3);
          begin
            send_tx_frame(0, 200, 0, 20);
            host_tx_tvalid <= 1'b0;
          end
          drive_events(400, 1, 1'b0);
          begin
            tb_grant[0] <= 1'b0;
            forever begin
              @(posedge clk);
              if (csr_txsched_host_req[0]) begin
                tb_grant[0] <= 1'b1;
                @(posedge clk);
                tb_grant[0] <= 1'b0;
                tb_pop[0]   <= 1'b1;
                do
                @(posedge clk);
                while (!(csr_txspec_host_beat[0].valid && csr_txspec_host_beat[0].eof));
                tb_pop[0] <= 1'b0;
              end
            end
          end
        join_any
        disable fork;
      end
      begin
        repeat ($urandom_range(150, 300)) @(posedge clk);
      end
    join_any
    disable fork;

    rst_n                 <= 1'b0;
    tb_beat               <= '{default: '0};
    verdict_stage0        <= '{default: '0};
    host_tx_tvalid        <= 1'b0;
    s_axil_awvalid        <= 1'b0;
    s_axil_wvalid         <= 1'b0;
    s_axil_arvalid        <= 1'b0;
    tb_grant              <= '{default: 1'b0};
    tb_pop                <= '{default: 1'b0};
    txspec_commit         <= '0;
    tcprx_csr_cnt         <= '0;
    mac_csr_rx_good       <= '0;
    mac_csr_rx_drop_valid <= '0;
    mac_csr_tx_frame      <= '0;
    mac_csr_tx_killed     <= '0;
    repeat (3) @(posedge clk);
    for (int p = 0; p < PORTS; p++) rx_expect[p].delete();
    for (int p = 0; p < PORTS; p++) tx_expect[p].delete();
    rx_received  = 0;
    tx_delivered = 0;
    foreach (sess_count[s, k]) sess_count[s][k] = 0;
    foreach (port_count[p, k]) port_count[p][k] = 0;

    // A read waits on the bus through reset and is taken in the first ready cycle
    rst_n          <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= ID;
    do begin
      @(posedge clk);
      if (s_axil_arready && !top_ready) fail("read taken before top_ready");
      if (host_rx_tvalid) fail("host receive output after reset");
      if (csr_txsched_host_req != '0) fail("host request after reset");
    end while (!s_axil_arready);
    if (!top_ready) fail("read taken before top_ready");
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check32("ID after reset", s_axil_rdata, 32'h4759_544F);
    s_axil_rready <= 1'b0;

    // Registers, counters and interrupts start over
    rd_check(SHADOW_ISS, 32'h0);
    rd_check(IRQ_ENABLE, 32'h0);
    rd_check(IRQ_STATUS, 32'h0);
    rd_check(SHADOW_COMMIT, 32'h0);
    check_session_counters(1);
    check_port_counters();

    // Both queues work after reset
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        tx_sink(port);
      join_none
    end
    rx_ready_pct = 100;
    fork
      rx_sink();
    join_none
    send_rx_frame(0, 100, 1'b1, GY_HOST_ARP, GY_RXDROP_NONE, 2);
    send_tx_frame(0, 120, 0, 0);
    host_tx_tvalid <= 1'b0;
    wait_rx_drain(2000);
    repeat (100) @(posedge clk);
    if (rx_expect[0].size() != 0) fail("host receive frame lost after reset");
    if (tx_expect[0].size() != 0) fail("host transmit frame lost after reset");
    axi_read(port_cnt_addr(0, RX_HOST), data, resp);
    check32("RX_HOST after reset", data, 32'h1);
    if (resp !== OKAY) fail("RX_HOST read response");
  endtask

  // ===========================================================================
  // ---- Main -----------------------------------------------------------------
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("case=%s", case_name)) case_name = "regs";
    void'($value$plusargs("seed=%d", seed));
    for (int s = 0; s < SESSIONS; s++) session_hot[s] = '0;
    for (int p = 0; p < PORTS; p++) rxparse_verdict[p] = '0;
    void'($urandom(seed));
    for (int p = 0; p < PORTS; p++) begin
      verdict_stage0[p] = '0;
      tb_beat[p]        = '0;
      tb_ts[p]          = '0;
      tb_grant[p]       = 1'b0;
      tb_pop[p]         = 1'b0;
      rx_skipped[p]     = 0;
    end

    start_up();
    case (case_name)
      "regs":     test_regs();
      "shadow":   test_shadow();
      "pulses":   test_pulses();
      "counters": test_counters();
      "host_rx":  test_host_rx();
      "host_tx":  test_host_tx();
      "reset":    test_reset();
      default:    fail($sformatf("unknown case %s", case_name));
    endcase
    repeat (10) @(posedge clk);

    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    #4_000_000;
    $display("FAIL: %s (time limit)", test_name);
    $finish;
  end

endmodule
