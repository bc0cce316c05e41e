// =============================================================================
// tb_tests.svh : Top-level tests of gy_toe
// =============================================================================

  // ---- Helpers ---------------------------------------------------------------------

  task automatic wait_until(input longint target);
    /*verilator no_inline_task*/
    while (cycle + 1 < target) @(posedge clk);
  endtask

  // Waits for the next start character on a port and returns its cycle
  task automatic wait_tx_start(input int port, output longint start);
    /*verilator no_inline_task*/
    longint prev = tx_start_cycle[port];
    int n = 0;
    while (tx_start_cycle[port] == prev) begin
      @(posedge clk);
      if (++n > 20000) begin
        fail($sformatf("no frame started on port %0d", port));
        start = -1;
        return;
      end
    end
    start = tx_start_cycle[port];
  endtask

  task automatic note_session(input int s, input int port, input bit vlan);
    /*verilator no_inline_task*/
    session_port[s] = port;
    session_vlan[s] = vlan;
  endtask

  task automatic check_tcp_registers(input int s);
    /*verilator no_inline_task*/
    logic [31:0] una, nxt;
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_SND_UNA, una);
    csr_read(R_SND_NXT, nxt);
    if (nxt !== 32'(gy_env_peer_query(s, PEER_RCV_NXT)))
      fail($sformatf("session %0d: SND.NXT %h, venue RCV.NXT %h", s, nxt,
                     32'(gy_env_peer_query(s, PEER_RCV_NXT))));
    if (una !== nxt)
      fail($sformatf("session %0d: SND.UNA %h after every byte was acknowledged, SND.NXT %h", s,
                     una, nxt));
    csr_expect(R_OUT_VSEQ, 32'(gy_env_model_query(s, MODEL_OUT_VSEQ)));
    csr_expect(R_IN_VSEQ, 32'(gy_env_model_query(s, MODEL_IN_VSEQ)));
  endtask

  task automatic check_tx_counters(input int port);
    /*verilator no_inline_task*/
    logic [15:0] base = R_PORT_BASE + 16'(port * 'h40);
    csr_expect(base + 16'h1C, 32'(gy_env_model_query(0, MODEL_TX_GOOD_0 + port)));
    csr_expect(base + 16'h20, 32'(gy_env_model_query(0, MODEL_TX_KILLED_0 + port)));
  endtask

  task automatic venue_mix(input int s, input int count, input bit with_bulletins = 1'b1);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(5))
        0: gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
        1: begin
          gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
          gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
          gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
        end
        2: gy_env_peer(s, PEER_SEND_ACK, 64'h7000_0000 + i, 10, 0);
        3: gy_env_peer(s, PEER_SEND_FILL, 64'h7100_0000 + i, 5, 1234);
        4: if (with_bulletins) gy_env_peer(s, PEER_SEND_BULLETIN, i, 0, 0);
        default: gy_env_peer(s, PEER_SEND_CANCEL_ACK, 64'h7200_0000 + i, 0, 3);
      endcase
    end
  endtask

  // ---- 1 Reset, identification and first-cycle access ---------------------------------

  // Every port is presented a transfer from reset on. The transfers must all be
  // taken in the first cycle the block is ready, and none before it.
  task automatic reset_with_access(input bit first);
    /*verilator no_inline_task*/
    longint r;
    int     cause = 0;
    bit     got_r = 1'b0, got_b = 1'b0;
    logic [31:0] rdata;
    logic [1:0]  rresp, bresp;

    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= R_ID;
    s_axil_rready  <= 1'b1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= R_IRQ_ENABLE;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'h7;
    s_axil_wstrb   <= 4'hF;
    s_axil_bready  <= 1'b1;
    arm_owned      = 1'b1;
    ord_arm_valid  <= 1'b1;
    ord_arm        <= '{session: 6'd0, tpl: 4'd0, clid: 64'd1, orig_clid: 64'd0};
    apply_reset(8);
    void'(gy_env_host_send(0, 64, 0));
    gy_env_peer(0, PEER_SEND_FOREIGN_FRAME, 80, 0, 0);
    wait_ready(r);
    if (!(s_axil_arvalid && s_axil_awvalid && s_axil_wvalid && ord_arm_valid && host_tx_tvalid))
      fail("a transfer was not presented in the first ready cycle");
    s_axil_arvalid <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    ord_arm_valid  <= 1'b0;
    arm_owned      = 1'b0;
    feed_pcs = 1'b1;
    $display("MEASURE %s reset_release_to_ready_cycles=%0d", run_name, r - reset_release_cycle);

    for (int i = 1; i <= 40; i++) begin
      @(posedge clk);
      if (s_axil_rvalid && !got_r) begin
        got_r = 1'b1;
        rdata = s_axil_rdata;
        rresp = s_axil_rresp;
      end
      if (s_axil_bvalid && !got_b) begin
        got_b = 1'b1;
        bresp = s_axil_bresp;
      end
      if (ord_refuse_valid) begin
        if (cycle != r + 3) fail($sformatf("refusal in cycle %0d of the first arm", cycle - r));
        cause = int'(ord_refuse.cause);
      end
      if (ord_start_valid) fail("the first arm, for a closed session, started a frame");
    end
    if (!got_r || rresp !== RESP_OKAY || rdata !== 32'h4759_544F)
      fail($sformatf("first-cycle read of ID: valid %b resp %b data %h", got_r, rresp, rdata));
    if (!got_b || bresp !== RESP_OKAY)
      fail($sformatf("first-cycle write: valid %b resp %b", got_b, bresp));
    if (cause != int'(GY_REFUSE_SESSION))
      fail($sformatf("first-cycle arm refused with cause %0d, expected SESSION", cause));
    gy_env_arm_result(r, 0, 0, 64'd1, 64'd0, cause);
    csr_expect(R_IRQ_ENABLE, 32'h7, 32'h7);
    csr_write(R_IRQ_ENABLE, 32'h0);
    if (first) begin
      // the host frame must leave on port 0 unchanged
      for (int n = 0; n < 4000 && gy_env_host_pending() != 0; n++) @(posedge clk);
      if (gy_env_host_pending() != 0) fail("first-cycle host frame not sent");
    end
  endtask

  task automatic t_reset_access();
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [1:0]  resp;
    reset_with_access(1'b1);
    csr_expect(R_ID, 32'h4759_544F);
    csr_expect(R_VERSION, 32'h0001_0000);
    csr_expect(R_BUILD, 32'(PORTS) | (32'(SESSIONS) << 8) | (32'(ORDERS) << 16));
    csr_expect(R_STATUS, 32'h1, 32'h1);
    csr_write(R_ID, 32'h0);
    csr_expect(R_ID, 32'h4759_544F);
    csr_read_resp(16'h0FF0, data, resp);
    if (resp !== RESP_SLVERR) fail($sformatf("read of an unmapped address answered %b", resp));
    csr_write_resp(16'h0FF0, 32'h1, resp);
    if (resp !== RESP_SLVERR) fail($sformatf("write of an unmapped address answered %b", resp));
    if (PORTS == 1) begin
      csr_read_resp(R_TIME_RX_NS_0 + 16'h10, data, resp);
      if (resp !== RESP_SLVERR)
        fail($sformatf("port 1 time offset in the small build answered %b", resp));
    end
    wait_cycles(500);
    finish_test("");
  endtask

  // ---- 2 Session open ----------------------------------------------------------------------

  task automatic t_session_open();
    /*verilator no_inline_task*/
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    if (gy_env_peer_query(0, PEER_LOGINS) != 1) fail("venue saw no login");
    if (gy_env_peer_query(0, PEER_LOGIN_NEXT_IN) != 1)
      fail($sformatf("login asks for inbound sequence %0d, expected 1", gy_env_peer_query(0, PEER_LOGIN_NEXT_IN)));
    if (gy_env_peer_query(0, PEER_ENGINE_ISS) != 64'h1000_0000)
      fail($sformatf("SYN sequence %h, SHADOW_ISS 10000000", gy_env_peer_query(0, PEER_ENGINE_ISS)));
    check_tcp_registers(0);
    csr_expect(R_SESSION_STATE, 32'(GY_TCP_ESTABLISHED) | (32'(GY_VEN_LIVE) << 4) | 32'h100,
               32'h1FF);

    // the state change is a session event, and irq follows the enabled bits
    csr_expect(R_IRQ_STATUS + 16'h08, 32'h1, 32'h1);
    csr_expect(R_IRQ_STATUS, 32'h1, 32'h1);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    csr_write(R_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low with a session event enabled");
    csr_write(R_IRQ_STATUS + 16'h08, 32'h1);
    csr_write(R_IRQ_STATUS, 32'h1);
    csr_expect(R_IRQ_STATUS + 16'h08, 32'h0, 32'h1);
    csr_expect(R_IRQ_STATUS, 32'h0, 32'h1);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high after the session event was cleared");
    finish_test("");
  endtask

  // ---- 3 Orders on an idle port ------------------------------------------------------

  task automatic t_order_idle();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    csr_write(R_TIME_RX_NS_0 + 16'h08, 32'd5);
    csr_write(R_TIME_RX_NS_0 + 16'h0C, 32'd40000);
    gy_env_time_offset(0, 1, 5, 40000);
    setup_session(0);
    quiesce(0);
    for (int i = 0; i < 12; i++) begin
      r = new_order(0, 64'd1000 + i);
      r.late_off = 1 + i % 3;
      case (i % 4)
        0: begin r.go_mode = GO_FROM_FCS; r.go_off = -2; end
        1: begin r.go_mode = GO_FROM_START; r.go_off = 4; end
        2: begin r.late_mode = LATE_FROM_ARM; r.late_off = 1 + i % 7; r.go_mode = GO_FROM_ARM;
                 r.go_off = 8; end
        default: begin r.go_mode = GO_FROM_FCS; r.go_off = -3; end
      endcase
      do_order(r, res);
      quiesce(0);
    end
    print_arm_to_wire();
    check_tcp_registers(0);
    check_tx_counters(0);
    finish_test("");
  endtask

  // ---- 4 Deframed receive -----------------------------------------------------------

  task automatic t_rx_deframe();
    /*verilator no_inline_task*/
    reset_and_wait();
    note_session(0, 0, 1'b0);
    csr_write(R_TIME_RX_NS_0, 32'd999_999_999);
    csr_write(R_TIME_RX_NS_0 + 16'h04, 32'd65535);
    gy_env_time_offset(0, 0, 999_999_999, 65535);
    setup_session(0);
    quiesce(0);

    // length prefix split one byte per segment
    gy_env_peer(0, PEER_SET_SEG_SCRIPT, 1, 0, 0);
    gy_env_peer(0, PEER_SEND_ACK, 64'h7000_0001, 5, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    gy_env_peer(0, PEER_SEND_BULLETIN, 1, 0, 0);
    quiesce(0);

    // three heartbeats per segment, three ends in one beat on a lane-0 start
    gy_env_peer(0, PEER_SET_SEG_SCRIPT, 9, 0, 0);
    for (int i = 0; i < 60; i++) gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    quiesce(0);

    // random boundaries over a mix, then short segments at the shortest gap
    gy_env_peer(0, PEER_SET_SEG_SCRIPT, 0, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    venue_mix(0, 120);
    quiesce(0);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, 500);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 24);
    venue_mix(0, 60, 1'b0);
    quiesce(0);
    check_tcp_registers(0);
    finish_test("");
  endtask

  // ---- 5 Kill after delivery ---------------------------------------------------------

  task automatic t_rx_kill();
    /*verilator no_inline_task*/
    logic [31:0] base;
    logic [31:0] csum_errors;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    gy_env_peer(0, PEER_SET_RTO, 50000, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    for (int i = 0; i < 6; i++) gy_env_peer(0, PEER_SEND_BULLETIN, i, 0, 0);

    void'(gy_env_peer_segment(0, 200, SEG_GOOD));
    void'(gy_env_peer_segment(0, 300, SEG_BAD_FCS));
    quiesce(0, 400000, 1'b1);
    void'(gy_env_peer_segment(0, 300, SEG_BAD_TCP_CSUM));
    quiesce(0, 400000, 1'b1);
    void'(gy_env_peer_segment(0, 300, SEG_ERROR_CHAR));
    quiesce(0, 400000, 1'b1);
    // a bad segment followed by good ones: the later bytes wait for the
    // retransmission and are delivered once
    void'(gy_env_peer_segment(0, 100, SEG_BAD_FCS));
    void'(gy_env_peer_segment(0, 100, SEG_GOOD));
    void'(gy_env_peer_segment(0, 100, SEG_GOOD));
    quiesce(0, 400000, 1'b1);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    quiesce(0);

    base = R_PORT_BASE;
    csr_expect(base + 16'h0C, 32'(gy_env_model_query(0, MODEL_RX_FCS_SENT_0)));
    csr_expect(base + 16'h10, 32'(gy_env_model_query(0, MODEL_RX_ERR_SENT_0)));
    csr_expect(base + 16'h00, 32'(gy_env_model_query(0, MODEL_RX_GOOD_SENT_0)));
    // The frame with an error character also fails its TCP checksum, but the
    // MAC drops it, so only the bad-checksum frame counts.
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_CNT_CSUM_ERR, csum_errors);
    if (csum_errors != 32'(gy_env_model_query(0, MODEL_CSUM_ERR)))
      fail($sformatf("CNT_CSUM_ERR %0d after one bad checksum and one error character, model %0d",
                     csum_errors, gy_env_model_query(0, MODEL_CSUM_ERR)));
    check_tcp_registers(0);
    finish_test("retransmission,not captured,out-of-order,duplicate ack");
  endtask

  // ---- Out-of-order store ----------------------------------------------------------

  // The first segment is lost to a bad FCS and only it is sent again, so the
  // two segments after it can reach the decoded stream only through the
  // out-of-order store.
  task automatic t_rx_reorder();
    /*verilator no_inline_task*/
    longint off;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    gy_env_peer(0, PEER_SET_RTO, 10_000_000, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 2; i++) gy_env_peer(0, PEER_SEND_BULLETIN, round * 2 + i, 0, 0);
      off = gy_env_peer_query(0, PEER_OUT_LEN) - gy_env_peer_query(0, PEER_UNSENT);
      void'(gy_env_peer_segment(0, 120 + round * 40, SEG_BAD_FCS));
      void'(gy_env_peer_segment(0, 200, SEG_GOOD));
      void'(gy_env_peer_segment(0, 150 + round, SEG_GOOD));
      wait_cycles(3000);
      void'(gy_env_peer_range(0, int'(off), 120 + round * 40, SEG_GOOD));
      quiesce(0, 200000, 1'b1);
      if (gy_env_peer_query(0, PEER_UNSENT) != 0) begin
        gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
        quiesce(0);
        gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
      end
    end
    $display("MEASURE %s drained_bytes=%0d", run_name, gy_env_model_query(0, MODEL_DRAINED_BYTES));
    if (gy_env_model_query(0, MODEL_DRAINED_BYTES) == 0)
      fail("no byte came from the out-of-order store");
    check_tcp_registers(0);
    finish_test("retransmission,not captured,out-of-order,duplicate ack");
  endtask

  // ---- 6 Busy port ---------------------------------------------------------------------

  task automatic t_busy_port();
    /*verilator no_inline_task*/
    ord_req_t r0, r1;
    ord_res_t q0, q1;
    longint   start;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b0);
    setup_session(0);
    setup_session(1, 0, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);

    // behind a host frame of the largest size
    for (int k = 0; k < 14; k++) begin
      void'(gy_env_host_send(0, 252, 1));
      wait_tx_start(0, start);
      wait_cycles(k * 3 % 34);
      r0 = new_order(0, 64'd2000 + k);
      r0.expect_idle = 1'b0;
      do_order(r0, q0);
      quiesce(0);
    end

    // behind another order with go at its last cycle
    for (int k = 0; k < 6; k++) begin
      r0 = new_order(0, 64'd2100 + k);
      r1 = new_order(1, 64'd2200 + k);
      r1.expect_idle = 1'b0;
      fork
        do_order(r0, q0);
        begin
          wait_cycles(6 + k * 2);
          do_order(r1, q1);
        end
      join
      quiesce(0);
      quiesce(1);
    end
    print_arm_to_wire();
    finish_test("");
  endtask

  // ---- 7 Deadlines -----------------------------------------------------------------

  int lane4_cases;

  task automatic deadline_case(input int s, input int variant, input bit busy,
                               input longint unsigned clid);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    longint   start;
    r = new_order(s, clid);
    r.expect_idle = !busy;
    case (variant)
      0: begin r.late_off = 3; r.go_mode = GO_FROM_FCS; r.go_off = -2; r.expect_status = 0; end
      1: begin r.late_off = 4; r.go_mode = GO_FROM_FCS; r.go_off = -2; r.expect_status = 2; end
      2: begin r.late_off = 1; r.go_mode = GO_FROM_FCS; r.go_off = -1; r.expect_status = 3; end
      3: begin r.late_off = 2; r.go_mode = GO_FROM_FCS; r.go_off = -2; r.abort = 1'b1;
               r.expect_status = 1; end
      4: begin r.late_off = 2; r.go_mode = GO_NONE; r.expect_status = 3; end
      6: begin r.late_off = 3; r.go_mode = GO_FROM_FCS; r.go_off = -2; r.abort = 1'b1;
               r.expect_status = 1; r.expect_idle = 1'b0; end
      default: begin r.late_mode = LATE_NONE; r.go_mode = GO_FROM_FCS; r.go_off = -2;
                     r.expect_status = 2; end
    endcase
    if (variant == 6) begin
      // a venue heartbeat just ahead of the arm leaves an ACK queued
      gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
      wait_cycles(24);
    end
    if (busy) begin
      // a host frame whose length moves the order's start lane
      void'(gy_env_host_send(0, 60 + int'(clid % 12), 1));
      wait_tx_start(0, start);
      wait_cycles(1);
    end
    do_order(r, res);
    if (res.lane4) lane4_cases++;
    quiesce(s);
  endtask

  task automatic t_deadlines();
    /*verilator no_inline_task*/
    logic [31:0] aborts;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b1);
    setup_session(0);
    setup_session(1, 0, 1'b1, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    for (int s = 0; s < 2; s++)
      for (int v = 0; v < 7; v++) deadline_case(s, v, 1'b0, 64'd3000 + s * 100 + v);
    for (int s = 0; s < 2; s++)
      for (int v = 0; v < 4; v++)
        for (int k = 0; k < 3; k++)
          deadline_case(s, v, 1'b1, 64'd4000 + s * 100 + v * 10 + k);
    check_tx_counters(0);
    $display("MEASURE %s lane4_start_orders=%0d", run_name, lane4_cases);
    if (lane4_cases == 0) fail("no order started on lane 4");
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_CNT_ABORT, aborts);
    $display("MEASURE %s session0_aborts=%0d", run_name, aborts);
    print_arm_to_wire();
    finish_test("");
  endtask

  // ---- 8 Reset under traffic ---------------------------------------------------------

  task automatic t_reset_traffic();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    for (int round = 0; round < 2; round++) begin
      gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
      for (int i = 0; i < 30; i++) gy_env_peer(0, PEER_SEND_BULLETIN, i, 0, 0);
      r = new_order(0, 64'd5000 + round * 10);
      do_order(r, res);
      wait_cycles($urandom_range(400, 40));
      reset_with_access(1'b0);
      mtpl_loaded = 1'b0;
      setup_session(0, 0, 1'b0, 32'h1000_0000 + round * 32'h100_0000, 32'h7000_0000);
      quiesce(0);
      r = new_order(0, 64'd5001 + round * 10);
      do_order(r, res);
      quiesce(0);
    end
    check_tcp_registers(0);
    finish_test("retransmission,same ports,not captured,ACKed segment,out-of-order,duplicate ack");
  endtask

  // ---- 9 Both ports --------------------------------------------------------------------

  task automatic t_two_ports();
    /*verilator no_inline_task*/
    ord_req_t r0, r1;
    ord_res_t q0, q1;
    if (PORTS < 2) begin
      fail("two_ports needs the large build");
      return;
    end
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 1, 1'b0);
    note_session(2, 1, 1'b1);
    csr_write(R_TIME_RX_NS_0 + 16'h10, 32'd17);
    csr_write(R_TIME_RX_NS_0 + 16'h14, 32'd300);
    csr_write(R_TIME_RX_NS_0 + 16'h18, 32'd999_999_990);
    csr_write(R_TIME_RX_NS_0 + 16'h1C, 32'd65535);
    gy_env_time_offset(1, 0, 17, 300);
    gy_env_time_offset(1, 1, 999_999_990, 65535);
    setup_session(0);
    setup_session(1, 1, 1'b0, 32'h2000_0000, 32'h7100_0000);
    setup_session(2, 1, 1'b1, 32'h3000_0000, 32'h7200_0000);
    quiesce(0);
    quiesce(1);
    quiesce(2);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 700);
    gy_env_peer(2, PEER_SET_SEGMENTATION, 1, 1, 64);
    venue_mix(0, 40);
    venue_mix(1, 40);
    venue_mix(2, 40);
    quiesce(0);
    quiesce(1);
    quiesce(2);
    for (int k = 0; k < 6; k++) begin
      r0 = new_order(0, 64'd6000 + k);
      r1 = new_order(1 + k % 2, 64'd6100 + k);
      fork
        do_order(r0, q0);
        do_order(r1, q1);
      join
      quiesce(0);
      quiesce(1 + k % 2);
    end
    for (int s = 0; s < 3; s++) check_tcp_registers(s);
    print_arm_to_wire();
    finish_test("");
  endtask

  // ---- 10 Sequence wraparound -------------------------------------------------------------

  task automatic t_seq_wrap();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0, 0, 1'b0, 32'hFFFF_FF00, 32'hFFFF_FE80);
    quiesce(0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1000);
    for (int i = 0; i < 12; i++) begin
      r = new_order(0, 64'd7000 + i);
      do_order(r, res);
      venue_mix(0, 3);
      quiesce(0);
    end
    check_tcp_registers(0);
    print_arm_to_wire();
    finish_test("");
  endtask

  // ---- Arm refusals ------------------------------------------------------------------

  task automatic t_arm_refusals();
    /*verilator no_inline_task*/
    ord_req_t r0, r1;
    ord_res_t q0, q1;
    longint   start;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b0);
    note_session(2, 0, 1'b0);
    setup_session(0);
    setup_session(1, 0, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);

    // session not open, template of the wrong type
    r0 = new_order(2, 64'd8000);
    do_order(r0, q0);
    if (q0.cause != int'(GY_REFUSE_SESSION)) fail($sformatf("closed session: cause %0d", q0.cause));
    r0 = new_order(0, 64'd8001, 3);
    do_order(r0, q0);
    if (q0.cause != int'(GY_REFUSE_TEMPLATE)) fail($sformatf("template: cause %0d", q0.cause));

    // undecided: a second arm of the session after the first one's start
    r0 = new_order(0, 64'd8002);
    r1 = new_order(0, 64'd8003);
    fork
      do_order(r0, q0);
      begin
        wait_cycles(6);
        do_order(r1, q1);
      end
    join
    if (q1.cause != int'(GY_REFUSE_UNDECIDED)) fail($sformatf("undecided: cause %0d", q1.cause));
    quiesce(0);

    // port busy: a waiting order holds the port for the other session
    void'(gy_env_host_send(0, 252, 1));
    wait_tx_start(0, start);
    r0 = new_order(0, 64'd8004);
    r0.expect_idle = 1'b0;
    r1 = new_order(1, 64'd8005);
    fork
      do_order(r0, q0);
      begin
        wait_cycles(5);
        do_order(r1, q1);
      end
    join
    if (q1.cause != int'(GY_REFUSE_PORT_BUSY)) fail($sformatf("port busy: cause %0d", q1.cause));
    quiesce(0);

    // duplicate ID, unknown original, cancel and replace of a live order
    r0 = new_order(0, 64'd8004);
    do_order(r0, q0);
    if (q0.cause != int'(GY_REFUSE_DUP_ID)) fail($sformatf("duplicate: cause %0d", q0.cause));
    r0 = new_order(0, 64'd8010, 1);
    r0.orig = 64'd9999;
    do_order(r0, q0);
    if (q0.cause != int'(GY_REFUSE_UNKNOWN_ORIG))
      fail($sformatf("unknown original: cause %0d", q0.cause));
    r0 = new_order(0, 64'd8011, 2);
    r0.orig = 64'd8002;
    do_order(r0, q0);
    quiesce(0);
    r0 = new_order(0, 64'd8012, 1);
    r0.orig = 64'd8011;
    do_order(r0, q0);
    quiesce(0);

    // send limit: the venue closes its window
    gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    quiesce(0);
    r0 = new_order(0, 64'd8013);
    do_order(r0, q0);
    if (q0.cause != int'(GY_REFUSE_SEND_LIMIT)) fail($sformatf("send limit: cause %0d", q0.cause));
    gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    quiesce(0);
    r0 = new_order(0, 64'd8014);
    do_order(r0, q0);
    quiesce(0);
    finish_test("Zero Window,Zero window,ZeroWindow,window full,completely full");
  endtask

  // ---- Throttle -------------------------------------------------------------------------

  task automatic t_throttle();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    longint   first;
    int       admitted = 0, refused = 0;
    localparam int N = 3;
    localparam int W = 600;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, N, W);
    quiesce(0);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < N + 1; i++) begin
        r = new_order(0, 64'd9000 + round * 20 + i);
        r.late_mode = LATE_FROM_ARM;
        r.late_off = 1;
        r.go_mode = GO_FROM_ARM;
        r.go_off = 2;
        if (round == 1 && i == 1) begin
          r.abort = 1'b1;
          r.expect_status = int'(GY_OSTAT_ABORT_STRATEGY);
        end
        do_order(r, res);
        if (i == 0) first = res.arm_cycle;
        if (res.cause == int'(GY_REFUSE_THROTTLE)) refused++;
        else if (res.cause == 0) admitted++;
      end
      // probes at one cycle before the window edge, at it and one after
      wait_until(first + W - 1 + round);
      r = new_order(0, 64'd9000 + round * 20 + 10);
      r.late_mode = LATE_FROM_ARM;
      r.late_off = 1;
      r.go_mode = GO_FROM_ARM;
      r.go_off = 2;
      do_order(r, res);
      if (res.cause == int'(GY_REFUSE_THROTTLE)) refused++;
      else if (res.cause == 0) admitted++;
      quiesce(0);
      wait_until(res.arm_cycle + W + 5);
    end
    $display("MEASURE %s throttle N=%0d W=%0d admitted=%0d refused=%0d", run_name, N, W,
             admitted, refused);
    finish_test("");
  endtask

  // ---- Receive impairments -------------------------------------------------------------

  task automatic t_rx_impair();
    /*verilator no_inline_task*/
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    gy_env_peer(0, PEER_SET_RTO, 50000, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    gy_env_peer(0, PEER_SET_IMPAIR, 30, 30, 60);
    venue_mix(0, 150);
    quiesce(0, 1500000);
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 40);
    gy_env_peer(0, PEER_SET_IMPAIR, 20, 20, 100);
    venue_mix(0, 100, 1'b0);
    quiesce(0, 1500000);
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    check_tcp_registers(0);
    finish_test("retransmission,not captured,out-of-order,duplicate ack,ACKed segment");
  endtask

  // ---- Order events ---------------------------------------------------------------------

  task automatic t_order_events();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    // new order, partial and final fills
    r = new_order(0, 64'd100);
    r.qty = 500;
    do_order(r, res);
    quiesce(0);
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, 100, 200, 300);
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, 100, 300, 0);
    quiesce(0);
    // cancel with the venue's cancel ack
    r = new_order(0, 64'd101);
    do_order(r, res);
    quiesce(0);
    r = new_order(0, 64'd102, 1);
    r.orig = 64'd101;
    do_order(r, res);
    quiesce(0);
    // replace: the venue acks the new ID, which retires the original
    r = new_order(0, 64'd103);
    do_order(r, res);
    quiesce(0);
    r = new_order(0, 64'd104, 2);
    r.orig = 64'd103;
    do_order(r, res);
    quiesce(0);
    // reject, overfill and unknown ID
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    r = new_order(0, 64'd105);
    do_order(r, res);
    gy_env_peer(0, PEER_SEND_REJECT, 105, 1, 0);
    quiesce(0);
    r = new_order(0, 64'd106);
    r.qty = 50;
    do_order(r, res);
    gy_env_peer(0, PEER_SEND_ACK, 106, 50, 0);
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, 106, 80, 0);
    gy_env_peer(0, PEER_SEND_ACK, 64'd424242, 5, 0);
    quiesce(0);
    $display("MEASURE %s order_events=%0d", run_name, evt_count);
    finish_test("");
  endtask

  // ---- Record and cancel naming another session's order -------------------------------

  // Session 1's venue sends a fill for the order that session 0 sent, and
  // session 1 then arms a cancel of it
  task automatic t_order_other_session();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b0);
    setup_session(0);
    setup_session(1, 0, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);

    r = new_order(0, 64'd9000);
    r.qty = 500;
    do_order(r, res);
    quiesce(0);

    gy_env_peer(1, PEER_SEND_FILL_LEAVES, 9000, 200, 300);
    quiesce(1);

    r = new_order(1, 64'd9001, 1);
    r.orig = 64'd9000;
    do_order(r, res);
    quiesce(1);
    quiesce(0);
    finish_test("");
  endtask

  // ---- Malformed and boundary frames -------------------------------------------------

  task automatic t_rx_cases();
    /*verilator no_inline_task*/
    string dir;
    int    n;
    int    runts[2], oversize[2], hosts[2];
    int    ipcsum_case;
    if (!$value$plusargs("CASES=%s", dir)) dir = "dv/tests/cases";
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    n = gy_env_case_load({dir, "/rx_cases.txt"});
    if (n == 0) fail("no receive cases loaded");
    ipcsum_case = gy_env_case_find("ipcsum");
    for (int p = 0; p < PORTS; p++) begin
      runts[p] = 0;
      oversize[p] = 0;
      hosts[p] = 0;
      for (int i = 0; i < n; i++) begin
        // The bad IP checksum case matches session 0 only on its own port.
        // On another port it matches nothing and is queued for the host as
        // unmatched, which the case does not expect.
        if (p != 0 && i == ipcsum_case) continue;
        case (gy_env_case_inject(i, p))
          0: hosts[p]++;
          1: runts[p]++;
          2: oversize[p]++;
          3: ;
          default: fail($sformatf("receive case %0d has an unknown outcome", i));
        endcase
        wait_cycles(400);
      end
    end
    // the session still delivers after the cases
    gy_env_peer(0, PEER_SEND_ACK, 64'd77, 1, 0);
    quiesce(0);
    for (int k = 0; k < 100 && gy_env_host_rx_outstanding() != 0; k++) wait_cycles(100);
    for (int p = 0; p < PORTS; p++) begin
      logic [15:0] base = R_PORT_BASE + 16'(p * 'h40);
      csr_expect(base + 16'h04, 32'(runts[p]));
      csr_expect(base + 16'h08, 32'(oversize[p]));
      csr_expect(base + 16'h14, 32'(hosts[p]));
      csr_expect(base + 16'h18, 32'd0);
    end
    finish_test("");
  endtask

  // ---- Session commands ---------------------------------------------------------------

  task automatic t_session_cmds();
    /*verilator no_inline_task*/
    ord_req_t    r;
    ord_res_t    res;
    bit          ok;
    int          n;
    logic [31:0] state;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b0);
    setup_session(0);
    setup_session(1, 0, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    r = new_order(0, 64'd10100);
    do_order(r, res);
    quiesce(0);

    // the venue loses the next order, then the session is reset alone
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    r = new_order(0, 64'd10101);
    do_order(r, res);
    wait_cycles(100);
    // The specification does not say when the command takes effect, so the
    // arm waits for the state register to show CLOSED.
    csr_write(R_SESSION_CMD, 32'd0 | (32'd3 << 8));
    csr_write(R_SESSION_SELECT, 32'd0);
    n = 0;
    do begin
      csr_read(R_SESSION_STATE, state);
      if (n++ > 500) begin
        fail("session 0 not CLOSED after the reset command");
        break;
      end
    end while (state[3:0] != 4'(GY_TCP_CLOSED) || state[8]);
    gy_env_set_live(0, 0);
    r = new_order(0, 64'd10102);
    do_order(r, res);
    if (res.cause != int'(GY_REFUSE_SESSION))
      fail($sformatf("arm after the session reset: cause %0d", res.cause));
    n = 0;
    while (gy_env_peer_query(0, PEER_RST_RX) == 0 && n++ < 2000) @(posedge clk);
    if (gy_env_peer_query(0, PEER_RST_RX) == 0) fail("no RST after the session reset");
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_expect(R_SESSION_STATE, 32'(GY_TCP_CLOSED), 32'h10F);
    wait_cycles(100);
    r = new_order(1, 64'd10103);
    do_order(r, res);
    quiesce(1);

    // reopen: the venue's accept names order 2 as the next, so 10101 is lost
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    open_session(0, ok);
    quiesce(0);
    if (gy_env_peer_query(0, PEER_LOGIN_NEXT_IN) != gy_env_model_query(0, MODEL_IN_VSEQ) + 1)
      fail($sformatf("login after the reset asks for %0d, %0d messages were received",
                     gy_env_peer_query(0, PEER_LOGIN_NEXT_IN), gy_env_model_query(0, MODEL_IN_VSEQ)));
    r = new_order(0, 64'd10104);
    do_order(r, res);
    quiesce(0);

    // close: logout, then FIN
    csr_write(R_SESSION_CMD, 32'd1 | (32'd2 << 8));
    gy_env_set_live(1, 0);
    n = 0;
    while ((gy_env_peer_query(1, PEER_LOGOUTS_RX) == 0 || gy_env_peer_query(1, PEER_FIN_RCVD) == 0) && n++ < 20000)
      @(posedge clk);
    if (gy_env_peer_query(1, PEER_LOGOUTS_RX) == 0) fail("no logout after the close command");
    if (gy_env_peer_query(1, PEER_FIN_RCVD) == 0) fail("no FIN after the close command");
    wait_cycles(500);
    finish_test("same ports,ACKed segment,not captured");
  endtask

  // ---- Window closing under an armed order -----------------------------------------

  // The order waits behind a host frame of the largest size, so its go
  // deadline falls about 45 cycles after the arm. The venue's zero window
  // leaves the peer before the arm and reaches the engine about 30 cycles
  // later, after the arm check and before the go deadline.
  task automatic t_window_close();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    longint   start;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);
    for (int k = 0; k < 3; k++) begin
      void'(gy_env_host_send(0, 252, 1));
      wait_tx_start(0, start);
      gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      r = new_order(0, 64'd11000 + k);
      r.expect_idle = 1'b0;
      r.expect_status = int'(GY_OSTAT_ABORT_SEND_LIMIT);
      do_order(r, res);
      gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      quiesce(0);
      r = new_order(0, 64'd11100 + k);
      do_order(r, res);
      quiesce(0);
    end
    finish_test("Zero Window,Zero window,ZeroWindow,window full,completely full");
  endtask

  // ---- Heartbeats ---------------------------------------------------------------------

  // Waits until the venue has counted a number of the engine's heartbeats,
  // or at most the limit
  task automatic wait_heartbeats(input int s, input longint count, input longint limit);
    /*verilator no_inline_task*/
    longint deadline = cycle + limit;
    while (gy_env_peer_query(s, PEER_HEARTBEATS_RX) < count && cycle < deadline) wait_cycles(1000);
  endtask

  // One millisecond is ms_cycles() cycles. A timer kept in whole milliseconds can
  // be early or late by one tick, which the specification does not bound, so
  // the test takes half to twice the interval.
  task automatic t_heartbeat();
    /*verilator no_inline_task*/
    let MS = ms_cycles();
    bit     ok;
    longint gap_min, gap_max;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 1);
    open_session(0, ok);
    quiesce(0);
    wait_heartbeats(0, 3, 4 * MS);
    gap_min = gy_env_peer_query(0, PEER_HB_GAP_MIN);
    gap_max = gy_env_peer_query(0, PEER_HB_GAP_MAX);
    $display("MEASURE %s heartbeats=%0d gap_cycles min=%0d max=%0d interval=%0d", run_name,
             gy_env_peer_query(0, PEER_HEARTBEATS_RX), gap_min, gap_max, MS);
    if (gy_env_peer_query(0, PEER_HEARTBEATS_RX) < 3) fail("fewer than three heartbeats in four intervals");
    else if (gap_min < MS / 2 || gap_max > 2 * MS)
      fail("heartbeat spacing outside half to twice the interval");
    quiesce(0);
    finish_test("");
  endtask

  // ---- Configuration commit on a live session ------------------------------------------

  // The commit is written while the venue streams long segments, so that it
  // waits for the end of a frame. A shadow write issued right behind it must
  // be held off until the commit completes, and the commit must apply the
  // values written before it.
  task automatic t_config_live();
    /*verilator no_inline_task*/
    let MS = ms_cycles();
    localparam int          N0 = 2;
    localparam int unsigned W0 = 400;
    localparam int          N1 = 4;
    localparam int unsigned W1 = 1000;
    ord_req_t    r;
    ord_res_t    res;
    bit          ok;
    logic [31:0] data;
    logic [1:0]  resp;
    longint      commit_cycle, done_cycle, aw_cycle, first;
    longint      hb_before, hb_start;
    int          held = 0, pending_reads = 0, admitted = 0, refused = 0, late_pending = 0;
    bit          write_done = 1'b0;

    max_cycles = 8_000_000;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, N0, W0);
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);
    for (int i = 0; i < 4; i++) begin
      r = new_order(0, 64'd12000 + i);
      do_order(r, res);
      venue_mix(0, 2);
      quiesce(0);
    end
    wait_cycles(W0 + 10);

    // venue stream in flight, then the new shadow set
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1000, 1460);
    for (int i = 0; i < 40; i++) gy_env_peer(0, PEER_SEND_BULLETIN, i, 0, 0);
    venue_mix(0, 30, 1'b0);
    wait_cycles(300);
    if (gy_env_peer_query(0, PEER_UNACKED) == 0) fail("venue stream not in flight at the commit");
    csr_write(R_SHADOW_PORT, 32'd0);
    csr_write(R_SHADOW_ISS, 32'h1000_0000);
    csr_write(R_SHADOW_MSS, 32'(gy_env_cfg(0, 'h48)));
    csr_write(R_SHADOW_USER_HI, 32'(gy_env_cfg(0, 'h4C)));
    csr_write(R_SHADOW_USER_LO, 32'(gy_env_cfg(0, 'h50)));
    csr_write(R_SHADOW_TIMERS, 32'hFFFF_0001);
    csr_write(R_SHADOW_THR_N, 32'(N1));
    csr_write(R_SHADOW_THR_W, W1);
    csr_write(R_SHADOW_RTO, 32'h0008_0001);
    csr_write(R_SHADOW_COMMIT, 32'h8000_0000);
    commit_cycle = cycle;

    // held shadow write against pending reads
    aw_cycle = -1;
    done_cycle = -1;
    fork
      begin
        csr_write_resp(R_SHADOW_THR_N, 32'd9, resp);
        if (resp !== RESP_OKAY) fail($sformatf("held shadow write answered %b", resp));
        write_done = 1'b1;
      end
      begin
        while (!write_done) begin
          @(posedge clk);
          if (s_axil_awvalid && !s_axil_awready) held++;
          if (s_axil_awvalid && s_axil_awready && aw_cycle < 0) aw_cycle = cycle;
        end
      end
      begin
        int n = 0;
        do begin
          longint issued = cycle;
          csr_read(R_SHADOW_COMMIT, data);
          if (data[5:0] != 6'd0)
            fail($sformatf("SHADOW_COMMIT reads session %0d, 0 written", data[5:0]));
          if (data[31]) begin
            pending_reads++;
            if (aw_cycle >= 0 && issued > aw_cycle)
              late_pending++;
          end
          if (++n > 4000) begin
            fail("shadow commit stays pending on a live session");
            break;
          end
        end while (data[31]);
        done_cycle = cycle;
      end
    join
    $display("MEASURE %s commit_pending_cycles<=%0d pending_reads=%0d aw_held_cycles=%0d",
             run_name, done_cycle - commit_cycle, pending_reads, held);
    if (late_pending)
      fail($sformatf("%0d reads of a pending commit after the held shadow write was taken",
                     late_pending));
    if (pending_reads && held == 0)
      fail("shadow write taken while the commit was pending");
    if (pending_reads == 0)
      $display("NOTE %s commit completed before the first read, hold-off not exercised",
               run_name);
    csr_expect(R_SHADOW_THR_N, 32'd9, 32'h1F);
    csr_expect(R_SHADOW_COMMIT, 32'h0, 32'h8000_0000);
    gy_env_set_throttle(0, 32'h1000_0000, N1, W1);
    quiesce(0, 400000);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);

    // throttle of the first configuration: N1 in W1 cycles, the next refused
    wait_cycles(int'(W0 + W1) + 10);
    for (int i = 0; i < N1 + 1; i++) begin
      r = new_order(0, 64'd12100 + i);
      r.late_mode = LATE_FROM_ARM;
      r.late_off = 1;
      r.go_mode = GO_FROM_ARM;
      r.go_off = 2;
      do_order(r, res);
      if (i == 0) first = res.arm_cycle;
      if (res.cause == int'(GY_REFUSE_THROTTLE)) refused++;
      else if (res.cause == 0) admitted++;
      if (i == N1 && res.cause != int'(GY_REFUSE_THROTTLE))
        fail($sformatf("arm %0d in %0d cycles not refused by the throttle, cause %0d", N1 + 1,
                       res.arm_cycle - first + 1, res.cause));
    end
    if (cycle - first >= W1) fail("throttle burst longer than the window");
    wait_until(first + W1 + 1);
    r = new_order(0, 64'd12110);
    r.late_mode = LATE_FROM_ARM;
    r.late_off = 1;
    r.go_mode = GO_FROM_ARM;
    r.go_off = 2;
    do_order(r, res);
    if (res.cause == int'(GY_REFUSE_THROTTLE)) refused++;
    else if (res.cause == 0) admitted++;
    $display("MEASURE %s throttle N=%0d W=%0d admitted=%0d refused=%0d", run_name, N1, W1,
             admitted, refused);
    if (admitted != N1 + 1 || refused != 1)
      fail($sformatf("throttle after the commit: admitted %0d refused %0d, expected %0d and 1",
                     admitted, refused, N1 + 1));
    quiesce(0);

    // heartbeats at the new interval, venue traffic alongside
    hb_before = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    hb_start = cycle;
    venue_mix(0, 20);
    wait_cycles(int'(4 * MS));
    $display("MEASURE %s heartbeats=%0d before=%0d gap_cycles min=%0d max=%0d interval=%0d",
             run_name, gy_env_peer_query(0, PEER_HEARTBEATS_RX) - hb_before, hb_before,
             gy_env_peer_query(0, PEER_HB_GAP_MIN), gy_env_peer_query(0, PEER_HB_GAP_MAX), MS);
    if (gy_env_peer_query(0, PEER_HEARTBEATS_RX) - hb_before < 3)
      fail("fewer than three heartbeats in four intervals after the commit");
    else if (gy_env_peer_query(0, PEER_HB_GAP_MIN) < MS / 2 || gy_env_peer_query(0, PEER_HB_GAP_MAX) > 2 * MS)
      fail("heartbeat spacing outside half to twice the committed interval");

    // orders and venue data still flow
    for (int i = 0; i < 4; i++) begin
      wait_cycles(int'(W1));
      r = new_order(0, 64'd12200 + i);
      do_order(r, res);
      venue_mix(0, 5);
    end
    quiesce(0);
    check_tcp_registers(0);
    print_arm_to_wire();
    finish_test("");
  endtask

  // ---- Receive at line rate on both ports ----------------------------------------------

  // Every payload length from 1 byte to the MSS in turn, at the shortest
  // gap and on both start lanes, on both ports at once
  task automatic t_rx_line_rate();
    /*verilator no_inline_task*/
    localparam int BULLETINS = 2500;
    longint frames[2], starts4[2], gap_min[2], idle[2], bytes0[2], t0, tight[2], flen[2];
    int     lengths[2];
    bit     after_term[2];
    bit     seen_len[2][2048];
    bit     watching = 1'b1;
    if (PORTS < 2) begin
      fail("rx_line_rate needs the large build");
      return;
    end
    max_cycles = 4_000_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 1, 1'b0);
    setup_session(0);
    setup_session(1, 1, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    for (int p = 0; p < 2; p++) begin
      frames[p] = 0;
      starts4[p] = 0;
      gap_min[p] = 1 << 30;
      idle[p] = 0;
      after_term[p] = 1'b0;
      tight[p] = 0;
      flen[p] = -1;
      lengths[p] = 0;
      for (int k = 0; k < 2048; k++) seen_len[p][k] = 1'b0;
      bytes0[p] = gy_env_model_query(p, MODEL_COMMITTED);
    end

    fork
      begin
        while (watching) begin
          @(posedge clk);
          for (int p = 0; p < 2; p++)
            for (int lane = 0; lane < 8; lane++) begin
              logic [7:0] b = xgmii_rx_data[p][8*lane+:8];
              if (!xgmii_rx_ctrl[p][lane]) begin
                if (flen[p] >= 0) flen[p]++;
                continue;
              end
              if (b == GY_XGMII_TERM) begin
                // Ethernet length with the FCS, less the preamble and SFD
                if (flen[p] >= 7 && flen[p] - 7 < 2048) seen_len[p][flen[p] - 7] = 1'b1;
                flen[p] = -1;
                after_term[p] = 1'b1;
                idle[p] = 0;
              end else if (b == GY_XGMII_IDLE) begin
                if (after_term[p]) idle[p]++;
              end else if (b == GY_XGMII_START) begin
                frames[p]++;
                if (lane == 4) starts4[p]++;
                if (after_term[p] && idle[p] < gap_min[p]) gap_min[p] = idle[p];
                if (after_term[p] && idle[p] <= 8) tight[p]++;
                flen[p] = 0;
                after_term[p] = 1'b0;
              end
            end
        end
      end
    join_none

    t0 = cycle;
    for (int s = 0; s < 2; s++) begin
      gy_env_peer(s, PEER_SET_RX_GAP, 5, 5, 500);
      gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
      gy_env_peer_sweep(s, 1, 1460);
      for (int i = 0; i < BULLETINS; i++) gy_env_peer(s, PEER_SEND_BULLETIN, i, 0, 0);
    end
    quiesce(0, 2_000_000);
    quiesce(1, 2_000_000);
    watching = 1'b0;
    wait_cycles(2);
    for (int p = 0; p < 2; p++) begin
      int missing = 0;
      // every payload length from 1 byte to the MSS, 60-byte frames padded
      for (int k = 64; k <= 1518; k++) begin
        if (seen_len[p][k]) lengths[p]++;
        else missing++;
      end
      $display("MEASURE %s port%0d frame_lengths_64_to_1518=%0d missing=%0d gaps_of_8_or_less=%0d",
               run_name, p, lengths[p], missing, tight[p]);
      if (missing) fail($sformatf("port %0d: %0d frame lengths from 64 to 1518 bytes not sent",
                                  p, missing));
      $display("MEASURE %s port%0d frames=%0d lane4_starts=%0d min_gap_bytes=%0d decoded_bytes=%0d sent_bytes=%0d",
               run_name, p, frames[p], starts4[p], gap_min[p],
               gy_env_model_query(p, MODEL_COMMITTED) - bytes0[p], gy_env_peer_query(p, PEER_OUT_LEN));
      if (frames[p] < 2000) fail($sformatf("port %0d: only %0d frames", p, frames[p]));
      if (gap_min[p] != 5)
        fail($sformatf("port %0d: shortest receive gap %0d bytes, 5 intended", p, gap_min[p]));
      if (starts4[p] == 0 || starts4[p] == frames[p])
        fail($sformatf("port %0d: frames not on both start lanes", p));
      if (gy_env_peer_query(p, PEER_RETRANSMITS) != 0)
        fail($sformatf("port %0d: venue retransmitted %0d times", p, gy_env_peer_query(p, PEER_RETRANSMITS)));
    end
    $display("MEASURE %s stream_cycles=%0d", run_name, cycle - t0);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 16, 500);
    gy_env_peer(1, PEER_SET_RX_GAP, 5, 16, 500);
    check_tcp_registers(0);
    check_tcp_registers(1);
    finish_test("");
  endtask

  // ---- Dispatch ----------------------------------------------------------------------------

  // Every task opens with /*verilator no_inline_task*/ to be compiled on its own
  task automatic run_test(input string name);
    /*verilator no_inline_task*/
    case (name)
      "reset_access":  t_reset_access();
      "session_open":  t_session_open();
      "order_idle":    t_order_idle();
      "rx_deframe":    t_rx_deframe();
      "rx_kill":       t_rx_kill();
      "busy_port":     t_busy_port();
      "deadlines":     t_deadlines();
      "reset_traffic": t_reset_traffic();
      "two_ports":     t_two_ports();
      "seq_wrap":      t_seq_wrap();
      "arm_refusals":  t_arm_refusals();
      "throttle":      t_throttle();
      "rx_impair":     t_rx_impair();
      "order_events":  t_order_events();
      "order_other_session": t_order_other_session();
      "rx_cases":      t_rx_cases();
      "session_cmds":  t_session_cmds();
      "window_close":  t_window_close();
      "heartbeat":     t_heartbeat();
      "rx_reorder":    t_rx_reorder();
      "config_live":   t_config_live();
      "rx_line_rate":  t_rx_line_rate();
      "rx_ooo_fifth":             t_rx_ooo_fifth();
      "rx_ooo_overlap_held":      t_rx_ooo_overlap_held();
      "rx_ooo_overlap_delivered": t_rx_ooo_overlap_delivered();
      "rx_ooo_full":              t_rx_ooo_full();
      "rx_ooo_wrap":              t_rx_ooo_wrap();
      "rx_ooo_kill":              t_rx_ooo_kill();
      "rx_ooo_reset_drain":       t_rx_ooo_reset_drain();
      "rx_ooo_drain_kill":        t_rx_ooo_drain_kill();
      "rx_ooo_random":            t_rx_ooo_random();
      "rx_ooo_last_block":        t_rx_ooo_last_block();
      "tx_rto":        t_tx_rto();
      "tx_fast_rtx":   t_tx_fast_rtx();
      "tx_rtx_loss":   t_tx_rtx_loss();
      "tx_retry_limit": t_tx_retry_limit();
      "tx_loss_random": t_tx_loss_random();
      "tx_rto_spec":   t_tx_rto_spec();
      "tx_abort_ack":  t_tx_abort_ack();
      "tx_window_armed": t_tx_window_armed();
      "tx_wrap_loss":  t_tx_wrap_loss();
      "timer_regs":    t_timer_regs();
      "reconnect":     t_reconnect();
      "reconnect_loss": t_reconnect_loss();
      "reconnect_disabled": t_reconnect_disabled();
      "reconnect_inflight": t_reconnect_inflight();
      "reconnect_replay": t_reconnect_replay();
      "rtx_cut":       t_rtx_cut();
      "arm_send_limit": t_arm_send_limit();
      "event_worst":   t_event_worst();
      "sweep_time":    t_sweep_time();
      "ordtab_mix":    t_ordtab_mix();
      "tcp_states":    t_tcp_states();
      default:         fail({"unknown test ", name});
    endcase
  endtask
