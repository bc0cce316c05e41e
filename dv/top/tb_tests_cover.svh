// =============================================================================
// tb_tests_cover.svh : TCP state transitions not reached elsewhere
// =============================================================================

  // ---- Helpers ---------------------------------------------------------------------

  // Waits for the TCP state of a session, fails the test when it never shows
  task automatic cover_expect_state(input int s, input gy_tcp_state_e want, input string what);
    /*verilator no_inline_task*/
    longint at;
    wait_tcp_state(s, int'(want), 4 * SES_MS, at);
    if (at < 0) fail($sformatf("%s: state %s never shown", what, want.name()));
  endtask

  // Close command, then the venue's own FIN as it chooses
  task automatic cover_close(input int s);
    /*verilator no_inline_task*/
    session_cmd(s, 2);
    gy_env_set_live(s, 0);
    gy_env_recon_disarm(s);
  endtask

  // ---- TCP state transitions ------------------------------------------------------

  // FIN-WAIT-2 and TIME-WAIT last 0 ms, so each closes at the first expiry
  // check (specification section 5.1), and no close reopens by itself. The
  // test checks states and no timer's precision, so both builds take tick
  // step 64, past the large build's limit for exact expiries (section 6.1).
  task automatic t_tcp_states();
    /*verilator no_inline_task*/
    bit     ok;
    longint syns;

    max_cycles = 6_000_000;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0, 32'h0);

    // SYN answered by RST and ACK
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 1, 0, 0);
    syns = gy_env_peer_query(0, PEER_SYNS);
    session_cmd(0, 1);
    gy_env_recon_open(0);
    wait_peer_count(0, PEER_SYNS, syns, 20000, ok);
    if (!ok) fail("refused open: no SYN");
    cover_expect_state(0, GY_TCP_CLOSED, "refused open");
    void'(gy_env_recon_loss(0));
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);

    // venue closes first
    reopen(0);
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    gy_env_set_live(0, 0);
    void'(gy_env_recon_loss(0));
    cover_expect_state(0, GY_TCP_CLOSED, "venue close");

    // engine closes first, the venue answers with its own FIN
    reopen(0);
    cover_close(0);
    cover_expect_state(0, GY_TCP_CLOSED, "engine close");

    // the venue holds its FIN, FIN-WAIT-2 ends on its timer
    gy_env_peer(0, PEER_SET_HOLD_FIN, 1, 0, 0);
    reopen(0);
    cover_close(0);
    cover_expect_state(0, GY_TCP_FIN_WAIT_2, "held FIN");
    cover_expect_state(0, GY_TCP_CLOSED, "held FIN");
    gy_env_peer(0, PEER_SET_HOLD_FIN, 0, 0, 0);

    // simultaneous close: the venue's FIN does not acknowledge the engine's
    reopen(0);
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    cover_close(0);
    cover_expect_state(0, GY_TCP_FIN_WAIT_1, "simultaneous close");
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    cover_expect_state(0, GY_TCP_CLOSING, "simultaneous close");
    // TIME-WAIT of 0 ms ends within the timer latency, too soon to be polled
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    cover_expect_state(0, GY_TCP_CLOSED, "simultaneous close");

    // session reset in CLOSING
    reopen(0);
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    cover_close(0);
    cover_expect_state(0, GY_TCP_FIN_WAIT_1, "reset in CLOSING");
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    cover_expect_state(0, GY_TCP_CLOSING, "reset in CLOSING");
    session_cmd(0, 3);
    cover_expect_state(0, GY_TCP_CLOSED, "reset in CLOSING");
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);

    // session reset while the FIN is unacknowledged
    reopen(0);
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    cover_close(0);
    cover_expect_state(0, GY_TCP_FIN_WAIT_1, "reset in FIN-WAIT-1");
    session_cmd(0, 3);
    cover_expect_state(0, GY_TCP_CLOSED, "reset in FIN-WAIT-1");
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);

    wait_cycles(500);
    finish_test("same ports,ACKed segment,not captured,retransmission,Previous segment,Dup");
  endtask
