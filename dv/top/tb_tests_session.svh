// =============================================================================
// tb_tests_session.svh : Reconnect, timer, sweep, send-limit and rate tests
// =============================================================================

  // ---- Timing helpers --------------------------------------------------------------

  let SES_MS = ms_cycles();

  // A timer of T ms expires between T - 1 and T ms after its start and is
  // acted on within 2 x SESSIONS + 32 cycles. Measured at the venue, the
  // grant, the frame and the venue's turnaround add under 300 cycles more.
  function automatic longint timer_slack();
    return longint'(2 * SESSIONS + 32 + 300);
  endfunction

  // Timer latency at the worst event rate with h flags of the session ahead
  function automatic longint timer_latency_bound(input int h);
    return SMALL ? longint'((3 * h + 4) * SESSIONS + 32) : longint'((9 * h + 10) * SESSIONS + 32);
  endfunction

  function automatic bit in_timer_window(input longint gap, input int ms, input int extra_ms = 0);
    longint lo = longint'(ms - 1 + (extra_ms > 0 ? extra_ms - 1 : 0)) * SES_MS - 300;
    longint hi = longint'(ms + extra_ms) * SES_MS + 2 * timer_slack();
    return gap >= lo && gap <= hi;
  endfunction

  task automatic session_state(input int s, output logic [31:0] state);
    /*verilator no_inline_task*/
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_SESSION_STATE, state);
  endtask

  // Polls SESSION_STATE until the TCP state reads want. Returns the cycle of
  // the first read that shows it, or -1.
  task automatic wait_tcp_state(input int s, input int want, input longint limit,
                                output longint at);
    /*verilator no_inline_task*/
    logic [31:0] state;
    longint      t0 = cycle;
    at = -1;
    csr_write(R_SESSION_SELECT, 32'(s));
    while (cycle - t0 < limit) begin
      csr_read(R_SESSION_STATE, state);
      if (int'(state[3:0]) == want) begin
        at = cycle;
        return;
      end
      wait_cycles(40);
    end
  endtask

  task automatic wait_peer_count(input int s, input int what, input longint above,
                                 input longint limit, output bit ok);
    /*verilator no_inline_task*/
    longint t0 = cycle;
    ok = 1'b0;
    while (cycle - t0 < limit) begin
      if (gy_env_peer_query(s, what) > above) begin
        ok = 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Waits for arms to be accepted again after an automatic open
  task automatic await_live(input int s, input longint limit, output bit ok);
    /*verilator no_inline_task*/
    logic [31:0] state;
    longint      t0 = cycle;
    ok = 1'b0;
    csr_write(R_SESSION_SELECT, 32'(s));
    while (cycle - t0 < limit) begin
      csr_read(R_SESSION_STATE, state);
      if (state[8]) begin
        if (state[3:0] != 4'(GY_TCP_ESTABLISHED) || state[6:4] != 3'(GY_VEN_LIVE) || state[9])
          fail($sformatf("session %0d: state %h with arms accepted", s, state));
        gy_env_set_live(s, 1);
        gy_env_recon_live(s);
        ok = 1'b1;
        return;
      end
      wait_cycles(50);
    end
    fail($sformatf("session %0d: arms not accepted within %0d cycles of the reconnect", s, limit));
  endtask

  // A lost connection has closed at the venue. The engine must show the
  // reconnect wait, then send a SYN from the next ISS after the wait the
  // model gives, log in for the next inbound message and reach LIVE.
  // extra_ms is a close timer that runs at the engine before the wait.
  task automatic expect_reconnect(input int s, input string kind, input int extra_ms = 0,
                                  input bit to_live = 1'b1);
    /*verilator no_inline_task*/
    int          wait_ms;
    longint      closed_at, syn_at, syns, gap, in_vseq;
    logic [31:0] state;
    bit          ok, seen_wait = 1'b0;
    longint      t0 = cycle;

    gy_env_set_live(s, 0);
    in_vseq = gy_env_model_query(s, MODEL_IN_VSEQ);
    wait_ms = gy_env_recon_loss(s);
    closed_at = gy_env_peer_query(s, PEER_CLOSED_AT);
    syns = gy_env_peer_query(s, PEER_SYNS);
    if (wait_ms == 0) begin
      fail($sformatf("%s: the model gives no reconnect", kind));
      return;
    end

    // reconnect-wait bit while CLOSED
    csr_write(R_SESSION_SELECT, 32'(s));
    while (!seen_wait && gy_env_peer_query(s, PEER_SYNS) == syns &&
           cycle - t0 < longint'(extra_ms + wait_ms + 1) * SES_MS) begin
      csr_read(R_SESSION_STATE, state);
      if (state[9]) begin
        seen_wait = 1'b1;
        if (state[3:0] != 4'(GY_TCP_CLOSED) || state[8])
          fail($sformatf("%s: state %h during the reconnect wait", kind, state));
      end else begin
        wait_cycles(100);
      end
    end
    if (!seen_wait) fail($sformatf("%s: SESSION_STATE[9] never read one before the SYN", kind));

    wait_peer_count(s, PEER_SYNS, syns, longint'(extra_ms + wait_ms + 1) * SES_MS, ok);
    if (!ok) begin
      fail($sformatf("%s: no SYN within %0d ms of the close", kind, extra_ms + wait_ms + 1));
      finish_test("");
    end
    syn_at = gy_env_peer_query(s, PEER_SYN_AT);
    gap = syn_at - closed_at;
    $display("MEASURE %s reconnect %s wait_ms=%0d extra_ms=%0d close_to_syn_cycles=%0d", run_name,
             kind, wait_ms, extra_ms, gap);
    if (!in_timer_window(gap, wait_ms, extra_ms))
      fail($sformatf("%s: SYN %0d cycles after the close, wait of %0d ms (plus %0d ms)", kind,
                     gap, wait_ms, extra_ms));
    if (32'(gy_env_peer_query(s, PEER_LAST_SYN_SEQ)) != 32'(gy_env_model_query(s, MODEL_RECON_ISS)))
      fail($sformatf("%s: SYN from ISS %h, model %h", kind,
                     32'(gy_env_peer_query(s, PEER_LAST_SYN_SEQ)),
                     32'(gy_env_model_query(s, MODEL_RECON_ISS))));
    if (!to_live) return;
    await_live(s, 40 * SES_MS / 10, ok);
    if (!ok) return;
    // the replay after the login has moved the count on since the loss
    if (gy_env_peer_query(s, PEER_LOGIN_NEXT_IN) != in_vseq + 1)
      fail($sformatf("%s: login asks for inbound %0d, %0d messages were decoded before the loss",
                     kind, gy_env_peer_query(s, PEER_LOGIN_NEXT_IN), in_vseq));
  endtask

  // No SYN may leave until a wait of ms would have ended, and the session
  // stays CLOSED without the reconnect-wait bit
  task automatic expect_no_reconnect(input int s, input string kind, input int ms);
    /*verilator no_inline_task*/
    longint      syns = gy_env_peer_query(s, PEER_SYNS);
    logic [31:0] state;
    wait_cycles(int'(longint'(ms) * SES_MS + 4 * timer_slack()));
    if (gy_env_peer_query(s, PEER_SYNS) != syns)
      fail($sformatf("%s: %0d SYNs sent by a session that must stay closed", kind,
                     gy_env_peer_query(s, PEER_SYNS) - syns));
    session_state(s, state);
    if (state[3:0] != 4'(GY_TCP_CLOSED) || state[9])
      fail($sformatf("%s: state %h, expected CLOSED without a reconnect wait", kind, state));
  endtask

  task automatic session_cmd(input int s, input int cmd);
    /*verilator no_inline_task*/
    csr_write(R_SESSION_CMD, 32'(s) | (32'(cmd) << 8));
  endtask

  // Commit of a new reconnect word, everything else as configured
  task automatic commit_reconnect(input int s, input bit closed, input logic [31:0] word,
                                  input int unsigned iss = 32'h1000_0000);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int          n = 0;
    csr_write(R_SHADOW_RECON, word);
    gy_env_recon_commit(s, int'(closed), int'(iss), int'(word[15:0]), int'(word[31:16]));
    csr_write(R_SHADOW_COMMIT, 32'(s) | 32'h8000_0000);
    do begin
      csr_read(R_SHADOW_COMMIT, data);
      if (++n > 2000) begin
        fail("shadow commit stays pending");
        break;
      end
    end while (data[31]);
  endtask

  // Sends one order and lets the venue answer it
  task automatic one_order(input int s, input longint unsigned clid, input bit idle = 1'b1);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    r = new_order(s, clid);
    r.expect_idle = idle;
    do_order(r, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("session %0d clid %0d: cause %0d status %0d", s, clid, res.cause,
                     res.status));
  endtask

  // ---- Timer registers ---------------------------------------------------------------

  task automatic t_timer_regs();
    /*verilator no_inline_task*/
    localparam int KA  = 1;
    localparam int FW2 = 1;
    localparam int TW  = 3;
    logic [31:0] data;
    logic [1:0]  resp;
    longint      at, t_ack, t_resend;
    bit          ok;

    max_cycles = 6_000_000;
    reset_and_wait();
    set_tick_step(64);

    // reset values and reserved addresses
    csr_expect(R_SHADOW_PORT, 32'h0);
    csr_expect(R_SHADOW_ISS, 32'h0);
    csr_expect(R_SHADOW_TIMERS, 32'h0);
    csr_expect(R_SHADOW_THR_N, 32'h0);
    csr_expect(R_SHADOW_THR_W, 32'h0);
    csr_expect(R_SHADOW_RTO, 32'h0);
    csr_expect(R_SHADOW_COMMIT, 32'h0);
    csr_expect(R_SHADOW_KA, 32'h0);
    csr_expect(R_SHADOW_CLOSE, 32'h03E8_03E8);
    csr_expect(R_SHADOW_RECON, 32'h0);
    for (int k = 0; k < 3; k++) begin
      logic [15:0] a = R_SHADOW_MSS + 16'(4 * k);
      csr_write_resp(a, 32'hFFFF_FFFF, resp);
      if (resp !== RESP_OKAY) fail($sformatf("write of reserved %h answered %b", a, resp));
      csr_read_resp(a, data, resp);
      if (resp !== RESP_OKAY || data !== 32'h0)
        fail($sformatf("reserved %h reads %h with %b", a, data, resp));
    end
    csr_write(R_SHADOW_KA, 32'hFFFF_FFFF);
    csr_expect(R_SHADOW_KA, 32'h0000_FFFF);
    csr_write(R_SHADOW_CLOSE, 32'h1234_5678);
    csr_expect(R_SHADOW_CLOSE, 32'h1234_5678);
    csr_write(R_SHADOW_RECON, 32'h8765_4321);
    csr_expect(R_SHADOW_RECON, 32'h8765_4321);
    session_state(0, data);
    if (data[9:0] != 10'h0) fail($sformatf("session 0 after reset: state %h", data));

    // keepalive every KA ms, answered by the venue
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 0, 0, KA,
                      (32'(TW) << 16) | 32'(FW2));
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);
    wait_peer_count(0, PEER_KEEPALIVES_RX, 1, longint'(3 * KA + 1) * SES_MS, ok);
    $display("MEASURE %s keepalive_ms=%0d keepalives=%0d gap_cycles min=%0d max=%0d", run_name, KA,
             gy_env_peer_query(0, PEER_KEEPALIVES_RX), gy_env_peer_query(0, PEER_KA_GAP_MIN),
             gy_env_peer_query(0, PEER_KA_GAP_MAX));
    if (!ok) fail("fewer than two keepalives in three intervals");
    else if (!in_timer_window(gy_env_peer_query(0, PEER_KA_GAP_MIN), KA) ||
             !in_timer_window(gy_env_peer_query(0, PEER_KA_GAP_MAX), KA))
      fail("keepalive spacing outside the SHADOW_KEEPALIVE interval");
    if (gy_env_peer_query(0, PEER_RST_RX) != 0) fail("RST while keepalives were answered");
    one_order(0, 64'd20001);
    quiesce(0);

    // FIN-WAIT-2: the venue acknowledges the FIN and holds its own
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    wait_peer_count(0, PEER_FIN_RCVD, 0, 20000, ok);
    if (!ok) fail("no FIN after the close command");
    t_ack = gy_env_peer_query(0, PEER_FIN_RX_AT);
    wait_tcp_state(0, int'(GY_TCP_FIN_WAIT_2), 20000, at);
    if (at < 0) fail("FIN-WAIT-2 not shown after the venue's ACK");
    wait_tcp_state(0, int'(GY_TCP_CLOSED), longint'(FW2 + 2) * SES_MS, at);
    $display("MEASURE %s fin_wait_2_ms=%0d ack_to_closed_cycles=%0d", run_name, FW2, at - t_ack);
    if (at < 0 || !in_timer_window(at - t_ack, FW2))
      fail($sformatf("FIN-WAIT-2 lasted %0d cycles, SHADOW_CLOSE gives %0d ms", at - t_ack, FW2));

    // TIME-WAIT, restarted by the venue's FIN sent again
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    wait_peer_count(0, PEER_FIN_RCVD, 0, 20000, ok);
    wait_tcp_state(0, int'(GY_TCP_FIN_WAIT_2), 20000, at);
    if (at < 0) fail("FIN-WAIT-2 not shown before the venue's FIN");
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    wait_peer_count(0, PEER_FIN_ACK_AT, 0, 20000, ok);
    if (!ok) fail("the venue's FIN was not acknowledged");
    t_ack = gy_env_peer_query(0, PEER_FIN_ACK_AT);
    wait_tcp_state(0, int'(GY_TCP_TIME_WAIT), 20000, at);
    if (at < 0) fail("TIME-WAIT not shown after the venue's FIN");
    // The FIN comes again after 1.5 ms, before the earliest end of TIME-WAIT
    wait_until(t_ack + SES_MS * 3 / 2);
    t_resend = cycle;
    gy_env_peer(0, PEER_RESEND_FIN, 0, 0, 0);
    wait_tcp_state(0, int'(GY_TCP_CLOSED), longint'(TW + 2) * SES_MS, at);
    $display("MEASURE %s time_wait_ms=%0d first_ack_to_closed_cycles=%0d fin_again_to_closed_cycles=%0d",
             run_name, TW, at - t_ack, at - t_resend);
    if (at < 0 || !in_timer_window(at - t_resend, TW))
      fail($sformatf("TIME-WAIT ended %0d cycles after the FIN sent again, SHADOW_CLOSE gives %0d ms",
                     at - t_resend, TW));
    if (at >= 0 && at - t_ack <= longint'(TW) * SES_MS + 2 * timer_slack())
      fail("TIME-WAIT was not restarted by the FIN received in it");
    gy_env_peer(0, PEER_SET_HOLD_FIN, 0, 0, 0);
    wait_cycles(500);
    finish_test("same ports,ACKed segment,not captured,Keep-Alive,retransmission,Dup");
  endtask

  // ---- Reconnect after each kind of loss ------------------------------------------------

  task automatic reconnect_setup(input int first_ms, input int max_ms);
    /*verilator no_inline_task*/
    bit ok;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    // retry limit 1, minimum RTO 1 ms, FIN-WAIT-2 and TIME-WAIT 1 ms
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, (32'(max_ms) << 16) | 32'(first_ms), 32'h0001_0001);
    open_session(0, ok);
    if (!ok) finish_test("");
    venue_mix(0, 10);
    one_order(0, 64'd21001);
    quiesce(0);
  endtask

  task automatic after_reconnect(input longint unsigned clid);
    /*verilator no_inline_task*/
    venue_mix(0, 10);
    one_order(0, clid);
    quiesce(0);
    check_tcp_registers(0);
  endtask

  // F = 2 ms and M = 4 ms give waits of 2 and 4 ms while the venue refuses,
  // and 2 ms again after a connection that reached LIVE. A wait of T ms ends
  // between T - 1 and T ms after the close, so these windows do not overlap
  // and a wait that failed to double, or did not fall back to F, is caught.
  task automatic t_reconnect();
    /*verilator no_inline_task*/
    bit     ok;
    longint closes;
    max_cycles = 6_000_000;
    reconnect_setup(2, 4);

    // RST from the venue, then one refused SYN
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 1, 0, 0);
    venue_rst(0);
    expect_reconnect(0, "rst_refused", 0, 1'b0);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);
    expect_reconnect(0, "rst_refused_accepted");
    after_reconnect(64'd21002);

    // FIN from the venue while LIVE
    closes = gy_env_peer_query(0, PEER_CLOSES);
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    wait_peer_count(0, PEER_CLOSES, closes, 40000, ok);
    if (!ok) fail("the engine did not close after the venue's FIN");
    expect_reconnect(0, "venue_fin");
    after_reconnect(64'd21003);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test("same ports,ACKed segment,not captured,retransmission,out-of-order,Previous segment");
  endtask

  // Retry limit of 1 with a minimum RTO of 1 ms, then a silence timeout of
  // 1 ms followed by a TIME-WAIT of 1 ms
  task automatic t_reconnect_loss();
    /*verilator no_inline_task*/
    bit     ok;
    longint closes;
    max_cycles = 6_000_000;
    reconnect_setup(1, 2);

    // retry limit: the venue loses an order and every retransmission
    closes = gy_env_peer_query(0, PEER_CLOSES);
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    one_order(0, 64'd21004);
    wait_peer_count(0, PEER_CLOSES, closes, 6 * SES_MS, ok);
    if (!ok) fail("no RST at the retry limit");
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    expect_reconnect(0, "retry_limit");
    after_reconnect(64'd21005);

    // silence timeout: logout and FIN, TIME-WAIT, then the wait
    configure_timers(0, 16'hFFFF, 1, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    closes = gy_env_peer_query(0, PEER_CLOSES);
    wait_peer_count(0, PEER_CLOSES, closes, 3 * SES_MS, ok);
    if (!ok) fail("the engine did not close after the silence timeout");
    if (gy_env_peer_query(0, PEER_LOGOUTS_RX) == 0) fail("no logout at the silence timeout");
    expect_reconnect(0, "silence", 1);
    configure_timers(0, 16'hFFFF, 16'hFFFF, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    after_reconnect(64'd21006);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test("same ports,ACKed segment,not captured,retransmission,out-of-order,Previous segment");
  endtask

  // Live commit of the heartbeat, silence and keepalive intervals
  task automatic configure_timers(input int s, input int unsigned hb_ms,
                                  input int unsigned silence_ms, input int unsigned keepalive_ms);
    /*verilator no_inline_task*/
    logic [31:0] data;
    int          n = 0;
    csr_write(R_SHADOW_TIMERS, (32'(silence_ms[15:0]) << 16) | 32'(hb_ms[15:0]));
    csr_write(R_SHADOW_KA, keepalive_ms);
    csr_write(R_SHADOW_COMMIT, 32'(s) | 32'h8000_0000);
    do begin
      csr_read(R_SHADOW_COMMIT, data);
      if (++n > 2000) begin
        fail("shadow commit stays pending");
        break;
      end
    end while (data[31]);
  endtask

  // ---- Reconnect disabled and stopped ------------------------------------------------

  task automatic wait_reconnect_bit(input int s, input string kind);
    /*verilator no_inline_task*/
    logic [31:0] state;
    longint      t0 = cycle;
    csr_write(R_SESSION_SELECT, 32'(s));
    do begin
      csr_read(R_SESSION_STATE, state);
      if (cycle - t0 > SES_MS) begin
        fail($sformatf("%s: reconnect wait never shown, state %h", kind, state));
        return;
      end
    end while (!state[9]);
  endtask

  task automatic venue_rst(input int s);
    /*verilator no_inline_task*/
    gy_env_peer(s, PEER_SEND_RST, 0, 0, 0);
    gy_env_set_live(s, 0);
  endtask

  task automatic reopen(input int s);
    /*verilator no_inline_task*/
    bit ok;
    open_session(s, ok);
    if (!ok) finish_test("");
    quiesce(s);
  endtask

  task automatic t_reconnect_disabled();
    /*verilator no_inline_task*/
    localparam int F = 1;
    logic [31:0] word;
    bit          ok;
    longint      rsts, syns, t0;

    max_cycles = 6_000_000;
    word = 32'(F) | (32'd4 << 16);
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);

    // first wait of zero: a venue RST ends the session for good
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, 32'h0);
    reopen(0);
    venue_rst(0);
    if (gy_env_recon_loss(0) != 0) fail("model reconnects with a first wait of zero");
    expect_no_reconnect(0, "first_wait_zero", F);

    // armed, then closed by software
    commit_reconnect(0, 1'b1, word);
    reopen(0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    expect_no_reconnect(0, "close_command", F);
    if (gy_env_peer_query(0, PEER_LOGOUTS_RX) == 0) fail("no logout after the close command");

    // a LOGOUT from the venue disarms
    reopen(0);
    gy_env_peer(0, PEER_SEND_LOGOUT, 0, 0, 0);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    expect_no_reconnect(0, "venue_logout", F + 1);

    // F = 0 committed during a wait ends it
    reopen(0);
    venue_rst(0);
    void'(gy_env_recon_loss(0));
    wait_reconnect_bit(0, "zero_during_wait");
    commit_reconnect(0, 1'b1, 32'h0);
    expect_no_reconnect(0, "zero_during_wait", F);

    // close and reset during a wait; a reset sends no RST
    commit_reconnect(0, 1'b1, word);
    reopen(0);
    venue_rst(0);
    void'(gy_env_recon_loss(0));
    wait_reconnect_bit(0, "close_during_wait");
    session_cmd(0, 2);
    gy_env_recon_disarm(0);
    expect_no_reconnect(0, "close_during_wait", F);
    reopen(0);
    venue_rst(0);
    void'(gy_env_recon_loss(0));
    wait_reconnect_bit(0, "reset_during_wait");
    rsts = gy_env_peer_query(0, PEER_RST_RX);
    session_cmd(0, 3);
    gy_env_recon_disarm(0);
    expect_no_reconnect(0, "reset_during_wait", F);
    if (gy_env_peer_query(0, PEER_RST_RX) != rsts) fail("RST sent by a reset during the wait");

    // open during a wait: at once, from the moved ISS, and the next wait is F
    reopen(0);
    venue_rst(0);
    void'(gy_env_recon_loss(0));
    wait_reconnect_bit(0, "open_during_wait");
    syns = gy_env_peer_query(0, PEER_SYNS);
    t0 = cycle;
    session_cmd(0, 1);
    gy_env_recon_open(0);
    wait_peer_count(0, PEER_SYNS, syns, 5000, ok);
    if (!ok) fail("no SYN at once after an open during the wait");
    else $display("MEASURE %s open_during_wait_to_syn_cycles=%0d", run_name,
                  gy_env_peer_query(0, PEER_SYN_AT) - t0);
    if (32'(gy_env_peer_query(0, PEER_LAST_SYN_SEQ)) != 32'(gy_env_model_query(0, MODEL_RECON_ISS)))
      fail($sformatf("open during the wait: SYN from %h, model ISS %h",
                     32'(gy_env_peer_query(0, PEER_LAST_SYN_SEQ)),
                     32'(gy_env_model_query(0, MODEL_RECON_ISS))));
    await_live(0, 4 * SES_MS, ok);
    quiesce(0);
    venue_rst(0);
    expect_reconnect(0, "after_open_during_wait");
    quiesce(0);
    check_tcp_registers(0);
    finish_test("same ports,ACKed segment,not captured,retransmission,Previous segment");
  endtask

  // ---- Reconnect with orders and venue messages in flight ------------------------------

  // Arms with the heartbeat template are always refused. The cause shows
  // whether the session takes arms: SESSION until the lost-order sweep has
  // ended, TEMPLATE after.
  task automatic probe_arm(input int s, input longint unsigned clid, output int cause);
    /*verilator no_inline_task*/
    longint a;
    int     n = 0;
    arm_lock.get(1);
    arm_owned = 1'b1;
    ord_arm_valid <= 1'b1;
    ord_arm <= '{session: 6'(s), tpl: 4'd3, clid: clid, orig_clid: 64'd0};
    do begin
      @(posedge clk);
      if (++n > 10000) break;
    end while (!ord_arm_ready);
    a = cycle;
    arm_owned = 1'b0;
    arm_lock.put(1);
    cause = 0;
    while (cycle < a + 3) begin
      @(posedge clk);
      if (ord_refuse_valid && ord_refuse.session == 6'(s)) cause = int'(ord_refuse.cause);
    end
  endtask

  task automatic t_reconnect_inflight();
    /*verilator no_inline_task*/
    localparam int F = 1;
    bit     ok;
    int     cause, refused = 0, lost_pending = 0;
    longint closes, logins, unsent;

    max_cycles = 3_000_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, 32'(F) | (32'd4 << 16));
    reopen(0);

    // acknowledged orders stay live in the table
    one_order(0, 64'd22001);
    one_order(0, 64'd22002);
    quiesce(0);

    // received by the venue and not yet acknowledged
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    one_order(0, 64'd22003);
    quiesce(0);

    // venue messages held back, orders lost on the way
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 40);
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, 22001, 10, 90);
    venue_mix(0, 8);
    unsent = gy_env_peer_query(0, PEER_UNSENT);
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    one_order(0, 64'd22004);
    one_order(0, 64'd22005);
    wait_cycles(100);

    closes = gy_env_peer_query(0, PEER_CLOSES);
    logins = gy_env_peer_query(0, PEER_LOGINS);
    venue_rst(0);
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 40);

    // arms probed from the login on, until the session takes them
    fork
      expect_reconnect(0, "inflight");
      begin
        wait_peer_count(0, PEER_LOGINS, logins, 4 * SES_MS, ok);
        for (int k = 0; k < 400; k++) begin
          probe_arm(0, 64'd22900 + k, cause);
          if (cause == int'(GY_REFUSE_SESSION)) begin
            refused++;
          end else begin
            if (cause != int'(GY_REFUSE_TEMPLATE))
              fail($sformatf("probe arm after the login: cause %0d", cause));
            lost_pending = gy_env_model_query(0, MODEL_LOST_PENDING);
            break;
          end
          wait_cycles(4);
        end
      end
    join
    $display("MEASURE %s probes_refused_session=%0d venue_unsent_at_loss=%0d", run_name, refused,
             unsent);
    if (refused == 0) fail("no arm was refused between the login and the end of the sweep");
    if (lost_pending != 0)
      fail($sformatf("arms taken with %0d order events of the sweep still due", lost_pending));

    // numbering resumes from the venue's figure, the survivors still answer
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 1, 0, 0);
    one_order(0, 64'd22006);
    gy_env_peer(0, PEER_SEND_ACK, 22003, 103, 0);
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, 22002, 2, 100);
    one_order(0, 64'd22004);
    quiesce(0);
    check_tcp_registers(0);
    void'(gy_env_replay_check(0));
    $display("MEASURE %s order_events=%0d", run_name, evt_count);
    finish_test("same ports,ACKed segment,not captured,retransmission,Previous segment,out-of-order");
  endtask

  // ---- Replay across segment boundaries ------------------------------------------------

  // Session 1 on port 1 loses its connection three times with part of the
  // venue's stream delivered, cut inside a message. Session 0 on port 0
  // carries traffic alongside.
  task automatic t_reconnect_replay();
    /*verilator no_inline_task*/
    localparam int F = 1;
    bit     ok;
    longint sent, target, base;
    int     len;
    if (PORTS < 2) begin
      fail("reconnect_replay needs the large build");
      return;
    end
    max_cycles = 4_000_000;
    reset_and_wait();
    set_tick_step(16);
    note_session(0, 0, 1'b0);
    note_session(1, 1, 1'b0);
    gy_env_peer(1, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    setup_session(0);
    configure_session(1, 1, 1'b0, 32'h2000_0000, 32'h7100_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, 32'(F) | (32'd4 << 16));
    reopen(1);
    quiesce(0);

    for (int round = 0; round < 3; round++) begin
      gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 37);
      venue_mix(1, 20);
      venue_mix(0, 10);
      one_order(1, 64'd23000 + round * 10);
      one_order(0, 64'd23500 + round * 10);
      quiesce(1);

      // the next messages leave in short manual segments, up to about half
      gy_env_peer(1, PEER_SET_SEGMENTATION, 0, 1, 37);
      venue_mix(1, 16);
      gy_env_peer(1, PEER_SEND_BULLETIN, round, 0, 0);
      venue_mix(1, 8);
      target = gy_env_peer_query(1, PEER_UNSENT) / 2 + round * 7;
      base = gy_env_model_query(1, MODEL_COMMITTED);
      sent = 0;
      for (int k = 0; sent < target && k < 400; k++) begin
        len = gy_env_peer_segment(1, 5 + (k * 7 + round) % 31, 0);
        sent += len;
        wait_cycles(40);
      end
      for (int n = 0; n < 2000 && gy_env_model_query(1, MODEL_COMMITTED) - base < sent; n++)
        wait_cycles(10);
      $display("MEASURE %s round%0d delivered_before_loss=%0d held_back=%0d in_vseq=%0d", run_name,
               round, sent, gy_env_peer_query(1, PEER_UNSENT), gy_env_model_query(1, MODEL_IN_VSEQ));
      venue_rst(1);
      gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 37);
      expect_reconnect(1, $sformatf("replay_%0d", round));
      quiesce(1);
      one_order(1, 64'd23001 + round * 10);
      quiesce(1);
      check_tcp_registers(1);
    end
    quiesce(0);
    check_tcp_registers(0);
    $display("MEASURE %s replay_checked_messages session0=%0d session1=%0d", run_name,
             gy_env_replay_check(0), gy_env_replay_check(1));
    finish_test("same ports,ACKed segment,not captured,retransmission,Previous segment,out-of-order");
  endtask

  // ---- Retransmissions cut at the frame cap ----------------------------------------------

  // The venue drops six orders on each session, so the RTO resends from
  // SND.UNA with 246 bytes outstanding and cwnd at one SMSS of 230 bytes.
  // The venue hears again before the first expiry, so one RTO of 1 ms is
  // enough and the test stays short.
  task automatic t_rtx_cut();
    /*verilator no_inline_task*/
    int want[2] = '{198, 194};
    max_cycles = 2_000_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b1);
    setup_session(0);
    setup_session(1, 0, 1'b1, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    for (int s = 0; s < 2; s++) gy_env_peer(s, PEER_SET_DEAF, 1, 0, 0);
    for (int i = 0; i < 6; i++)
      for (int s = 0; s < 2; s++) one_order(s, 64'd24000 + s * 100 + i);
    wait_cycles(200);
    for (int s = 0; s < 2; s++) gy_env_peer(s, PEER_SET_DEAF, 0, 0, 0);

    // the RTO resends what the venue lost
    for (int s = 0; s < 2; s++) begin
      longint t0 = cycle;
      while (32'(gy_env_peer_query(s, PEER_RCV_NXT)) != 32'(gy_env_model_query(s, MODEL_SND_NXT))
             && cycle - t0 < 3 * SES_MS)
        wait_cycles(100);
    end
    quiesce(0, 1_000_000);
    quiesce(1, 1_000_000);
    for (int s = 0; s < 2; s++) begin
      $display("MEASURE %s session%0d tagged=%0d retransmissions=%0d first_payload=%0d largest_payload=%0d cap=%0d",
               run_name, s, s, gy_env_peer_query(s, PEER_RTX_SEGS),
               gy_env_peer_query(s, PEER_RTX_LEN_FIRST), gy_env_peer_query(s, PEER_RTX_LEN_MAX),
               want[s]);
      if (gy_env_peer_query(s, PEER_RTX_LEN_MAX) > want[s])
        fail($sformatf("session %0d: retransmission of %0d payload bytes, cap %0d", s,
                       gy_env_peer_query(s, PEER_RTX_LEN_MAX), want[s]));
      if (gy_env_peer_query(s, PEER_RTX_LEN_FIRST) != want[s])
        fail($sformatf("session %0d: first retransmission of %0d bytes with 246 outstanding, cap %0d",
                       s, gy_env_peer_query(s, PEER_RTX_LEN_FIRST), want[s]));
      check_tcp_registers(s);
    end
    finish_test("retransmission,ACKed segment,not captured,Previous segment,out-of-order,Dup");
  endtask

  // ---- Arm check at the send limit ---------------------------------------------------

  // The venue offers no window scale, so SND.WND is exact in bytes, and it
  // holds its ACKs back until each burst is over. cwnd is at least 4 SMSS
  // (920 bytes), so below that the window alone sets the limit and the
  // model's refusal is exact. Each next arm follows the previous status by
  // 1 to 12 cycles, inside the lag of the session's own commit.
  task automatic t_arm_send_limit();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    bit       ok;
    int       windows[6] = '{205, 204, 246, 245, 123, 164};
    int       sent, refused, gap_k = 0;
    longint   clid = 64'd25000;

    max_cycles = 8_000_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000);
    gy_env_peer(0, PEER_SET_WSCALE, 0, 0, 0);
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);
    gy_env_set_cwnd_floor(0, 920);
    foreach (windows[w]) begin
      gy_env_peer(0, PEER_SET_WINDOW, windows[w], 0, 0);
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      quiesce(0);
      gy_env_peer(0, PEER_SET_DELAY, 4000, 0, 0);
      sent = 0;
      refused = 0;
      for (int i = 0; i < 8 && refused == 0; i++) begin
        r = new_order(0, clid++);
        r.late_mode = LATE_FROM_ARM;
        r.late_off = 1;
        r.go_mode = GO_FROM_ARM;
        r.go_off = 2;
        r.check_frame = 1'b0;
        r.expect_idle = 1'b0;
        r.expect_status = int'(GY_OSTAT_SENT);
        do_order(r, res);
        if (res.cause == int'(GY_REFUSE_SEND_LIMIT)) refused++;
        else if (res.cause == 0) sent++;
        else fail($sformatf("window %0d: arm %0d refused with cause %0d", windows[w], i, res.cause));
        wait_cycles(1 + gap_k % 12);
        gap_k++;
      end
      $display("MEASURE %s window=%0d orders_sent=%0d then_refused=%0d bytes=%0d", run_name,
               windows[w], sent, refused, sent * msg_len(0));
      if (sent != windows[w] / msg_len(0) || refused != 1)
        fail($sformatf("window %0d: %0d orders of %0d bytes sent before the refusal, %0d fit",
                       windows[w], sent, msg_len(0), windows[w] / msg_len(0)));
      gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
      quiesce(0);
    end
    gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    quiesce(0);
    check_tcp_registers(0);
    print_arm_to_wire();
    finish_test("Zero Window,Zero window,ZeroWindow,window full,completely full,Window full");
  endtask

  // ---- Session events at their worst rate ------------------------------------------------

  // Every session sends a heartbeat each millisecond, so one tick of the
  // millisecond time base expires the heartbeat timers of all sessions in
  // the same cycle. The venue floods both ports with one-heartbeat segments
  // at the 5-byte gap from shortly before that tick until every session has
  // sent its heartbeat, while sessions 0 and 1 send new orders and cancels
  // back to back. The bound checker's queue assertions stay armed for the
  // whole run.
  localparam int EVENT_LEAD   = 8_000;
  localparam int EVENT_TAIL   = 3_000;
  localparam int EVENT_POLL   = 100;
  localparam int EVENT_REPORT = 4_000;
  localparam int EVENT_QUEUE  = 40;
  localparam int EVENT_RATE   = 95;
  localparam int EVENT_RAMP   = 2_000;

  // The venue's ACKs wait behind its own flood, so the orders soon reach
  // the send limit. A SEND_LIMIT refusal is retried after 64 cycles.
  task automatic order_cancel_loop(input int s, input longint unsigned base, ref bit done,
                                   output int pairs, output int limited);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    pairs = 0;
    limited = 0;
    for (int k = 0; !done && k < 9000; k++) begin
      for (int step = 0; step < 2; step++) begin
        if (step == 0) begin
          r = new_order(s, base + k);
          r.late_mode = LATE_FROM_ARM;
          r.late_off = 1;
        end else begin
          r = new_order(s, base + 10000 + k, 1);
          r.orig = base + k;
        end
        r.expect_idle = 1'b0;
        r.check_frame = 1'b0;
        r.go_mode = GO_FROM_ARM;
        r.go_off = 2;

        do begin
          do_order(r, res);
          if (res.cause == int'(GY_REFUSE_SEND_LIMIT)) begin
            limited++;
            wait_cycles(64);
          end
        end while (res.cause == int'(GY_REFUSE_SEND_LIMIT) && !done);

        if (res.cause == int'(GY_REFUSE_SEND_LIMIT)) return;
        if (res.cause != 0 || res.status != 0) begin
          fail($sformatf("session %0d %s %0d: cause %0d status %0d", s,
                         step == 0 ? "order" : "cancel", k, res.cause, res.status));
          return;
        end
      end
      pairs++;
    end
  endtask

  function automatic longint heartbeats_seen();
    longint total = 0;
    for (int s = 0; s < SESSIONS; s++) total += gy_env_peer_query(s, PEER_HEARTBEATS_RX);
    return total;
  endfunction

  task automatic t_event_worst();
    /*verilator no_inline_task*/
    longint tick, flood_start, flood_end, wave_first = -1, wave_last = -1;
    longint frames_start[2], frames_wave[2], frames_end[2], tx_start[2], tx_end[2];
    longint heartbeats_before[SESSIONS];
    bit     beat[SESSIONS];
    int     beaten = 0, drops = 0, pairs[2], limited[2];
    bit     ok, done = 1'b0;

    if (PORTS < 2) begin
      fail("event_worst needs the large build");
      return;
    end
    max_cycles = 3 * SES_MS;
    reset_and_wait();

    // Configure and open
    for (int s = 0; s < SESSIONS; s++) begin
      note_session(s, s % 2, 1'b0);
      configure_session(s, s % 2, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                        32'h7000_0000 + 32'(s) * 32'h0010_0000, 0, 0, 1);
      open_session(s, ok);
      if (!ok) finish_test("");
    end
    for (int s = 0; s < SESSIONS; s++) quiesce(s);

    // Wait for the tick
    // The millisecond time base starts counting at reset release. A
    // heartbeat seen before the flood moves the estimate to one
    // millisecond after it.
    tick = reset_release_cycle + SES_MS;
    if (heartbeats_seen() != 0) tick = cycle + SES_MS - timer_slack();
    while (cycle < tick - EVENT_LEAD) begin
      longint step = tick - EVENT_LEAD - cycle;
      wait_cycles(int'(step < 20_000 ? step : 20_000));
      $display("PROGRESS %s cycle=%0d idle, flood starts near cycle %0d", run_name, cycle,
               tick - EVENT_LEAD);
      if (heartbeats_seen() != 0 && tick == reset_release_cycle + SES_MS) begin
        tick = cycle + SES_MS - timer_slack();
        $display("PROGRESS %s heartbeats before the flood, tick taken near cycle %0d", run_name,
                 tick);
      end
    end

    // Flood at line rate across the tick
    for (int p = 0; p < 2; p++) begin
      gy_env_peer(p, PEER_SET_RX_GAP, 5, 5, 500);
      frames_start[p] = gy_env_model_query(0, MODEL_RX_GOOD_SENT_0 + p);
      tx_start[p] = gy_env_model_query(0, MODEL_TX_GOOD_0 + p);
    end
    for (int s = 0; s < SESSIONS; s++) begin
      gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 3, 3);
      heartbeats_before[s] = gy_env_peer_query(s, PEER_HEARTBEATS_RX);
      beat[s] = 1'b0;
      gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
      gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
    end
    flood_start = cycle;
    watch_clear();
    watch_on[WATCH_TX] = 1'b1;

    fork
      order_cancel_loop(0, 64'd26000, done, pairs[0], limited[0]);
      order_cancel_loop(1, 64'd46000, done, pairs[1], limited[1]);
      begin
        longint backlog[2];
        while (1) begin
          wait_cycles(EVENT_POLL);

          // Heartbeats of the tick
          for (int s = 0; s < SESSIONS; s++) begin
            if (beat[s] || gy_env_peer_query(s, PEER_HEARTBEATS_RX) == heartbeats_before[s])
              continue;
            beat[s] = 1'b1;
            beaten++;
            if (wave_first < 0) begin
              wave_first = cycle;
              for (int p = 0; p < 2; p++)
                frames_wave[p] = gy_env_model_query(0, MODEL_RX_GOOD_SENT_0 + p);
            end
            if (beaten == SESSIONS) wave_last = cycle;
          end
          if (wave_last >= 0 && cycle >= wave_last + EVENT_TAIL) break;
          if (cycle - flood_start > EVENT_LEAD + SES_MS + 4 * timer_slack()) begin
            fail($sformatf("%0d of %0d sessions sent a heartbeat in the flood", beaten,
                           SESSIONS));
            break;
          end

          // Keep both port queues short but never empty
          // A long queue would hold back the venue's ACKs and stop the orders.
          for (int p = 0; p < 2; p++) backlog[p] = gy_env_peer_query(p, PEER_QUEUED);
          for (int s = 0; s < SESSIONS; s++)
            backlog[s % 2] += gy_env_peer_query(s, PEER_UNSENT) / 3;
          for (int p = 0; p < 2; p++) begin
            if (backlog[p] >= EVENT_QUEUE) continue;
            for (int s = p; s < SESSIONS; s += 2) gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
          end

          if ((cycle - flood_start) % EVENT_REPORT < EVENT_POLL)
            $display("%s", $sformatf("PROGRESS %s cycle=%0d backlog_frames=%0d/%0d rx_frames=%0d/%0d order_cancel_pairs=%0d/%0d heartbeats=%0d/%0d",
                     run_name, cycle, backlog[0], backlog[1],
                     gy_env_model_query(0, MODEL_RX_GOOD_SENT_0) - frames_start[0],
                     gy_env_model_query(0, MODEL_RX_GOOD_SENT_1) - frames_start[1], pairs[0],
                     pairs[1], beaten, SESSIONS));
        end
        flood_end = cycle;
        watch_on[WATCH_TX] = 1'b0;
        for (int p = 0; p < 2; p++) begin
          frames_end[p] = gy_env_model_query(0, MODEL_RX_GOOD_SENT_0 + p);
          tx_end[p] = gy_env_model_query(0, MODEL_TX_GOOD_0 + p);
        end
        done = 1'b1;
      end
    join

    // Drain and report
    for (int s = 0; s < SESSIONS; s++) quiesce(s, 400_000);
    if (wave_last < 0) finish_test("");
    for (int p = 0; p < 2; p++) begin
      longint rate = (frames_end[p] - frames_start[p]) * 1000 / (flood_end - flood_start);
      longint wave_rate = (frames_end[p] - frames_wave[p]) * 1000 / (flood_end - wave_first);
      $display("%s", $sformatf("MEASURE %s port%0d rx_frames=%0d tx_frames=%0d order_cancel_pairs=%0d send_limit_refusals=%0d rx_frames_per_kilocycle=%0d rx_frames_per_kilocycle_from_first_heartbeat=%0d",
               run_name, p, frames_end[p] - frames_start[p], tx_end[p] - tx_start[p], pairs[p],
               limited[p], rate, wave_rate));
      if (rate < EVENT_RATE || wave_rate < EVENT_RATE)
        fail($sformatf("port %0d received %0d and %0d frames per 1,000 cycles, below line rate",
                       p, rate, wave_rate));
      if (pairs[p] == 0) fail($sformatf("no order and cancel sent on port %0d", p));
    end
    $display("%s", $sformatf("MEASURE %s flood_cycles=%0d first_heartbeat_after_flood_start=%0d heartbeat_wave_cycles=%0d line_rate_after_last_heartbeat=%0d", run_name,
             flood_end - flood_start, wave_first - flood_start, wave_last - wave_first,
             flood_end - wave_last));
    if (wave_first - flood_start < EVENT_RAMP)
      fail($sformatf("the first heartbeat came %0d cycles into the flood, before line rate",
                     wave_first - flood_start));

    // Timer latency of the wave
    // The millisecond ticks fall every SES_MS cycles from the reset release.
    // Sessions 0 and 1 restart their heartbeat timers with every order, so
    // only the other sessions have the wave's tick as their deadline.
    begin
      longint wave_tick, latency, worst = -1;
      int     worst_session = -1, measured = 0;
      wave_tick = -1;
      for (int s = 2; s < SESSIONS; s++) begin
        longint start, own_tick;
        if (beat_starts[s].size() == 0) begin
          fail($sformatf("session %0d: no heartbeat start seen in the flood", s));
          continue;
        end
        start = beat_starts[s][0];
        own_tick = reset_release_cycle + (start - reset_release_cycle) / SES_MS * SES_MS;
        if (wave_tick < 0) wave_tick = own_tick;
        if (own_tick != wave_tick)
          fail($sformatf("session %0d: heartbeat after the tick of cycle %0d, the wave's is %0d",
                         s, own_tick, wave_tick));
        latency = start - own_tick;
        measured++;
        if (latency > worst) begin
          worst = latency;
          worst_session = s;
        end
      end
      $display("MEASURE %s timer_latency sessions=%0d tick_cycle=%0d worst_deadline_to_heartbeat_start=%0d session=%0d bound=%0d",
               run_name, measured, wave_tick, worst, worst_session, timer_latency_bound(0));
      if (worst > timer_latency_bound(0))
        fail($sformatf("session %0d: heartbeat started %0d cycles after its deadline, bound %0d",
                       worst_session, worst, timer_latency_bound(0)));
    end

    for (int s = 0; s < SESSIONS; s++) begin
      logic [31:0] d;
      csr_write(R_SESSION_SELECT, 32'(s));
      csr_read(R_CNT_DROP, d);
      drops += int'(d);
      if (gy_env_peer_query(s, PEER_RETRANSMITS) != 0)
        fail($sformatf("session %0d: the venue retransmitted %0d times", s,
                       gy_env_peer_query(s, PEER_RETRANSMITS)));
    end
    $display("MEASURE %s sessions=%0d segments_dropped=%0d", run_name, SESSIONS, drops);
    if (drops != 0) fail($sformatf("%0d received segments dropped", drops));
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 16, 500);
    finish_test("");
  endtask

  // ---- Order table at its worst mix ----------------------------------------------------

  // Back-to-back replace orders on one session of each port, while the
  // venue sends 1,460-byte segments of 12-byte REJECTs for unknown IDs at
  // the minimum gap on both ports. No segment may be refused for record
  // room, and every record must give its order event.
  // The venue's ACKs queue behind its own flood, so the chain soon reaches
  // the send limit. A SEND_LIMIT refusal is retried every 64 cycles, which
  // keeps refused replace lookups well away from the table's record cycles.
  task automatic replace_chain(input int s, input longint unsigned base, input int count,
                               output int sent, output int limited);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    sent = 0;
    limited = 0;
    r = new_order(s, base);
    r.expect_idle = 1'b0;
    do_order(r, res);
    for (int k = 1; k <= count; k++) begin
      int tries = 0;
      r = new_order(s, base + k, 2);
      r.orig = base + k - 1;
      r.expect_idle = 1'b0;
      r.check_frame = 1'b0;
      r.late_mode = LATE_FROM_ARM;
      r.late_off = 1;
      r.go_mode = GO_FROM_ARM;
      r.go_off = 2;
      do begin
        do_order(r, res);
        if (res.cause == int'(GY_REFUSE_SEND_LIMIT)) begin
          limited++;
          wait_cycles(64);
        end
      end while (res.cause == int'(GY_REFUSE_SEND_LIMIT) && ++tries < 5000);
      if (res.cause != 0 || res.status != 0) begin
        fail($sformatf("session %0d replace %0d: cause %0d status %0d", s, k, res.cause,
                       res.status));
        return;
      end
      sent++;
    end
  endtask

  task automatic t_ordtab_mix();
    /*verilator no_inline_task*/
    // About ten full segments per port, so the record FIFOs fill well
    // before the flood ends.
    localparam int REJECTS  = 1220;
    localparam int REPLACES = 40;
    longint t0, t1, events0;
    int     sent[2], limited[2], drops = 0;
    if (PORTS < 2) begin
      fail("ordtab_mix needs the large build");
      return;
    end
    max_cycles = 140_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 1, 1'b0);
    setup_session(0);
    setup_session(1, 1, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    // The venue's RTO stays above the engine's 40 us delayed ACK, so the
    // short ACK records that answer the replaces are never sent again. A
    // resend of bytes already taken counts in CNT_DROP as an old segment.
    gy_env_peer(0, PEER_SET_RTO, 20000, 0, 0);
    events0 = evt_count;

    // flood and replace chains
    t0 = cycle;
    for (int s = 0; s < 2; s++) begin
      gy_env_peer(s, PEER_SET_RX_GAP, 5, 5, 500);
      gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1460, 1460);
      for (int i = 0; i < REJECTS; i++)
        gy_env_peer(s, PEER_SEND_REJECT, 64'h5000_0000 + s * REJECTS + i, 1, 0);
    end
    fork
      replace_chain(0, 64'd27000, REPLACES, sent[0], limited[0]);
      replace_chain(1, 64'd28000, REPLACES, sent[1], limited[1]);
    join
    t1 = cycle;
    quiesce(0, 60_000);
    quiesce(1, 60_000);

    // refusals and event count
    for (int s = 0; s < 2; s++) begin
      logic [31:0] d;
      csr_write(R_SESSION_SELECT, 32'(s));
      csr_read(R_CNT_DROP, d);
      drops += int'(d);
    end
    $display("MEASURE %s send_limit_refusals=%0d,%0d", run_name, limited[0], limited[1]);
    $display("MEASURE %s replaces=%0d,%0d replace_cycles=%0d records=%0d events=%0d cycles=%0d events_per_kilocycle=%0d refused_segments=%0d venue_retransmits=%0d,%0d",
             run_name, sent[0], sent[1], t1 - t0, 2 * REJECTS, evt_count - events0, cycle - t0,
             (evt_count - events0) * 1000 / (cycle - t0), drops,
             gy_env_peer_query(0, PEER_RETRANSMITS), gy_env_peer_query(1, PEER_RETRANSMITS));
    $display("MEASURE %s events_both_banks_cycles=%0d events_out_of_venue_order=%0d", run_name,
             evt_both_banks, gy_env_model_query(0, MODEL_EVT_REORDERED));
    if (drops != 0)
      fail($sformatf("%0d segments dropped under the mix of two ports", drops));
    for (int s = 0; s < 2; s++)
      if (gy_env_peer_query(s, PEER_RETRANSMITS) != 0)
        fail($sformatf("session %0d: the venue retransmitted %0d times", s,
                       gy_env_peer_query(s, PEER_RETRANSMITS)));
    if (evt_count - events0 < 2 * REJECTS + 2 * REPLACES)
      fail($sformatf("%0d order events for %0d REJECT records and %0d replaces", evt_count - events0,
                     2 * REJECTS, 2 * REPLACES));
    for (int s = 0; s < 2; s++) gy_env_peer(s, PEER_SET_RX_GAP, 5, 16, 500);
    check_tcp_registers(0);
    check_tcp_registers(1);
    finish_test("retransmission,ACKed segment,not captured,Previous segment,out-of-order,Dup");
  endtask

  // ---- Session frames on the lanes ------------------------------------------------------

  // Frames are matched to a session by the engine's TCP port (40000 plus the
  // session) and typed by the first message of their payload.
  localparam int WATCH_RX = 0;
  localparam int WATCH_TX = 1;
  localparam int ENGINE_PORT_BASE = 40000;

  bit           watch_on      [2];

  initial begin
    watch_on[WATCH_RX] = 1'b0;
    watch_on[WATCH_TX] = 1'b0;
  end
  bit           watch_in_frame[2][PORTS];
  int           watch_skip    [2][PORTS];
  longint       watch_start   [2][PORTS];
  byte unsigned watch_bytes   [2][PORTS][$];
  longint       watch_cycles  [2][PORTS][$];

  longint       accept_end    [64];
  bit           accept_late   [64];
  longint       beat_starts   [64][$];

  function automatic int watch_word(input int dir, input int p, input int at);
    return (int'(watch_bytes[dir][p][at]) << 8) | int'(watch_bytes[dir][p][at+1]);
  endfunction

  // Returns the session, or -1, with the payload's first message type and
  // the index of its last payload byte
  function automatic int watch_parse(input int dir, input int p, output int msg_type,
                                     output int pay_last);
    int eth = 14, ip, tcp, total, pay, len, port;
    msg_type = -1;
    pay_last = -1;
    if (watch_bytes[dir][p].size() < 60) return -1;
    if (watch_word(dir, p, 12) == 'h8100) eth = 18;
    if (watch_word(dir, p, eth - 2) != 'h0800) return -1;
    ip = eth;
    if (watch_bytes[dir][p][ip+9] != 8'd6) return -1;
    total = watch_word(dir, p, ip + 2);
    tcp = ip + 4 * int'(watch_bytes[dir][p][ip] & 8'h0F);
    pay = tcp + 4 * int'(watch_bytes[dir][p][tcp+12] >> 4);
    len = ip + total - pay;
    if (len < 3 || pay + len > watch_bytes[dir][p].size()) return -1;
    port = watch_word(dir, p, dir == WATCH_RX ? tcp + 2 : tcp) - ENGINE_PORT_BASE;
    msg_type = int'(watch_bytes[dir][p][pay+2]);
    pay_last = pay + len - 1;
    return (port >= 0 && port < int'(SESSIONS)) ? port : -1;
  endfunction

  task automatic watch_frame_end(input int dir, input int p);
    /*verilator no_inline_task*/
    int s, msg_type, pay_last;
    s = watch_parse(dir, p, msg_type, pay_last);
    if (s < 0) return;
    if (dir == WATCH_RX && msg_type == 'h41 && accept_end[s] < 0) begin
      accept_end[s] = cycle;
      accept_late[s] = watch_cycles[dir][p][pay_last] == cycle;
    end
    if (dir == WATCH_TX && msg_type == 'h48) beat_starts[s].push_back(watch_start[dir][p]);
  endtask

  always @(posedge clk) begin : lane_watch
    logic [7:0] data;
    logic       ctrl;
    if (rst_n && !finished) begin
      for (int dir = 0; dir < 2; dir++) begin
        if (!watch_on[dir]) continue;
        for (int p = 0; p < PORTS; p++) begin
          for (int lane = 0; lane < 8; lane++) begin
            data = dir == WATCH_RX ? xgmii_rx_data[p][8*lane+:8] : xgmii_tx_data[p][8*lane+:8];
            ctrl = dir == WATCH_RX ? xgmii_rx_ctrl[p][lane] : xgmii_tx_ctrl[p][lane];
            if (ctrl && data == GY_XGMII_START) begin
              watch_in_frame[dir][p] = 1'b1;
              watch_skip[dir][p] = 7;
              watch_start[dir][p] = cycle;
              watch_bytes[dir][p].delete();
              watch_cycles[dir][p].delete();
            end else if (watch_in_frame[dir][p]) begin
              if (ctrl) begin
                if (data == GY_XGMII_TERM) watch_frame_end(dir, p);
                watch_in_frame[dir][p] = 1'b0;
              end else if (watch_skip[dir][p] > 0) begin
                watch_skip[dir][p]--;
              end else begin
                watch_bytes[dir][p].push_back(data);
                watch_cycles[dir][p].push_back(cycle);
              end
            end
          end
        end
      end
    end
  end

  task automatic watch_clear();
    /*verilator no_inline_task*/
    for (int s = 0; s < 64; s++) begin
      accept_end[s] = -1;
      accept_late[s] = 1'b0;
      beat_starts[s].delete();
    end
  endtask

  // ---- Lost-order sweep time -------------------------------------------------------------

  localparam int SWEEP_SETS_SMALL = 128;
  localparam int SWEEP_SETS_LARGE = 512;
  localparam int SWEEP_END_SMALL  = 411;
  localparam int SWEEP_END_LARGE  = 1565;

  function automatic int sweep_sets();
    return SMALL ? SWEEP_SETS_SMALL : SWEEP_SETS_LARGE;
  endfunction

  // Cycles from the LOGIN_ACCEPT's terminate to the first arm that passes
  // the SESSION check, with k sweeps ahead in the bank
  function automatic longint sweep_bound(input int s, input int ahead);
    return longint'(SMALL ? SWEEP_END_SMALL : SWEEP_END_LARGE)
         + longint'(ahead) * longint'(3 * sweep_sets() + 1) + longint'(accept_late[s]);
  endfunction

  // One heartbeat-template arm per cycle, refused SESSION until the sweep
  // has ended and TEMPLATE after. Even cycles probe the lowest waiting
  // session and odd cycles the waiting sessions in turn. A SESSION refusal
  // at or after a session's bound fails.
  task automatic probe_sweeps(input bit waiting_in[64], input int ahead[64], input longint limit,
                              output longint taken_at[64]);
    /*verilator no_inline_task*/
    bit     waiting[64];
    int     probed[longint];
    int     left = 0, turn = 0, next;
    longint t0 = cycle;

    for (int s = 0; s < 64; s++) begin
      waiting[s] = waiting_in[s];
      taken_at[s] = -1;
      if (waiting[s]) left++;
    end
    arm_lock.get(1);
    arm_owned = 1'b1;
    while (left > 0 && cycle - t0 < limit) begin
      // next probe, among sessions whose login accept has arrived
      next = -1;
      if (cycle % 2 == 0) begin
        for (int s = 0; s < 64 && next < 0; s++)
          if (waiting[s] && accept_end[s] >= 0) next = s;
      end else begin
        for (int k = 1; k <= 64 && next < 0; k++)
          if (waiting[(turn + k) % 64] && accept_end[(turn + k) % 64] >= 0) next = (turn + k) % 64;
        if (next >= 0) turn = next;
      end
      ord_arm_valid <= next >= 0;
      ord_arm <= '{session: 6'(next < 0 ? 0 : next), tpl: 4'd3, clid: 64'd29000 + 64'(cycle),
                   orig_clid: 64'd0};
      @(posedge clk);
      if (ord_arm_valid && ord_arm_ready) probed[cycle] = int'(ord_arm.session);

      // refusal of the arm of cycle - 3
      if (probed.exists(cycle - 3)) begin
        int s = probed[cycle - 3];
        longint a = cycle - 3;
        probed.delete(a);
        if (!ord_refuse_valid || ord_refuse.session != 6'(s)) begin
          fail($sformatf("session %0d: heartbeat-template arm of cycle %0d not refused", s, a));
        end else if (ord_refuse.cause == 4'(GY_REFUSE_SESSION)) begin
          if (waiting[s] && a >= accept_end[s] + sweep_bound(s, ahead[s])) begin
            fail($sformatf("session %0d: arm refused SESSION %0d cycles after the LOGIN_ACCEPT, bound %0d (%0d sweeps ahead)",
                           s, a - accept_end[s], sweep_bound(s, ahead[s]), ahead[s]));
            waiting[s] = 1'b0;
            left--;
          end
        end else if (waiting[s]) begin
          if (ord_refuse.cause != 4'(GY_REFUSE_TEMPLATE))
            fail($sformatf("session %0d: heartbeat-template arm refused %0d", s, ord_refuse.cause));
          if (a - accept_end[s] < 3 * sweep_sets())
            fail($sformatf("session %0d: arm taken %0d cycles after the LOGIN_ACCEPT, before %0d set reads",
                           s, a - accept_end[s], sweep_sets()));
          taken_at[s] = a;
          waiting[s] = 1'b0;
          left--;
        end
      end
    end
    arm_owned = 1'b0;
    arm_lock.put(1);
    wait_cycles(4);
    for (int s = 0; s < 64; s++)
      if (waiting[s]) fail($sformatf("session %0d: no arm passed the SESSION check", s));
  endtask

  task automatic t_sweep_time();
    /*verilator no_inline_task*/
    bit     waiting[64];
    int     ahead[64];
    longint taken_at[64];
    longint measured, worst = 0, spacing_min = -1, prev = -1;
    longint order[$];
    int     worst_session = 0;

    max_cycles = 400_000;
    reset_and_wait();
    watch_clear();
    watch_on[WATCH_RX] = 1'b1;
    for (int s = 0; s < int'(SESSIONS); s++) begin
      note_session(s, s % int'(PORTS), 1'b0);
      configure_session(s, s % int'(PORTS), 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                        32'h7000_0000 + 32'(s) * 32'h0010_0000);
    end

    // One sweep at a time
    for (int s = 0; s < 64; s++) begin
      waiting[s] = s == 0;
      ahead[s] = 0;
    end
    session_cmd(0, 1);
    gy_env_recon_open(0);
    probe_sweeps(waiting, ahead, 20_000, taken_at);
    if (taken_at[0] < 0) finish_test("");
    measured = taken_at[0] - accept_end[0];
    $display("MEASURE %s sweep_alone session=0 accept_to_arm_cycles=%0d bound=%0d late_beat=%0d",
             run_name, measured, sweep_bound(0, 0), accept_late[0]);
    gy_env_set_live(0, 1);
    gy_env_recon_live(0);

    // Every other session queued, opened from the highest number down, so
    // that the lowest-first rule puts the last opened next after the first
    for (int s = 0; s < 64; s++) begin
      waiting[s] = s > 0 && s < int'(SESSIONS);
      ahead[s] = s;
    end
    for (int s = int'(SESSIONS) - 1; s > 0; s--) begin
      session_cmd(s, 1);
      gy_env_recon_open(s);
    end
    probe_sweeps(waiting, ahead, longint'(SESSIONS + 2) * longint'(3 * sweep_sets() + 1) + 20_000,
                 taken_at);
    for (int s = 1; s < int'(SESSIONS); s++) begin
      if (taken_at[s] < 0) continue;
      measured = taken_at[s] - accept_end[s];
      $display("MEASURE %s sweep_queued session=%0d accept_cycle=%0d accept_to_arm_cycles=%0d bound=%0d",
               run_name, s, accept_end[s], measured, sweep_bound(s, ahead[s]));
      if (measured > worst) begin
        worst = measured;
        worst_session = s;
      end
      gy_env_set_live(s, 1);
      gy_env_recon_live(s);
    end

    // Spacing of the queued sweeps, in the order they ended
    for (int s = 1; s < int'(SESSIONS); s++)
      if (taken_at[s] >= 0) order.push_back(taken_at[s]);
    order.sort();
    foreach (order[i]) begin
      if (prev >= 0 && (spacing_min < 0 || order[i] - prev < spacing_min))
        spacing_min = order[i] - prev;
      prev = order[i];
    end
    $display("MEASURE %s sweep_queued sessions=%0d worst_accept_to_arm_cycles=%0d session=%0d bound=%0d min_spacing_cycles=%0d sweep_spacing=%0d",
             run_name, SESSIONS - 1, worst, worst_session, sweep_bound(worst_session,
             ahead[worst_session]), spacing_min, 3 * sweep_sets() + 1);
    watch_on[WATCH_RX] = 1'b0;

    for (int s = 0; s < int'(SESSIONS); s++) begin
      if (gy_env_model_query(s, MODEL_LOST_PENDING) != 0)
        fail($sformatf("session %0d: arms taken with lost-order events due", s));
    end
    one_order(0, 64'd29001);
    one_order(int'(SESSIONS) - 1, 64'd29002);
    quiesce(0);
    quiesce(int'(SESSIONS) - 1);
    finish_test("");
  endtask
