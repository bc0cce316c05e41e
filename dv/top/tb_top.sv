// =============================================================================
// tb_top.sv : Top-level testbench of gy_toe
// =============================================================================

`timescale 1ps / 1ps

module tb_top;
  import gy_pkg::*;

  parameter bit SMALL = 1'b1;
  localparam int unsigned PORTS    = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS;
  localparam int unsigned SESSIONS = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS;
  localparam int unsigned ORDERS   = SMALL ? GY_SMALL_ORDERS : GY_LARGE_ORDERS;

  `include "tb_dpi.svh"

  // ---- Register map ------------------------------------------------------------

  localparam logic [15:0] R_ID             = 16'h0000;
  localparam logic [15:0] R_VERSION        = 16'h0004;
  localparam logic [15:0] R_BUILD          = 16'h0008;
  localparam logic [15:0] R_STATUS         = 16'h000C;
  localparam logic [15:0] R_IRQ_STATUS     = 16'h0010;
  localparam logic [15:0] R_IRQ_ENABLE     = 16'h0014;
  localparam logic [15:0] R_TIME_RX_NS_0   = 16'h0020;
  localparam logic [15:0] R_SHADOW_PORT    = 16'h0040;
  localparam logic [15:0] R_SHADOW_ISS     = 16'h0044;
  // Reserved since the MSS, scale and login user come from the header
  // template only
  localparam logic [15:0] R_SHADOW_MSS     = 16'h0048;
  localparam logic [15:0] R_SHADOW_USER_HI = 16'h004C;
  localparam logic [15:0] R_SHADOW_USER_LO = 16'h0050;
  localparam logic [15:0] R_SHADOW_TIMERS  = 16'h0054;
  localparam logic [15:0] R_SHADOW_THR_N   = 16'h0058;
  localparam logic [15:0] R_SHADOW_THR_W   = 16'h005C;
  localparam logic [15:0] R_SHADOW_RTO     = 16'h0060;
  localparam logic [15:0] R_SHADOW_COMMIT  = 16'h0064;
  localparam logic [15:0] R_SESSION_CMD    = 16'h0068;
  localparam logic [15:0] R_TPL_ADDR       = 16'h0070;
  localparam logic [15:0] R_TPL_DATA       = 16'h0074;
  localparam logic [15:0] R_MTPL_ADDR      = 16'h0078;
  localparam logic [15:0] R_MTPL_DATA      = 16'h007C;
  localparam logic [15:0] R_CAM_REMOTE_IP  = 16'h0080;
  localparam logic [15:0] R_CAM_LOCAL_IP   = 16'h0084;
  localparam logic [15:0] R_CAM_PORTS      = 16'h0088;
  localparam logic [15:0] R_CAM_CTRL       = 16'h008C;
  localparam logic [15:0] R_SHADOW_KA      = 16'h0090;
  localparam logic [15:0] R_SHADOW_CLOSE   = 16'h0094;
  localparam logic [15:0] R_SHADOW_RECON   = 16'h0098;
  localparam logic [15:0] R_SESSION_SELECT = 16'h0100;
  localparam logic [15:0] R_SESSION_STATE  = 16'h0104;
  localparam logic [15:0] R_SND_UNA        = 16'h0108;
  localparam logic [15:0] R_SND_NXT        = 16'h010C;
  localparam logic [15:0] R_OUT_VSEQ       = 16'h0110;
  localparam logic [15:0] R_IN_VSEQ        = 16'h0114;
  localparam logic [15:0] R_CNT_RETRANSMIT = 16'h0118;
  localparam logic [15:0] R_CNT_ABORT      = 16'h011C;
  localparam logic [15:0] R_CNT_DROP       = 16'h0120;
  localparam logic [15:0] R_CNT_CSUM_ERR   = 16'h0124;
  localparam logic [15:0] R_PORT_BASE      = 16'h0200;
  localparam logic [15:0] R_TIME_TICK_STEP = 16'h00F0;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ---- DUT ---------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  logic [PORTS-1:0][63:0]     xgmii_rx_data;
  logic [PORTS-1:0][7:0]      xgmii_rx_ctrl;
  logic [PORTS-1:0][63:0]     xgmii_tx_data;
  logic [PORTS-1:0][7:0]      xgmii_tx_ctrl;
  gy_ts_t                     time_in;
  logic                       ord_arm_valid;
  logic                       ord_arm_ready;
  gy_arm_t                    ord_arm;
  logic                       ord_late_valid;
  gy_late_t                   ord_late;
  logic                       ord_go_valid;
  gy_go_t                     ord_go;
  logic                       ord_refuse_valid;
  gy_refuse_t                 ord_refuse;
  logic                       ord_start_valid;
  gy_ord_start_t              ord_start;
  logic                       ord_status_valid;
  gy_ord_status_t             ord_status;
  logic [PORTS-1:0]           ord_evt_valid;
  gy_ord_evt_t [PORTS-1:0]    ord_evt;
  logic [PORTS-1:0]           dec_tvalid;
  logic [PORTS-1:0][63:0]     dec_tdata;
  logic [PORTS-1:0][7:0]      dec_tkeep;
  logic [PORTS-1:0]           dec_tlast;
  gy_dec_user_t [PORTS-1:0]   dec_tuser;
  logic                       host_rx_tvalid;
  logic                       host_rx_tready;
  logic [63:0]                host_rx_tdata;
  logic [7:0]                 host_rx_tkeep;
  logic                       host_rx_tlast;
  gy_host_rx_user_t           host_rx_tuser;
  logic                       host_tx_tvalid;
  logic                       host_tx_tready;
  logic [63:0]                host_tx_tdata;
  logic [7:0]                 host_tx_tkeep;
  logic                       host_tx_tlast;
  gy_port_t                   host_tx_tuser;
  logic                       s_axil_awvalid;
  logic                       s_axil_awready;
  logic [15:0]                s_axil_awaddr;
  logic                       s_axil_wvalid;
  logic                       s_axil_wready;
  logic [31:0]                s_axil_wdata;
  logic [3:0]                 s_axil_wstrb;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready;
  logic [1:0]                 s_axil_bresp;
  logic                       s_axil_arvalid;
  logic                       s_axil_arready;
  logic [15:0]                s_axil_araddr;
  logic                       s_axil_rvalid;
  logic                       s_axil_rready;
  logic [31:0]                s_axil_rdata;
  logic [1:0]                 s_axil_rresp;
  logic                       irq;

  gy_toe #(
    .SMALL(SMALL)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .xgmii_rx_data    (xgmii_rx_data),
    .xgmii_rx_ctrl    (xgmii_rx_ctrl),
    .xgmii_tx_data    (xgmii_tx_data),
    .xgmii_tx_ctrl    (xgmii_tx_ctrl),
    .time_in          (time_in),
    .ord_arm_valid    (ord_arm_valid),
    .ord_arm_ready    (ord_arm_ready),
    .ord_arm          (ord_arm),
    .ord_late_valid   (ord_late_valid),
    .ord_late         (ord_late),
    .ord_go_valid     (ord_go_valid),
    .ord_go           (ord_go),
    .ord_refuse_valid (ord_refuse_valid),
    .ord_refuse       (ord_refuse),
    .ord_start_valid  (ord_start_valid),
    .ord_start        (ord_start),
    .ord_status_valid (ord_status_valid),
    .ord_status       (ord_status),
    .ord_evt_valid    (ord_evt_valid),
    .ord_evt          (ord_evt),
    .dec_tvalid       (dec_tvalid),
    .dec_tdata        (dec_tdata),
    .dec_tkeep        (dec_tkeep),
    .dec_tlast        (dec_tlast),
    .dec_tuser        (dec_tuser),
    .host_rx_tvalid   (host_rx_tvalid),
    .host_rx_tready   (host_rx_tready),
    .host_rx_tdata    (host_rx_tdata),
    .host_rx_tkeep    (host_rx_tkeep),
    .host_rx_tlast    (host_rx_tlast),
    .host_rx_tuser    (host_rx_tuser),
    .host_tx_tvalid   (host_tx_tvalid),
    .host_tx_tready   (host_tx_tready),
    .host_tx_tdata    (host_tx_tdata),
    .host_tx_tkeep    (host_tx_tkeep),
    .host_tx_tlast    (host_tx_tlast),
    .host_tx_tuser    (host_tx_tuser),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .irq              (irq)
  );

  // ---- Clock, cycle count and watchdog -------------------------------------------

  longint          cycle;
  longint          max_cycles;
  string           test_name;
  string           run_name;
  string           out_dir;
  int              seed;
  int              host_ready_pm;
  bit              feed_pcs;
  bit              finished;
  bit              debug_orders;

  initial clk = 1'b0;
  always #1280 clk = ~clk;

  initial cycle = 0;

  // ---- Per-cycle environment ---------------------------------------------------------

  longint unsigned rx_data_next;
  int              rx_ctrl_next;
  longint          ts_sec;
  int              ts_ns;
  int              ts_frac;
  int              host_valid_next;
  longint unsigned host_data_next;
  int              host_keep_next;
  int              host_last_next;
  int              host_port_next;

  always @(posedge clk) begin : env_step
    if (!finished) begin
      gy_env_tick(cycle);
      for (int p = 0; p < PORTS; p++) begin
        if (feed_pcs)
          gy_env_tx(p, cycle, xgmii_tx_data[p], int'(xgmii_tx_ctrl[p]));
        if (rst_n)
          gy_env_dec(p, cycle, int'(dec_tvalid[p]), dec_tdata[p], int'(dec_tkeep[p]),
                     int'(dec_tlast[p]), int'(dec_tuser[p].session),
                     int'(dec_tuser[p].seg_first), int'(dec_tuser[p].cut),
                     int'(dec_tuser[p].msg_start),
                     int'(dec_tuser[p].msg_end), int'(dec_tuser[p].end_type),
                     int'(dec_tuser[p].commit), int'(dec_tuser[p].kill),
                     int'(dec_tuser[p].drained), int'(dec_tuser[p].frame_err),
                     longint'(dec_tuser[p].ts.sec), int'(dec_tuser[p].ts.ns),
                     int'(dec_tuser[p].ts.frac));
      end
      if (rst_n)
        gy_env_host_rx(int'(host_rx_tvalid), int'(host_rx_tready), host_rx_tdata,
                       int'(host_rx_tkeep), int'(host_rx_tlast), int'(host_rx_tuser.port),
                       int'(host_rx_tuser.reason));

      for (int p = 0; p < PORTS; p++) begin
        gy_env_rx(p, cycle + 1, rx_data_next, rx_ctrl_next);
        xgmii_rx_data[p] <= rx_data_next;
        xgmii_rx_ctrl[p] <= rx_ctrl_next[7:0];
      end
      gy_env_time(cycle + 1, ts_sec, ts_ns, ts_frac);
      time_in <= '{sec: ts_sec[GY_SEC_W-1:0], ns: ts_ns[GY_NS_W-1:0], frac: ts_frac[GY_FRAC_W-1:0]};
      gy_env_host_tx(int'(host_tx_tready), host_valid_next, host_data_next, host_keep_next,
                     host_last_next, host_port_next);
      host_tx_tvalid <= host_valid_next[0];
      host_tx_tdata  <= host_data_next;
      host_tx_tkeep  <= host_keep_next[7:0];
      host_tx_tlast  <= host_last_next[0];
      host_tx_tuser  <= host_port_next[0];
      host_rx_tready <= ($urandom_range(999) < host_ready_pm);

      if (cycle >= max_cycles) begin
        gy_env_error($sformatf("watchdog: %0d cycles", max_cycles));
        finish_test("");
      end
    end
    cycle <= cycle + 1;
  end

  // ---- Monitors ------------------------------------------------------------------------

  longint     tx_start_cycle[PORTS];
  int         tx_start_lane[PORTS];
  int         evt_count;
  int         evt_both_banks;

  always @(posedge clk) begin : order_monitor
    if (rst_n && !finished) begin
      if ($countones(ord_evt_valid) > 1) evt_both_banks++;
      for (int b = 0; b < PORTS; b++)
        if (ord_evt_valid[b]) begin
          evt_count++;
          gy_env_ord_evt(int'(ord_evt[b].session), int'(ord_evt[b].kind), ord_evt[b].clid,
                         int'(ord_evt[b].leaves), int'(ord_evt[b].fill_qty),
                         ord_evt[b].fill_price);
        end
      for (int p = 0; p < PORTS; p++)
        for (int lane = 0; lane < 8; lane++)
          if (xgmii_tx_ctrl[p][lane] && xgmii_tx_data[p][8*lane+:8] == GY_XGMII_START) begin
            tx_start_cycle[p] = cycle;
            tx_start_lane[p]  = lane;
          end
    end
  end

  // Late fields and go are scheduled per cycle and driven at the falling
  // edge, so a task that learns the start cycle at a rising edge can still
  // present a field in the very next cycle.
  gy_late_t late_sched[longint];
  gy_go_t   go_sched[longint];

  always @(negedge clk) begin : late_go_driver
    ord_late_valid <= late_sched.exists(cycle);
    ord_go_valid   <= go_sched.exists(cycle);
    if (late_sched.exists(cycle)) begin
      ord_late <= late_sched[cycle];
      late_sched.delete(cycle);
    end
    if (go_sched.exists(cycle)) begin
      ord_go <= go_sched[cycle];
      go_sched.delete(cycle);
    end
  end

  // ---- Reset-time checks ---------------------------------------------------------------

  // Until the first ready every port holds off, the transmit lanes carry
  // idles and nothing is delivered.
  bit     in_startup;
  longint reset_release_cycle;

  always @(posedge clk) begin : startup_monitor
    if (!finished && (in_startup || !rst_n) && cycle > 1) begin
      for (int p = 0; p < PORTS; p++) begin
        if (xgmii_tx_ctrl[p] !== 8'hFF || xgmii_tx_data[p] !== {8{GY_XGMII_IDLE}})
          gy_env_error($sformatf("port %0d sends %h/%h during reset or start-up", p,
                                 xgmii_tx_data[p], xgmii_tx_ctrl[p]));
        if (dec_tvalid[p] !== 1'b0)
          gy_env_error($sformatf("dec_tvalid[%0d] during reset or start-up", p));
      end
      if (host_rx_tvalid !== 1'b0) gy_env_error("host_rx_tvalid during reset or start-up");
      if (ord_refuse_valid !== 1'b0 || ord_start_valid !== 1'b0 || ord_status_valid !== 1'b0
          || ord_evt_valid !== '0)
        gy_env_error("order port output valid during reset or start-up");
    end
  end

  // Arms are never held off once the block is ready
  always @(posedge clk) begin : arm_ready_monitor
    if (!finished && rst_n && !in_startup && !ord_arm_ready)
      gy_env_error("ord_arm_ready low after start-up");
  end

  // ---- Utilities --------------------------------------------------------------------------

  task automatic fail(input string text);
    /*verilator no_inline_task*/
    gy_env_error(text);
  endtask

  task automatic wait_cycles(input int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  task automatic finish_test(input string allow, input bit check_streams = 1'b1);
    /*verilator no_inline_task*/
    int errors;
    if (finished) return;
    finished = 1'b1;
    errors = gy_env_finish(allow, int'(check_streams));
    if (errors == 0) $display("PASS: %s", run_name);
    else $display("FAIL: %s (%0d errors)", run_name, errors);
    $finish;
  endtask

  // ---- AXI4-Lite driver ------------------------------------------------------------------

  task automatic csr_write_resp(input logic [15:0] addr, input logic [31:0] data,
                                output logic [1:0] resp);
    /*verilator no_inline_task*/
    bit aw_done = 1'b0;
    bit w_done  = 1'b0;
    int wait_count = 0;
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (++wait_count > 20000) begin
        fail($sformatf("AXI write to %h not accepted", addr));
        resp = 2'b11;
        return;
      end
    end
    do begin
      @(posedge clk);
      if (++wait_count > 40000) begin
        fail($sformatf("AXI write to %h has no response", addr));
        resp = 2'b11;
        return;
      end
    end while (!s_axil_bvalid);
    resp = s_axil_bresp;
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    csr_write_resp(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("AXI write to %h answered %b", addr, resp));
  endtask

  task automatic csr_read_resp(input logic [15:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    /*verilator no_inline_task*/
    int wait_count = 0;
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do begin
      @(posedge clk);
      if (++wait_count > 20000) begin
        fail($sformatf("AXI read of %h not accepted", addr));
        resp = 2'b11;
        data = 'x;
        return;
      end
    end while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid) begin
      @(posedge clk);
      if (++wait_count > 40000) begin
        fail($sformatf("AXI read of %h has no response", addr));
        resp = 2'b11;
        data = 'x;
        return;
      end
      if (s_axil_rvalid) break;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    csr_read_resp(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("AXI read of %h answered %b", addr, resp));
  endtask

  task automatic csr_expect(input logic [15:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = '1);
    /*verilator no_inline_task*/
    logic [31:0] data;
    csr_read(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, want, mask));
  endtask

  // ---- Reset ----------------------------------------------------------------------------

  task automatic idle_inputs();
    /*verilator no_inline_task*/
    ord_arm_valid  <= 1'b0;
    ord_arm        <= '0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;
    s_axil_awaddr  <= '0;
    s_axil_araddr  <= '0;
    s_axil_wdata   <= '0;
    s_axil_wstrb   <= '0;
  endtask

  // ---- Microsecond tick step -------------------------------------------------------

  int tick_step = int'(GY_TICK_STEP_RESET);

  // Cycles in one millisecond of the time base, rounded down
  function automatic longint ms_cycles();
    return 1000 * longint'(GY_TICK_PERIOD) / longint'(tick_step);
  endfunction

  // Reset returns the step to 8, so a test calls this after reset_and_wait
  task automatic set_tick_step(input int step);
    /*verilator no_inline_task*/
    csr_write(R_TIME_TICK_STEP, 32'(step));
    csr_expect(R_TIME_TICK_STEP, 32'(step));
    tick_step = step;
    gy_env_peer(0, PEER_SET_TICK_STEP, longint'(step), 0, 0);
  endtask

  // Asserts rst_n for the given cycles and returns once it is released
  task automatic apply_reset(input int cycles);
    /*verilator no_inline_task*/
    feed_pcs = 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    gy_env_reset(cycle, 1);
    tick_step = int'(GY_TICK_STEP_RESET);
    in_startup = 1'b1;
    late_sched.delete();
    go_sched.delete();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle + 1;
    gy_env_reset(cycle, 0);
  endtask

  // Waits for the first ready after reset and checks that every port holds
  // off until then. Returns the first cycle in which a transfer is accepted.
  task automatic wait_ready(output longint ready_cycle);
    /*verilator no_inline_task*/
    int n = 0;
    while (1) begin
      @(posedge clk);
      if (ord_arm_ready || s_axil_arready || s_axil_awready || s_axil_wready || host_tx_tready)
        break;
      if (++n > 200000) begin
        fail("no port became ready after reset");
        ready_cycle = cycle;
        return;
      end
    end
    ready_cycle = cycle;
    in_startup = 1'b0;
    gy_env_ready(cycle);
    if (!(ord_arm_ready && s_axil_arready && s_axil_awready && s_axil_wready && host_tx_tready))
      fail($sformatf("readies rose apart: arm %b ar %b aw %b w %b host %b", ord_arm_ready,
                     s_axil_arready, s_axil_awready, s_axil_wready, host_tx_tready));
  endtask

  task automatic reset_and_wait(input int cycles = 8);
    /*verilator no_inline_task*/
    longint r;
    idle_inputs();
    apply_reset(cycles);
    wait_ready(r);
    feed_pcs = 1'b1;
    $display("MEASURE %s reset_release_to_ready_cycles=%0d", run_name,
             r - reset_release_cycle);
  endtask

  // ---- Session set-up -------------------------------------------------------------------

  bit mtpl_loaded;

  task automatic load_message_templates();
    /*verilator no_inline_task*/
    for (int tpl = 0; tpl < 4; tpl++) begin
      int len = gy_env_mtpl_len(tpl);
      for (int w = 0; w < (len + 3) / 4; w++) begin
        csr_write(R_MTPL_ADDR, 32'(tpl) | (32'(w) << 8));
        csr_write(R_MTPL_DATA, 32'(gy_env_mtpl_word(tpl, w)));
      end
      gy_env_mtpl_commit(tpl);
    end
    mtpl_loaded = 1'b1;
  endtask

  task automatic configure_session(input int s, input int port, input bit vlan,
                                   input int unsigned iss, input int unsigned venue_iss,
                                   input int thr_n = 0, input int unsigned thr_w = 0,
                                   input int unsigned hb_ms = 16'hFFFF,
                                   input int unsigned silence_ms = 16'hFFFF,
                                   input int unsigned keepalive_ms = 0,
                                   input logic [31:0] close_ms = 32'h03E8_03E8,
                                   input logic [31:0] reconnect_ms = 32'h0,
                                   input logic [31:0] rto = 32'h0008_0001);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int          n = 0;
    gy_env_session(s, port, int'(vlan), int'(iss), int'(venue_iss), thr_n, int'(thr_w));
    if (!mtpl_loaded) load_message_templates();
    for (int w = 0; w <= 10; w++) begin
      csr_write(R_TPL_ADDR, 32'(s) | (32'(w) << 8));
      csr_write(R_TPL_DATA, 32'(gy_env_tpl_word(s, w)));
    end
    csr_write(R_CAM_REMOTE_IP, 32'(gy_env_cfg(s, 'h80)));
    csr_write(R_CAM_LOCAL_IP, 32'(gy_env_cfg(s, 'h84)));
    csr_write(R_CAM_PORTS, 32'(gy_env_cfg(s, 'h88)));
    csr_write(R_CAM_CTRL, 32'(s) | (32'(port) << 8) | (32'd1 << 16));
    csr_write(R_SHADOW_PORT, 32'(port));
    csr_write(R_SHADOW_ISS, iss);
    // Heartbeat and silence timers at their longest so that no timer fires
    // inside a test unless the test sets it. Template word 10, written
    // above, carries the MSS and scale into this commit.
    csr_write(R_SHADOW_TIMERS, (32'(silence_ms[15:0]) << 16) | 32'(hb_ms[15:0]));
    csr_write(R_SHADOW_THR_N, 32'(thr_n));
    csr_write(R_SHADOW_THR_W, thr_w);
    csr_write(R_SHADOW_RTO, rto);
    gy_env_tx_config(s, int'(rto));
    csr_write(R_SHADOW_KA, keepalive_ms);
    csr_write(R_SHADOW_CLOSE, close_ms);
    csr_write(R_SHADOW_RECON, reconnect_ms);
    gy_env_recon_commit(s, 1, int'(iss), int'(reconnect_ms[15:0]), int'(reconnect_ms[31:16]));
    csr_write(R_SHADOW_COMMIT, 32'(s) | 32'h8000_0000);
    do begin
      csr_read(R_SHADOW_COMMIT, data);
      if (++n > 2000) begin
        fail("shadow commit stays pending");
        break;
      end
    end while (data[31]);
  endtask

  task automatic open_session(input int s, output bit ok);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int          n = 0;
    longint      t0 = cycle;
    ok = 1'b0;
    csr_write(R_SESSION_CMD, 32'(s) | (32'd1 << 8));
    gy_env_recon_open(s);
    csr_write(R_SESSION_SELECT, 32'(s));
    do begin
      wait_cycles(20);
      csr_read(R_SESSION_STATE, data);
      if (++n > 2000) begin
        fail($sformatf("session %0d: arms not accepted, state %h", s, data));
        return;
      end
    end while (!data[8]);
    if (data[3:0] != 4'(GY_TCP_ESTABLISHED) || data[6:4] != 3'(GY_VEN_LIVE))
      fail($sformatf("session %0d: state %h with arms accepted", s, data));
    gy_env_set_live(s, 1);
    gy_env_recon_live(s);
    ok = 1'b1;
    $display("MEASURE %s session%0d open_to_arms_accepted_cycles=%0d", run_name, s, cycle - t0);
  endtask

  task automatic setup_session(input int s, input int port = 0, input bit vlan = 1'b0,
                               input int unsigned iss = 32'h1000_0000,
                               input int unsigned venue_iss = 32'h7000_0000,
                               input int thr_n = 0, input int unsigned thr_w = 0);
    /*verilator no_inline_task*/
    bit ok;
    configure_session(s, port, vlan, iss, venue_iss, thr_n, thr_w);
    open_session(s, ok);
    if (!ok) finish_test("");
  endtask

  // Waits until the venue and the engine have exchanged and acknowledged
  // every byte of a session
  // With manual segments the venue may hold unsent bytes, and then only the
  // bytes it sent must be committed.
  task automatic quiesce(input int s, input int limit = 200000, input bit allow_unsent = 1'b0);
    /*verilator no_inline_task*/
    int n = 0;
    while (1) begin
      longint sent;
      wait_cycles(50);
      sent = gy_env_peer_query(s, PEER_OUT_LEN) - gy_env_peer_query(s, PEER_UNSENT);
      if (gy_env_peer_query(s, PEER_UNACKED) == 0 && (allow_unsent || gy_env_peer_query(s, PEER_UNSENT) == 0) &&
          gy_env_peer_query(s, PEER_QUEUED) == 0 && gy_env_model_query(s, MODEL_COMMITTED) == sent
          && gy_env_model_query(s, MODEL_EVT_PENDING) == 0 && gy_env_model_query(s, MODEL_UNDECIDED) == 0)
        break;
      n += 50;
      if (n > limit) begin
        fail($sformatf({"session %0d not quiet: venue unacked %0d unsent %0d, committed %0d ",
                        "of %0d, order events awaited %0d, undecided %0d"},
                       s, gy_env_peer_query(s, PEER_UNACKED), gy_env_peer_query(s, PEER_UNSENT),
                       gy_env_model_query(s, MODEL_COMMITTED), gy_env_model_query(s, MODEL_VENUE_LEN),
                       gy_env_model_query(s, MODEL_EVT_PENDING), gy_env_model_query(s, MODEL_UNDECIDED)));
        break;
      end
    end
    wait_cycles(200);
  endtask

  // ---- Order driver --------------------------------------------------------------------

  localparam int LATE_NONE = 0;
  localparam int LATE_FROM_START = 1;
  localparam int LATE_FROM_ARM = 2;
  localparam int GO_NONE = 0;
  localparam int GO_FROM_START = 1;
  localparam int GO_FROM_FCS = 2;
  localparam int GO_FROM_ARM = 3;

  typedef struct {
    int              session;
    int              tpl;
    longint unsigned clid;
    longint unsigned orig;
    longint unsigned price;
    int unsigned     qty;
    int              late_mode;
    int              late_off;
    int              go_mode;
    int              go_off;
    bit              abort;
    int              expect_status;
    bit              expect_idle;
    bit              check_frame;
  } ord_req_t;

  typedef struct {
    int     cause;
    int     status;
    longint arm_cycle;
    longint start_cycle;
    int     lane4;
    longint fcs_cycle;
    longint status_cycle;
    longint late_cycle;
    longint go_cycle;
  } ord_res_t;

  int  arm_to_wire_min = 1 << 30;
  int  arm_to_wire_max = -1;
  int  arm_to_wire_count;
  int  session_port[64];
  bit  session_vlan[64];
  semaphore arm_lock = new(1);
  bit       arm_owned;

  // The owner of the arm lock drives the arm. A thread that releases the
  // lock leaves ord_arm_valid alone and this process clears it half a cycle
  // later unless the next owner took the lock in the same time step, so two
  // nonblocking writes of ord_arm_valid never meet.
  always @(negedge clk) begin : arm_release
    if (!arm_owned) ord_arm_valid <= 1'b0;
  end

  function automatic ord_req_t new_order(input int s, input longint unsigned clid,
                                         input int tpl = 0);
    ord_req_t r;
    r.session       = s;
    r.tpl           = tpl;
    r.clid          = clid;
    r.orig          = 0;
    r.price         = 64'h0000_0100_0000_0000 + clid;
    r.qty           = 32'(100 + clid % 900);
    r.late_mode     = (tpl == 1) ? LATE_NONE : LATE_FROM_START;
    r.late_off      = 3;
    r.go_mode       = GO_FROM_FCS;
    r.go_off        = -3;
    r.abort         = 1'b0;
    r.expect_status = 0;
    r.expect_idle   = 1'b1;
    r.check_frame   = 1'b1;
    return r;
  endfunction

  function automatic int msg_len(input int tpl);
    return gy_env_mtpl_len(tpl);
  endfunction

  // FCS cycle of each session's last started order, for tests that arm the
  // next order against it
  longint order_fcs_cycle [64];

  task automatic do_order(input ord_req_t r, output ord_res_t res);
    /*verilator no_inline_task*/
    int     port = session_port[r.session];
    int     pred_cause, pred_alt;
    int     n;
    longint a;
    bit     started = 1'b0;
    bit     have_status = 1'b0;
    bit     start_reported = 1'b0;
    int     frame_len;
    gy_ts_t start_ts;

    res = '{cause: -1, status: -1, arm_cycle: -1, start_cycle: -1, lane4: 0, fcs_cycle: -1,
            status_cycle: -1, late_cycle: -1, go_cycle: -1};
    arm_lock.get(1);
    arm_owned = 1'b1;

    // arm handshake
    ord_arm_valid <= 1'b1;
    ord_arm <= '{session: 6'(r.session), tpl: 4'(r.tpl), clid: r.clid, orig_clid: r.orig};
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 10000) begin
        fail("arm never accepted");
        arm_owned = 1'b0;
        arm_lock.put(1);
        return;
      end
    end while (!ord_arm_ready);
    // The engine must have seen this arm at its handshake
    if (ord_arm_valid !== 1'b1 || ord_arm.clid !== r.clid)
      fail($sformatf("session %0d clid %0d: arm not on the port at its handshake", r.session,
                     r.clid));
    a = cycle;
    res.arm_cycle = a;
    arm_owned = 1'b0;
    arm_lock.put(1);
    gy_env_arm_predict(a, r.session, r.tpl, r.clid, r.orig, pred_cause, pred_alt);
    if (r.late_mode == LATE_FROM_ARM) begin
      res.late_cycle = a + r.late_off;
      late_sched[res.late_cycle] = '{session: 6'(r.session), price: r.price, qty: r.qty};
    end
    if (r.go_mode == GO_FROM_ARM) begin
      res.go_cycle = a + r.go_off;
      go_sched[res.go_cycle] = '{session: 6'(r.session), abort: r.abort};
    end

    // refusal in cycle 3, then start, late fields, go and status
    frame_len = 54 + (session_vlan[r.session] ? 4 : 0) + msg_len(r.tpl);
    res.cause = 0;
    n = 0;
    while (!have_status) begin
      @(posedge clk);
      if (ord_refuse_valid && ord_refuse.session == 6'(r.session) && cycle <= a + 3) begin
        if (cycle != a + 3)
          fail($sformatf("session %0d: refusal in cycle %0d of the order", r.session,
                         cycle - a));
        res.cause = int'(ord_refuse.cause);
        if (res.cause == 0) fail("refusal with cause 0");
      end
      if (cycle == a + 3) begin
        gy_env_arm_result(a, r.session, r.tpl, r.clid, r.orig, res.cause);
        if (res.cause != 0) begin
          late_sched.delete(res.late_cycle);
          go_sched.delete(res.go_cycle);
          wait_cycles(2);
          return;
        end
      end
      if (!started && cycle > a + 1)
        for (int lane = 0; lane < 8; lane += 4)
          if (xgmii_tx_ctrl[port][lane] && xgmii_tx_data[port][8*lane+:8] == GY_XGMII_START)
          begin
            started = 1'b1;
            res.start_cycle = cycle;
            res.lane4 = lane == 4;
            if (debug_orders)
              $display("DEBUG order session %0d arm %0d start %0d lane %0d tx %h/%h", r.session,
                       a, cycle, lane, xgmii_tx_data[port], xgmii_tx_ctrl[port]);
          end
      if (started && res.fcs_cycle < 0) begin
        res.fcs_cycle = res.start_cycle + 1 + (frame_len + 4 * res.lane4) / 8;
        order_fcs_cycle[r.session] = res.fcs_cycle;
        if (r.late_mode == LATE_FROM_START) begin
          res.late_cycle = res.start_cycle + r.late_off;
          if (res.late_cycle <= cycle) fail("late field scheduled in the past");
          if (late_sched.exists(res.late_cycle)) fail("two late fields in one cycle");
          late_sched[res.late_cycle] = '{session: 6'(r.session), price: r.price, qty: r.qty};
        end
        if (r.go_mode == GO_FROM_START || r.go_mode == GO_FROM_FCS) begin
          res.go_cycle = (r.go_mode == GO_FROM_START ? res.start_cycle : res.fcs_cycle)
                         + r.go_off;
          if (res.go_cycle <= cycle) fail("go scheduled in the past");
          if (go_sched.exists(res.go_cycle)) fail("two go requests in one cycle");
          go_sched[res.go_cycle] = '{session: 6'(r.session), abort: r.abort};
        end
        if (r.expect_idle && (res.start_cycle != a + 4 || res.lane4))
          fail($sformatf("session %0d idle port: start in cycle %0d lane %0d of the order",
                         r.session, res.start_cycle - a, res.lane4 * 4));
        if (!r.expect_idle && res.start_cycle - a > 40)
          fail($sformatf("session %0d busy port: start in cycle %0d of the order", r.session,
                         res.start_cycle - a));
        if (res.start_cycle - a < arm_to_wire_min) arm_to_wire_min = int'(res.start_cycle - a);
        if (res.start_cycle - a > arm_to_wire_max) arm_to_wire_max = int'(res.start_cycle - a);
        arm_to_wire_count++;
      end
      if (ord_start_valid && ord_start.session == 6'(r.session)) begin
        start_reported = 1'b1;
        start_ts = ord_start.ts;
        if (!started || cycle != res.start_cycle + 1)
          fail($sformatf("session %0d: ord_start in cycle %0d, start character in cycle %0d",
                         r.session, cycle - a, res.start_cycle - a));
        if (ord_start.port != 1'(port) || ord_start.lane4 != res.lane4[0] ||
            ord_start.vlan != session_vlan[r.session])
          fail($sformatf("session %0d: ord_start port %0d lane4 %0d tagged %0d", r.session,
                         ord_start.port, ord_start.lane4, ord_start.vlan));
        gy_env_order_start(r.session, res.start_cycle, port, res.lane4,
                           longint'(ord_start.ts.sec), int'(ord_start.ts.ns),
                           int'(ord_start.ts.frac));
      end
      if (ord_status_valid && ord_status.session == 6'(r.session) && cycle > a + 3) begin
        have_status = 1'b1;
        res.status = int'(ord_status.status);
        res.status_cycle = cycle;
        if (ord_status.clid != r.clid)
          fail($sformatf("session %0d: status for clid %0d, armed %0d", r.session,
                         ord_status.clid, r.clid));
        if (res.status == 0 && start_reported && ord_status.ts != start_ts)
          fail($sformatf("session %0d: SENT timestamp differs from the ord_start timestamp",
                         r.session));
        gy_env_order_status(r.session, res.status, ord_status.clid, int'(ord_status.vseq),
                            int'(r.qty));
      end
      if (++n > 2000) begin
        fail($sformatf("session %0d clid %0d: no order status", r.session, r.clid));
        return;
      end
    end
    if (!start_reported) fail($sformatf("session %0d: no ord_start", r.session));
    if (res.fcs_cycle >= 0 && res.status_cycle > res.fcs_cycle + 1)
      fail($sformatf("session %0d: status in cycle %0d, FCS cycle %0d", r.session,
                     res.status_cycle - res.start_cycle, res.fcs_cycle - res.start_cycle));
    if (r.expect_status >= 0 && res.status != r.expect_status)
      fail($sformatf("session %0d clid %0d: status %0d, expected %0d (late s+%0d go s+%0d F=s+%0d)",
                     r.session, r.clid, res.status, r.expect_status,
                     res.late_cycle - res.start_cycle, res.go_cycle - res.start_cycle,
                     res.fcs_cycle - res.start_cycle));
    late_sched.delete(res.late_cycle);
    go_sched.delete(res.go_cycle);
    if (r.check_frame) begin
      wait_cycles(6);
      void'(gy_env_order_frame(r.session, r.clid, r.tpl, r.orig, r.price, int'(r.qty),
                               int'(res.status != 0)));
      if (res.status != 0) begin
        wait_cycles(200);
        if (gy_env_peer_has_order(r.session, r.clid))
          fail($sformatf("session %0d clid %0d: aborted order reached the venue", r.session,
                         r.clid));
      end
    end
  endtask

  task automatic print_arm_to_wire();
    /*verilator no_inline_task*/
    if (arm_to_wire_count)
      $display("MEASURE %s arm_to_wire_cycles min=%0d max=%0d orders=%0d", run_name,
               arm_to_wire_min, arm_to_wire_max, arm_to_wire_count);
  endtask

  `include "tb_tests.svh"
  `include "tb_tests_rx.svh"
  `include "tb_tests_tx.svh"
  `include "tb_tests_session.svh"
  `include "tb_tests_closure.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_plan.svh"
  `include "tb_tests_replay.svh"
  `include "tb_tests_store.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_txfaults.svh"
  `include "tb_tests_rxfaults.svh"
  `include "tb_tests_command.svh"
  `include "tb_tests_accept.svh"
  `include "tb_tests_stamp.svh"
  `include "tb_tests_persist.svh"
  `include "tb_tests_shrink.svh"
  `include "tb_tests_ackrace.svh"

  // ---- Main --------------------------------------------------------------------------------

  // rst_n falls after time zero, so that every flop with an asynchronous
  // reset sees the edge whatever its random initial value.
  initial begin
    rst_n = 1'b1;
    #100 rst_n = 1'b0;
  end

  initial begin
    string  build;
    longint peer_rto;
    feed_pcs = 1'b0;
    finished = 1'b0;
    in_startup = 1'b1;
    host_ready_pm = 700;
    ord_late_valid = 1'b0;
    ord_go_valid = 1'b0;
    ord_late = '0;
    ord_go = '0;
    host_tx_tvalid = 1'b0;
    host_rx_tready = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      xgmii_rx_data[p] = {8{GY_XGMII_IDLE}};
      xgmii_rx_ctrl[p] = 8'hFF;
      tx_start_cycle[p] = -1;
    end
    time_in = '0;
    idle_inputs();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_access";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    debug_orders = $test$plusargs("DEBUG_ORDERS");
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 2000000;
    build = SMALL ? "small" : "large";
    if (!$value$plusargs("NAME=%s", run_name)) run_name = {"top_", build, "_", test_name};
    void'($urandom(seed));
    gy_env_init(int'(SMALL), seed, run_name, out_dir);
    if ($value$plusargs("PEER_RTO=%d", peer_rto)) gy_env_peer(0, PEER_SET_RTO, peer_rto, 0, 0);
    // Only tests that lose, reorder or corrupt segments may drain the
    // out-of-order store.
    gy_env_no_drain(int'(!(test_name == "rx_kill" || test_name == "rx_impair" ||
                           test_name == "rx_reorder" || test_name.substr(0, 5) == "rx_ooo" ||
                           test_name == "reset_traffic" || test_name == "session_cmds" ||
                           test_name == "tx_loss_random" || test_name == "tx_rto_chain" ||
                           test_name == "replay_reorder" || test_name == "store_race" ||
                           test_name == "release_burst" ||
                           test_name.substr(0, 5) == "drain_" ||
                           test_name == "rx_reset_first")));
    begin
      bit found;
      run_closure_test(test_name, found);
      if (!found) run_plan_test(test_name, found);
      if (!found) run_replay_test(test_name, found);
      if (!found) run_store_test(test_name, found);
      if (!found) run_release_test(test_name, found);
      if (!found) run_txfault_test(test_name, found);
      if (!found) run_rxfault_test(test_name, found);
      if (!found) run_command_test(test_name, found);
      if (!found) run_accept_test(test_name, found);
      if (!found) run_stamp_test(test_name, found);
      if (!found) run_persist_test(test_name, found);
      if (!found) run_shrink_test(test_name, found);
      if (!found) run_ackrace_test(test_name, found);
      if (!found) run_test(test_name);
    end
    finish_test("");
  end

  // The watchdog extension runs in a process of its own, so that a test's
  // wait fork does not wait for it
  initial begin
    watchdog_follows_timeouts();
  end

endmodule
