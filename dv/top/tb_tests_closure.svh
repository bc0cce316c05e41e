// =============================================================================
// tb_tests_closure.svh : Venue RST, reconnect, Karn, recovery and timeout tests
// =============================================================================

  // ---- Watchdog against the retransmission timer -------------------------------------

  // Every timeout the model sees moves the watchdog on by the time that
  // timeout waited, so a run that waits out an RTO, doubled or not, never
  // trips it. A test sets its own budget for everything else.
  task automatic watchdog_follows_timeouts();
    /*verilator no_inline_task*/
    longint seen[64];
    foreach (seen[s]) seen[s] = 0;
    forever begin
      wait_cycles(1000);
      for (int s = 0; s < int'(SESSIONS); s++) begin
        longint now = gy_env_model_query(s, MODEL_TX_TIMEOUTS);
        if (now > seen[s]) begin
          max_cycles += (now - seen[s]) * gy_env_model_query(s, MODEL_TX_TIMEOUT_WANT);
          seen[s] = now;
        end
      end
    end
  endtask

  // ---- Helpers ---------------------------------------------------------------------

  localparam int     RST_ACK         = 1;
  localparam int     RST_CLOSE       = 2;
  localparam longint RST_WINDOW      = longint'(16'hFFFF) << 3;
  localparam int     RST_SETTLE      = 400;
  localparam int     RST_QUIET       = 2000;
  localparam string  RST_ALLOW       = {"same ports,ACKed segment,not captured,retransmission,",
                                        "out-of-order,Previous segment,Dup"};

  // Sends one RST from the venue. The model decides from the specification
  // whether the engine accepts it, and the test states the same outcome, so
  // both are checked. An accepted RST closes the session to CLOSED and IDLE
  // with its ring freed, an ignored one leaves the state as it was, and the
  // engine sends nothing in reply either way.
  task automatic rst_probe(input int s, input string kind, input longint seq_off, input int flags,
                           input longint ack_off, input bit accept);
    /*verilator no_inline_task*/
    logic [31:0] state_was, state_now, una, nxt;
    longint      accepted = gy_env_model_query(s, MODEL_RST_ACCEPTED);
    longint      ignored  = gy_env_model_query(s, MODEL_RST_IGNORED);
    longint      frames   = gy_env_model_query(0, MODEL_TX_GOOD_0 + session_port[s]);
    longint      rsts     = gy_env_peer_query(s, PEER_RST_RX);
    longint      t0;

    session_state(s, state_was);
    t0 = cycle;
    gy_env_peer(s, PEER_SEND_RST_AT, seq_off, flags, ack_off);
    wait_cycles(RST_SETTLE);
    if (gy_env_model_query(s, MODEL_RST_ACCEPTED) != accepted + longint'(accept) ||
        gy_env_model_query(s, MODEL_RST_IGNORED) != ignored + longint'(!accept))
      fail($sformatf("%s: model accepted %0d and ignored %0d RSTs, one %s expected", kind,
                     gy_env_model_query(s, MODEL_RST_ACCEPTED) - accepted,
                     gy_env_model_query(s, MODEL_RST_IGNORED) - ignored,
                     accept ? "accepted" : "ignored"));
    session_state(s, state_now);
    if (accept) begin
      if (state_now[3:0] != 4'(GY_TCP_CLOSED) || state_now[6:4] != 3'(GY_VEN_IDLE) || state_now[8])
        fail($sformatf("%s: state %h before, %h after an accepted RST", kind, state_was, state_now));
      csr_read(R_SND_UNA, una);
      csr_read(R_SND_NXT, nxt);
      if (una !== nxt) fail($sformatf("%s: SND.UNA %h, SND.NXT %h after the close", kind, una, nxt));
    end else if (state_now[9:0] != state_was[9:0]) begin
      fail($sformatf("%s: state %h before, %h after an RST to be ignored", kind, state_was, state_now));
    end
    wait_until(t0 + RST_QUIET);
    if (gy_env_model_query(0, MODEL_TX_GOOD_0 + session_port[s]) != frames ||
        gy_env_peer_query(s, PEER_RST_RX) != rsts)
      fail($sformatf("%s: the engine sent %0d frames (%0d RSTs) after the venue's RST", kind,
                     gy_env_model_query(0, MODEL_TX_GOOD_0 + session_port[s]) - frames,
                     gy_env_peer_query(s, PEER_RST_RX) - rsts));
    $display("MEASURE %s rst %s seq_offset=%0d flags=%0d ack_offset=%0d state_before=%h after=%h %s",
             run_name, kind, seq_off, flags, ack_off, state_was[9:0], state_now[9:0],
             accept ? "accepted" : "ignored");
  endtask

  task automatic rst_session(input logic [31:0] close_ms, input logic [31:0] reconnect_ms);
    /*verilator no_inline_task*/
    bit ok;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      close_ms, reconnect_ms, 32'h0008_0001);
  endtask

  task automatic rst_state(input int s, input int want, input string kind);
    /*verilator no_inline_task*/
    longint at;
    wait_tcp_state(s, want, 40000, at);
    if (at < 0) begin
      fail($sformatf("%s: TCP state %0d not reached", kind, want));
      finish_test(RST_ALLOW);
    end
  endtask

  // ---- RST in SYN-SENT ----------------------------------------------------------------

  // The venue leaves the SYN unanswered. An RST without ACK and one whose
  // ACK is not ISS + 1 are ignored, and the RST that acknowledges the SYN
  // closes the session and starts the first reconnect wait.
  task automatic t_rst_syn_sent();
    /*verilator no_inline_task*/
    bit ok;
    max_cycles = 1_500_000;
    rst_session(32'h03E8_03E8, (32'd2 << 16) | 32'd1);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 2, 0, 0);
    session_cmd(0, 1);
    gy_env_recon_open(0);
    wait_peer_count(0, PEER_SYNS, 0, 5000, ok);
    if (!ok) fail("no SYN after the open command");
    rst_state(0, int'(GY_TCP_SYN_SENT), "syn_sent");
    rst_probe(0, "syn_sent_without_ack", 0, 0, 0, 1'b0);
    rst_probe(0, "syn_sent_other_ack", 0, RST_ACK, 1, 1'b0);
    rst_probe(0, "syn_sent_ack_below", 0, RST_ACK, -1, 1'b0);
    if (gy_env_peer_query(0, PEER_SYNS) != 1)
      fail($sformatf("%0d SYNs before the RST of the SYN", gy_env_peer_query(0, PEER_SYNS)));
    rst_probe(0, "syn_sent_of_the_syn", 12345, RST_ACK | RST_CLOSE, 0, 1'b1);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);
    expect_reconnect(0, "syn_sent");
    after_reconnect(64'd61001);
    finish_test(RST_ALLOW);
  endtask

  // ---- RST in ESTABLISHED and during a reconnect wait ---------------------------------

  // The window is 0xFFFF << 3 bytes from RCV.NXT. RSTs at its end and one
  // below RCV.NXT are ignored. One at its last byte is accepted, with no
  // challenge ACK, and is a lost connection. RSTs during the reconnect wait
  // are ignored and the wait keeps its deadline.
  task automatic t_rst_window();
    /*verilator no_inline_task*/
    bit ok;
    max_cycles = 1_500_000;
    rst_session(32'h03E8_03E8, (32'd2 << 16) | 32'd1);
    open_session(0, ok);
    if (!ok) finish_test("");
    venue_mix(0, 6);
    one_order(0, 64'd62001);
    quiesce(0);

    rst_probe(0, "established_window_end", RST_WINDOW, RST_ACK, 0, 1'b0);
    rst_probe(0, "established_far", 64'h4000_0000, RST_ACK, 0, 1'b0);
    rst_probe(0, "established_below", -1, RST_ACK, 0, 1'b0);
    rst_probe(0, "established_below_window", -RST_WINDOW, 0, 0, 1'b0);
    venue_mix(0, 6);
    one_order(0, 64'd62002);
    quiesce(0);
    check_tcp_registers(0);

    rst_probe(0, "established_window_last", RST_WINDOW - 1, RST_CLOSE, 0, 1'b1);
    gy_env_set_live(0, 0);
    wait_reconnect_bit(0, "reconnect_wait");
    rst_probe(0, "reconnect_wait", 0, RST_ACK, 0, 1'b0);
    rst_probe(0, "reconnect_wait_no_ack", 100, 0, 0, 1'b0);
    expect_reconnect(0, "window_last");
    after_reconnect(64'd62003);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test(RST_ALLOW);
  endtask

  // ---- RST while closing --------------------------------------------------------------

  // FIN-WAIT-1 after the close command, with the venue deaf to the LOGOUT
  // and FIN: the session closes at the RST and stays CLOSED. FIN-WAIT-2
  // after a silence timeout: the session is still armed and its wait
  // starts at the RST. TIME-WAIT: RSTs outside the window leave the timer
  // running to its end, and one inside closes at once.
  task automatic t_rst_closing();
    /*verilator no_inline_task*/
    localparam int TW = 2;
    bit     ok;
    longint at, t_ack;
    max_cycles = 2_500_000;
    rst_session((32'(TW) << 16) | 32'd40, (32'd2 << 16) | 32'd1);
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);

    // FIN-WAIT-1
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    rst_state(0, int'(GY_TCP_FIN_WAIT_1), "fin_wait_1");
    rst_probe(0, "fin_wait_1_window_end", RST_WINDOW, RST_ACK, 0, 1'b0);
    rst_probe(0, "fin_wait_1", 0, RST_ACK | RST_CLOSE, 0, 1'b1);
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    expect_no_reconnect(0, "fin_wait_1", 1);

    // FIN-WAIT-2 after a silence timeout of 1 ms
    reopen(0);
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    configure_timers(0, 16'hFFFF, 1, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    wait_tcp_state(0, int'(GY_TCP_FIN_WAIT_2), 4 * SES_MS, at);
    if (at < 0) begin
      fail("fin_wait_2: no FIN-WAIT-2 after the silence timeout");
      finish_test(RST_ALLOW);
    end
    gy_env_set_live(0, 0);
    if (gy_env_peer_query(0, PEER_LOGOUTS_RX) == 0) fail("no LOGOUT at the silence timeout");
    configure_timers(0, 16'hFFFF, 16'hFFFF, 0);
    rst_probe(0, "fin_wait_2", 0, RST_ACK | RST_CLOSE, 0, 1'b1);
    gy_env_peer(0, PEER_SET_HOLD_FIN, 0, 0, 0);
    expect_reconnect(0, "fin_wait_2");
    after_reconnect(64'd63001);

    // TIME-WAIT, RSTs outside the window
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    rst_state(0, int'(GY_TCP_FIN_WAIT_2), "time_wait");
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    wait_peer_count(0, PEER_FIN_ACK_AT, 0, 20000, ok);
    if (!ok) fail("the venue's FIN was not acknowledged");
    t_ack = gy_env_peer_query(0, PEER_FIN_ACK_AT);
    rst_state(0, int'(GY_TCP_TIME_WAIT), "time_wait");
    rst_probe(0, "time_wait_window_end", RST_WINDOW, RST_ACK, 0, 1'b0);
    rst_probe(0, "time_wait_at_fin", -1, RST_ACK, 0, 1'b0);
    wait_tcp_state(0, int'(GY_TCP_CLOSED), longint'(TW + 2) * SES_MS, at);
    $display("MEASURE %s time_wait_ms=%0d fin_ack_to_closed_cycles=%0d", run_name, TW, at - t_ack);
    if (at < 0 || !in_timer_window(at - t_ack, TW))
      fail($sformatf("TIME-WAIT ended %0d cycles after the venue's FIN, %0d ms expected",
                     at - t_ack, TW));
    gy_env_peer(0, PEER_SET_HOLD_FIN, 0, 0, 0);

    // TIME-WAIT, RST at RCV.NXT
    reopen(0);
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    rst_state(0, int'(GY_TCP_FIN_WAIT_2), "time_wait_inside");
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    rst_state(0, int'(GY_TCP_TIME_WAIT), "time_wait_inside");
    rst_probe(0, "time_wait", 0, RST_ACK | RST_CLOSE, 0, 1'b1);
    gy_env_peer(0, PEER_SET_HOLD_FIN, 0, 0, 0);
    expect_no_reconnect(0, "time_wait", 1);
    reopen(0);
    check_tcp_registers(0);
    finish_test(RST_ALLOW);
  endtask

  // ---- Reconnect wait capped at the larger of F and M --------------------------------

  // The venue refuses every SYN. F = 1 and M = 3 give waits of 1, 2, 3 and
  // 3 ms, so the third and fourth waits show the cap where doubling would
  // give 4 and 8 ms. Then F = 2 and M = 1, committed while LIVE, give 2 and
  // 2 ms, the cap at F where doubling would give 4 ms.
  task automatic t_reconnect_cap();
    /*verilator no_inline_task*/
    max_cycles = 3_000_000;
    reconnect_setup(1, 3);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 1, 0, 0);
    venue_rst(0);
    expect_reconnect(0, "cap_first", 0, 1'b0);
    expect_reconnect(0, "cap_doubled", 0, 1'b0);
    expect_reconnect(0, "cap_at_m", 0, 1'b0);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);
    expect_reconnect(0, "cap_at_m_again");
    after_reconnect(64'd64001);

    commit_reconnect(0, 1'b0, (32'd1 << 16) | 32'd2);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 1, 0, 0);
    venue_rst(0);
    expect_reconnect(0, "cap_f_first", 0, 1'b0);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);
    expect_reconnect(0, "cap_at_f");
    after_reconnect(64'd64002);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test("same ports,ACKed segment,not captured,retransmission,out-of-order,Previous segment");
  endtask

  // ---- Karn's rule on a timeout ---------------------------------------------------------

  task automatic karn_expect(input string kind, input longint samples, input longint rto_us);
    /*verilator no_inline_task*/
    tx_expect_model(0, {kind, " RTT samples"}, MODEL_TX_SAMPLES, samples);
    tx_expect_model(0, {kind, " RTO in us"}, MODEL_TX_RTO_US, rto_us);
    $display("MEASURE %s karn %s samples=%0d rto_us=%0d timeouts=%0d", run_name, kind,
             gy_env_model_query(0, MODEL_TX_SAMPLES), gy_env_model_query(0, MODEL_TX_RTO_US),
             gy_env_model_query(0, MODEL_TX_TIMEOUTS));
  endtask

  // The RTT is short, so the RTO is the 1 ms floor. The venue first answers
  // an order 1.2 ms late, after its timeout, and the ACK of the first copy
  // must give no sample. Two orders are then lost once each, so each is
  // sent again after a timeout and its retransmission acknowledged. No
  // sample may come from any of them, so the RTO stays doubled and each
  // loss times out at twice the RTO before it (the model rejects an earlier
  // retransmission). An order sent once then ends the backoff, and the next
  // loss times out at the floor again.
  task automatic t_tx_karn_rto();
    /*verilator no_inline_task*/
    ord_res_t res;
    longint   samples, floor_us;
    max_cycles = 1_500_000;
    reset_and_wait();
    set_tick_step(64);
    tx_setup(0);
    for (int i = 0; i < 2; i++) begin
      tx_order(0, 64'd65000 + 64'(i), res);
      tx_drain(0, 20000);
    end
    quiesce(0);
    samples  = gy_env_model_query(0, MODEL_TX_SAMPLES);
    floor_us = gy_env_model_query(0, MODEL_TX_RTO_US);
    if (floor_us != 1000) fail($sformatf("model RTO %0d us with a short RTT", floor_us));

    // spurious timeout
    gy_env_peer(0, PEER_SET_DELAY, TX_MS * 6 / 5, 0, 0);
    tx_order(0, 64'd65010, res);
    tx_wait_timeouts(0, 1, 3 * TX_MS);
    tx_drain(0, 3 * TX_MS);
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    quiesce(0, 4 * TX_MS);
    karn_expect("late_first_copy", samples, 2 * floor_us);

    // lost order, RTO of 2 ms
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    tx_order(0, 64'd65020, res);
    tx_wait_timeouts(0, 2, 4 * TX_MS);
    tx_drain(0, 2 * TX_MS);
    quiesce(0);
    karn_expect("retransmission_acked", samples, 4 * floor_us);

    // lost order, RTO of 4 ms
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    tx_order(0, 64'd65030, res);
    tx_wait_timeouts(0, 3, 6 * TX_MS);
    tx_drain(0, 2 * TX_MS);
    quiesce(0);
    karn_expect("second_retransmission_acked", samples, 8 * floor_us);

    // sample from an order sent once, then a loss at the floor
    tx_order(0, 64'd65040, res);
    tx_drain(0, 20000);
    quiesce(0);
    karn_expect("fresh_sample", samples + 1, floor_us);
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    tx_order(0, 64'd65050, res);
    tx_wait_timeouts(0, 4, 3 * TX_MS);
    tx_drain(0, 2 * TX_MS);
    quiesce(0);
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 4);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 0);
    if (gy_env_peer_query(0, PEER_ORDERS) != 7)
      fail($sformatf("venue received %0d orders, 7 sent", gy_env_peer_query(0, PEER_ORDERS)));
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",spurious"});
  endtask

  // ---- Timeouts under random loss -------------------------------------------------------

  // Every session runs orders and venue messages while the venue loses,
  // duplicates and reorders its own data and the engine's frames. On
  // session 0 the venue also loses one order and its first retransmission,
  // so the order times out at the RTO and again at the doubled RTO, two
  // timeouts in a row, before the second retransmission recovers it.
  task automatic t_tx_rto_chain();
    /*verilator no_inline_task*/
    ord_res_t res;
    ord_req_t r;
    int       sessions = SMALL ? 2 : 4;
    int       sent = 0;
    longint   t0, timeouts;
    bit       ok;
    max_cycles = SMALL ? 1_000_000 : 2_000_000;
    reset_and_wait();
    set_tick_step(SMALL ? 64 : 16);
    for (int s = 0; s < sessions; s++) begin
      note_session(s, s % PORTS, 1'b0);
      configure_session(s, s % PORTS, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                        32'h7000_0000 + 32'(s) * 32'h0100_0000);
      open_session(s, ok);
      if (!ok) finish_test("");
    end
    for (int s = 0; s < sessions; s++) quiesce(s);
    for (int s = 0; s < sessions; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 400);
    gy_env_peer(0, PEER_SET_RTO, 40000, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, TX_LOSS_PM, TX_DUP_PM, TX_REORDER_PM);

    // the order of session 0 and its first retransmission are lost
    gy_env_peer(0, PEER_DROP_TX_DATA, 2, 0, 0);
    tx_order(0, 64'h000B_0000_0000, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("lost order: cause %0d status %0d", res.cause, res.status));
    t0 = cycle;

    // traffic under loss while the timers run
    gy_env_peer(0, PEER_SET_TX_IMPAIR, TX_LOSS_PM, TX_DUP_PM, TX_REORDER_PM);
    for (int i = 0; cycle - t0 < 2 * TX_MS; i++) begin
      int s = 1 + i % (sessions - 1);
      r = new_order(s, 64'h000C_0000_0000 + 64'(i));
      r.expect_idle   = 1'b0;
      r.expect_status = -1;
      do_order(r, res);
      if (res.cause == 0 && res.status == 0) begin
        sent++;
        gy_env_peer(s, PEER_SEND_FILL_LEAVES, longint'(r.clid), longint'(r.qty), 0);
      end
      if (i % 4 == 0) venue_mix(i % sessions, 2);
      wait_cycles($urandom_range(TX_RANDOM_GAP_MAX * 8));
    end
    gy_env_peer(0, PEER_SET_TX_IMPAIR, 0, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    tx_wait_timeouts(0, 2, 4 * TX_MS);
    timeouts = gy_env_model_query(0, MODEL_TX_TIMEOUTS);
    for (int s = 0; s < sessions; s++) begin
      tx_drain(s, 8 * TX_MS);
      quiesce(s, 1000000);
    end
    $display("MEASURE %s session0 timeouts=%0d rto_floor_cycles=%0d last_timeout_cycles=%0d model_last=%0d other_orders=%0d",
             run_name, timeouts, TX_MS, gy_env_model_query(0, MODEL_TX_LAST_TIMEOUT),
             gy_env_model_query(0, MODEL_TX_TIMEOUT_WANT), sent);
    if (timeouts < 2) fail($sformatf("session 0: %0d timeouts, two in a row expected", timeouts));
    tx_order(0, 64'h000B_0000_0001, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("order after recovery: cause %0d status %0d", res.cause, res.status));
    for (int s = 0; s < sessions; s++) begin
      quiesce(s, 1000000);
      $display("MEASURE %s session%0d timeouts=%0d fast_retransmits=%0d engine_lost=%0d venue_lost=%0d",
               run_name, s, gy_env_model_query(s, MODEL_TX_TIMEOUTS),
               gy_env_model_query(s, MODEL_TX_FAST_RTX), gy_env_peer_query(s, PEER_TX_DROPPED),
               gy_env_peer_query(s, PEER_RX_LOST));
      tx_expect_retransmit_counter(s);
      check_tcp_registers(s);
    end
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask

  // ---- Orders armed across the end of fast recovery ------------------------------------

  typedef struct {
    longint arm;
    longint go_check;
    int     cause;
    int     status;
  } fr_arm_t;

  // One pass. The venue answers 4,000 cycles late. One order is lost and
  // five follow it, so three duplicate ACKs bring the fast retransmission
  // and cwnd grows to ssthresh + 5 SMSS (1,610 bytes). Twelve orders sent
  // in the second half of the recovery put 492 bytes above the point that
  // the new ACK will acknowledge, more than the deflated cwnd of 460 bytes
  // takes. Orders are then armed back to back across the arrival of that
  // ACK, and each outcome is checked against the latency of the
  // specification (section 3.1): an arm or go check up to t + 12 sees the
  // inflated limit, one from t + 12 + 3 x PORTS on the deflated limit, with
  // t the ACK's terminate cycle.
  task automatic fr_arm_one(input longint target, input longint unsigned clid, ref fr_arm_t arms[$],
                            ref longint unsigned sent[$]);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    r = new_order(0, clid);
    r.expect_idle   = 1'b0;
    r.expect_status = -1;
    r.check_frame   = 1'b0;
    wait_until(target);
    do_order(r, res);
    arms.push_back('{arm: res.arm_cycle, go_check: res.fcs_cycle - 2, cause: res.cause,
                     status: res.status});
    if (res.cause == 0 && res.status == 0) sent.push_back(r.clid);
  endtask

  // A pass with a known offset d0 from the fast retransmission to the new
  // ACK places single orders instead: one whose go check falls in cycle
  // t + go_off and one whose cycle 1 is t + arm_off (0 leaves either out).
  task automatic fr_arm_pass(input int pass, input longint delay, input longint unsigned clid0,
                             input int go_off, input int arm_off, ref longint d0,
                             ref int across, ref int checked);
    /*verilator no_inline_task*/
    ord_res_t res;
    ord_req_t r;
    fr_arm_t  arms[$];
    longint unsigned sent[$];
    longint   x, t, early, late, fast0;
    longint unsigned clid = clid0;

    fast0 = gy_env_model_query(0, MODEL_TX_FAST_RTX);
    gy_env_peer(0, PEER_SET_DELAY, delay, 0, 0);
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    for (int i = 0; i < 6; i++) begin
      sent.push_back(clid);
      tx_order(0, clid++, res);
      if (res.cause != 0 || res.status != 0)
        fail($sformatf("pass %0d order %0d before the loss: cause %0d status %0d", pass, i,
                       res.cause, res.status));
    end
    while (gy_env_model_query(0, MODEL_TX_FAST_RTX) == fast0) begin
      wait_cycles(10);
      if (cycle - res.arm_cycle > 3 * delay) begin
        fail($sformatf("pass %0d: no fast retransmission", pass));
        finish_test({TX_ALLOW, ",fast retransmission"});
      end
    end
    x = cycle;

    // twelve orders in the second half of the recovery
    wait_until(x + delay / 2);
    for (int i = 0; i < 12; i++) begin
      sent.push_back(clid);
      tx_order(0, clid++, res);
      if (res.cause != 0 || res.status != 0)
        fail($sformatf("pass %0d recovery order %0d: cause %0d status %0d", pass, i, res.cause,
                       res.status));
      wait_cycles(int'(delay / 40));
    end
    if (cycle > x + delay - 120) fail($sformatf("pass %0d: recovery orders ran late", pass));

    // arms back to back across the new ACK, or single orders placed on it
    if (d0 < 0) begin
      wait_until(x + delay - 100);
      while (cycle < x + delay + 160) fr_arm_one(cycle + 1, clid++, arms, sent);
    end else begin
      if (go_off != 0) fr_arm_one(x + delay + d0 + go_off - 14, clid++, arms, sent);
      if (arm_off != 0) fr_arm_one(x + delay + d0 + arm_off - 1, clid++, arms, sent);
      wait_cycles(100);
    end

    t = gy_env_model_query(0, MODEL_TX_FR_END);
    // The receive PCS moves idles, so t can land a cycle off the prediction.
    // Each outcome is judged against the t that the model saw.
    if (d0 < 0) d0 = t - x - delay;
    else if (t != x + delay + d0)
      $display("MEASURE %s fr_arm pass %0d new_ack_off_prediction_cycles=%0d", run_name, pass,
               t - x - delay - d0);
    early = t + 13;
    late  = t + 12 + 3 * longint'(PORTS);
    if (go_off == 0 && arm_off == 0 && (t < x || t < arms[0].arm + 1 || t + 15 > arms[$].arm))
      fail($sformatf("pass %0d: recovery ended at %0d, arms from %0d to %0d", pass, t,
                     arms[0].arm, arms[$].arm));
    foreach (arms[i]) begin
      longint c1 = arms[i].arm + 1;
      string  what = $sformatf("pass %0d arm at t plus %0d: cause %0d status %0d go check at t plus %0d",
                               pass, arms[i].arm - t, arms[i].cause, arms[i].status,
                               arms[i].go_check - t);
      checked++;
      if (arms[i].cause != 0) begin
        if (arms[i].cause != int'(GY_REFUSE_SEND_LIMIT) || c1 < early)
          fail({what, ", cycle 1 reads the inflated limit"});
        continue;
      end
      if (c1 >= late) fail({what, ", cycle 1 reads the deflated limit"});
      if (arms[i].status == 0 && arms[i].go_check >= late)
        fail({what, ", sent past the deflated limit"});
      if (arms[i].status != 0 && (arms[i].status != int'(GY_OSTAT_ABORT_SEND_LIMIT) ||
                                  arms[i].go_check < early))
        fail({what, ", aborted under the inflated limit"});
      if (arms[i].status == int'(GY_OSTAT_ABORT_SEND_LIMIT)) across++;
      $display("MEASURE %s fr_arm %s", run_name, what);
    end
    foreach (arms[i])
      if (arms[i].cause != 0) begin
        $display("MEASURE %s fr_arm pass %0d first_refusal_cycle1_minus_t=%0d", run_name, pass,
                 arms[i].arm + 1 - t);
        break;
      end
    // a fill of every lot frees the order-table entries
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    tx_drain(0, 8 * delay);
    foreach (sent[i]) gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(sent[i]),
                                  longint'(100 + sent[i] % 900), 0);
    quiesce(0);
  endtask

  // The first pass sweeps and learns the offset of the new ACK, and the
  // others place go checks in t + 11 to t + 15 and arms with cycle 1 in
  // t + 12 to t + 16.
  task automatic t_tx_fr_arm();
    /*verilator no_inline_task*/
    int     go_offs[9]  = '{0, 11, 12, 13, 14, 15, 0, 0, 0};
    int     arm_offs[9] = '{0, 15, 16, 0, 0, 0, 12, 13, 14};
    int     across = 0, checked = 0;
    longint d0 = -1;
    max_cycles = 1_500_000;
    reset_and_wait();
    tx_setup(0);
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    for (int pass = 0; pass < 9; pass++)
      fr_arm_pass(pass, 4000, 64'd66000 + 64'(pass) * 1000, go_offs[pass], arm_offs[pass], d0,
                  across, checked);
    $display("MEASURE %s fr_arm arms_checked=%0d armed_before_aborted_after=%0d", run_name,
             checked, across);
    if (across == 0) fail("no order was armed before the end of fast recovery and decided after");
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 0);
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_closure_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "rst_syn_sent":  t_rst_syn_sent();
      "rst_window":    t_rst_window();
      "rst_closing":   t_rst_closing();
      "reconnect_cap": t_reconnect_cap();
      "tx_karn_rto":   t_tx_karn_rto();
      "tx_rto_chain":  t_tx_rto_chain();
      "tx_fr_arm":     t_tx_fr_arm();
      default:         found = 1'b0;
    endcase
  endtask
