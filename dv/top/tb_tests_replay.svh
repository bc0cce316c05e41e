// =============================================================================
// tb_tests_replay.svh : Replayed duplicates and the cut mark
// =============================================================================

  // ---- Helpers ---------------------------------------------------------------------

  localparam string REPLAY_ALLOW = {"same ports,ACKed segment,not captured,retransmission,",
                                    "out-of-order,Previous segment"};

  // Session 0 on port 0, armed for reconnect with waits of 1 and 2 ms, a
  // minimum RTO of 1 ms with a retry limit of 1, and close timers of 1 ms
  task automatic replay_setup();
    /*verilator no_inline_task*/
    bit ok;
    max_cycles = 4_000_000;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, (32'd2 << 16) | 32'd1, 32'h0001_0001);
    open_session(0, ok);
    if (!ok) finish_test("");
    venue_mix(0, 8);
    quiesce(0);
  endtask

  // Waits until the model has committed every byte the venue sent
  task automatic replay_wait_committed(input int s, input longint limit = 40000);
    /*verilator no_inline_task*/
    longint sent, t0 = cycle;
    do begin
      wait_cycles(10);
      sent = gy_env_peer_query(s, PEER_OUT_LEN) - gy_env_peer_query(s, PEER_UNSENT);
    end while (gy_env_model_query(s, MODEL_COMMITTED) != sent && cycle - t0 < limit);
    if (gy_env_model_query(s, MODEL_COMMITTED) != sent)
      fail($sformatf("session %0d: %0d of %0d sent bytes committed", s,
                     gy_env_model_query(s, MODEL_COMMITTED), sent));
  endtask

  // SESSION_IN_VSEQ counts every sequenced venue message once
  task automatic replay_expect_in_vseq(input int s, input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_IN_VSEQ, data);
    if (data != 32'(gy_env_model_query(s, MODEL_SEQ_LOG_COUNT)) ||
        gy_env_model_query(s, MODEL_SEQ_LOG_COUNT) != gy_env_peer_query(s, PEER_VENUE_SEQUENCED))
      fail($sformatf("%s: SESSION_IN_VSEQ %0d, model %0d, venue sent %0d", what, data,
                     gy_env_model_query(s, MODEL_SEQ_LOG_COUNT),
                     gy_env_peer_query(s, PEER_VENUE_SEQUENCED)));
  endtask

  task automatic replay_report(input int s);
    /*verilator no_inline_task*/
    $display("MEASURE %s session%0d cuts=%0d partials_dropped=%0d duplicates_dropped=%0d in_vseq=%0d",
             run_name, s, gy_env_model_query(s, MODEL_CUTS_SEEN),
             gy_env_model_query(s, MODEL_STRATEGY_PARTIALS),
             gy_env_model_query(s, MODEL_DUPS_DROPPED), gy_env_model_query(s, MODEL_IN_VSEQ));
  endtask

  // ---- Replay from below the requested message -------------------------------------------

  // The venue's LOGIN_ACCEPT gives R = N - 3 and replays three messages of
  // a live order before N, an ACK and two fills in the first round and
  // three fills later. Each must reach the stream, the order table and
  // SESSION_IN_VSEQ once. The first reconnect sends the accept and
  // the duplicates in one segment, with a heartbeat after the first
  // duplicate. The second cuts them into segments of 1 to 13 bytes, and the
  // third into segments of 12, 1 and 1 bytes in turn, so the first
  // duplicate's length bytes and type byte arrive in three segments.
  task automatic t_replay_early();
    /*verilator no_inline_task*/
    longint unsigned clid = 64'd31001;
    int unsigned     qty;
    longint          dups;
    ord_req_t        r;
    ord_res_t        res;
    replay_setup();
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    r = new_order(0, clid);
    qty = r.qty;
    do_order(r, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("order %0d: cause %0d status %0d", clid, res.cause, res.status));

    for (int round = 0; round < 3; round++) begin
      venue_mix(0, 6);
      if (round == 0) gy_env_peer(0, PEER_SEND_ACK, longint'(clid), longint'(qty), 0);
      else gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 2, longint'(qty));
      qty -= 5;
      gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      qty -= 5;
      gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
      quiesce(0);
      replay_expect_in_vseq(0, $sformatf("round %0d before the loss", round));

      dups = gy_env_model_query(0, MODEL_DUPS_DROPPED);
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, -3, 0, 0);
      gy_env_peer(0, PEER_SET_REPLAY_HB, round == 0 ? 1 : 0, 0, 0);
      if (round == 0) gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1400, 1460);
      else if (round == 1) gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 13);
      else gy_env_peer(0, PEER_SET_SEG_CYCLE, 12, 1, 1);
      venue_rst(0);
      expect_reconnect(0, $sformatf("replay_early_%0d", round));
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
      if (gy_env_peer_query(0, PEER_REPLAY_FROM) != gy_env_peer_query(0, PEER_LOGIN_NEXT_IN) - 3)
        fail($sformatf("round %0d: venue replayed from %0d for a login asking %0d", round,
                       gy_env_peer_query(0, PEER_REPLAY_FROM),
                       gy_env_peer_query(0, PEER_LOGIN_NEXT_IN)));
      quiesce(0);
      if (gy_env_model_query(0, MODEL_DUPS_DROPPED) != dups + 3)
        fail($sformatf("round %0d: %0d duplicates dropped, 3 expected", round,
                       gy_env_model_query(0, MODEL_DUPS_DROPPED) - dups));
      replay_expect_in_vseq(0, $sformatf("round %0d after the replay", round));

      // new messages after the replay, the live order's included
      gy_env_peer(0, PEER_SET_SEG_SCRIPT, 0, 0, 0);
      gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
      qty -= 5;
      gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
      venue_mix(0, 6);
      quiesce(0);
      replay_expect_in_vseq(0, $sformatf("round %0d after new messages", round));
      check_tcp_registers(0);
    end
    replay_report(0);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test(REPLAY_ALLOW);
  endtask

  // A heartbeat between duplicates whose first length byte ends a segment.
  // After the accept the venue replays three fills of 35 bytes and sends a
  // heartbeat after the second, at stream offsets 81 to 83, and the
  // segments are 82, 1 and 1460 bytes long. The heartbeat is delivered as
  // usual and the fills are dropped.
  task automatic t_replay_split();
    /*verilator no_inline_task*/
    longint unsigned clid = 64'd36001;
    int unsigned     qty;
    longint          dups;
    ord_req_t        r;
    ord_res_t        res;
    replay_setup();
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    r = new_order(0, clid);
    qty = r.qty;
    do_order(r, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("order %0d: cause %0d status %0d", clid, res.cause, res.status));
    for (int k = 0; k < 3; k++) begin
      qty -= 5;
      gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
    end
    quiesce(0);

    dups = gy_env_model_query(0, MODEL_DUPS_DROPPED);
    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, -3, 0, 0);
    gy_env_peer(0, PEER_SET_REPLAY_HB, 2, 0, 0);
    gy_env_peer(0, PEER_SET_SEG_CYCLE, 82, 1, 1460);
    venue_rst(0);
    expect_reconnect(0, "replay_split");
    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
    gy_env_peer(0, PEER_SET_REPLAY_HB, 0, 0, 0);
    quiesce(0);
    gy_env_peer(0, PEER_SET_SEG_SCRIPT, 0, 0, 0);
    if (gy_env_model_query(0, MODEL_DUPS_DROPPED) != dups + 3)
      fail($sformatf("%0d duplicates dropped, 3 expected",
                     gy_env_model_query(0, MODEL_DUPS_DROPPED) - dups));
    replay_expect_in_vseq(0, "after the replay");
    qty -= 5;
    gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
    venue_mix(0, 6);
    quiesce(0);
    check_tcp_registers(0);
    replay_report(0);
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Replay from above the requested message --------------------------------------------

  // R = N + 1 is a framing error at the LOGIN_ACCEPT's last byte. The accept
  // makes no record, so OUT_VSEQ is not loaded and no order is reported
  // lost, and the session logs out, closes and is not reopened. Its first
  // ten bytes stay open, so a later SESSION_CMD open cuts them.
  task automatic t_replay_gap();
    /*verilator no_inline_task*/
    longint      logouts, in_vseq;
    longint      at;
    logic [31:0] state;
    bit          ok;
    replay_setup();
    one_order(0, 64'd32001);
    venue_mix(0, 6);
    quiesce(0);
    in_vseq = gy_env_model_query(0, MODEL_IN_VSEQ);

    logouts = gy_env_peer_query(0, PEER_LOGOUTS_RX);
    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 1, 0, 0);
    venue_rst(0);
    expect_reconnect(0, "replay_gap", 0, 1'b0);
    wait_peer_count(0, PEER_LOGOUTS_RX, logouts, 4 * SES_MS, ok);
    if (!ok) fail("no LOGOUT after the framing error of the LOGIN_ACCEPT");
    if (!gy_env_model_query(0, MODEL_FRAME_ERR))
      fail("the model saw no framing error in the LOGIN_ACCEPT");
    wait_tcp_state(0, int'(GY_TCP_CLOSED), 8 * SES_MS, at);
    if (at < 0) fail("session not CLOSED after the framing error");
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    session_state(0, state);
    if (state[8] || state[9])
      fail($sformatf("state %h after the framing error, arms refused and no wait expected",
                     state));
    csr_expect(R_IN_VSEQ, 32'(in_vseq));
    csr_expect(R_OUT_VSEQ, 32'(gy_env_model_query(0, MODEL_OUT_VSEQ)));
    expect_no_reconnect(0, "replay_gap", 4);

    // a new open: the accept left open is cut and the venue replays from N
    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    reopen(0);
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 1)
      fail($sformatf("%0d segments with cut after the reopen, 1 expected",
                     gy_env_model_query(0, MODEL_CUTS_SEEN)));
    venue_mix(0, 6);
    one_order(0, 64'd32002);
    quiesce(0);
    check_tcp_registers(0);
    replay_report(0);
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Open message at a close --------------------------------------------------------------

  // The venue sends the first part of a long message, then resets the
  // connection. It replays the message whole on the next connection, whose
  // first transfer carries cut, and the strategy drops the part it held.
  // With kill_first the first segment of the next connection fails its
  // checksum, so the segment that the venue sends again carries cut as well.
  task automatic replay_cut_after(input int first_len, input string kind,
                                  input bit kill_first = 1'b0);
    /*verilator no_inline_task*/
    longint base;
    int     len;
    base = gy_env_model_query(0, MODEL_COMMITTED);
    len = gy_env_peer_segment(0, first_len, 0);
    if (len != first_len) fail($sformatf("%s: %0d of %0d bytes sent", kind, len, first_len));
    replay_wait_committed(0);
    if (gy_env_model_query(0, MODEL_COMMITTED) - base != first_len)
      fail($sformatf("%s: %0d bytes committed before the loss", kind,
                     gy_env_model_query(0, MODEL_COMMITTED) - base));
    venue_rst(0);
    // one segment after a kill, so that nothing waits in the store
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, kill_first ? 1460 : 1, 1460);
    if (kill_first) gy_env_peer(0, PEER_CORRUPT_NEXT, 0, 0, 0);
    expect_reconnect(0, kind);
    quiesce(0);
  endtask

  task automatic t_cut_on_close();
    /*verilator no_inline_task*/
    longint unsigned clid = 64'd33001;
    int unsigned     qty;
    ord_req_t        r;
    ord_res_t        res;
    replay_setup();
    r = new_order(0, clid);
    qty = r.qty;
    do_order(r, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("order %0d: cause %0d status %0d", clid, res.cause, res.status));
    quiesce(0);

    // a bulletin cut after 200 of its 512 bytes
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    gy_env_peer(0, PEER_SEND_BULLETIN, 7, 0, 0);
    replay_cut_after(200, "cut_bulletin");
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 1 ||
        gy_env_model_query(0, MODEL_STRATEGY_PARTIALS) != 1)
      fail($sformatf("bulletin: %0d cuts, %0d partial messages dropped, 1 and 1 expected",
                     gy_env_model_query(0, MODEL_CUTS_SEEN),
                     gy_env_model_query(0, MODEL_STRATEGY_PARTIALS)));
    replay_expect_in_vseq(0, "bulletin");

    // a fill of the live order cut inside its length prefix, then inside
    // its fields
    for (int k = 0; k < 2; k++) begin
      gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
      qty -= 5;
      gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(clid), 5, longint'(qty));
      replay_cut_after(k == 0 ? 1 : 20, $sformatf("cut_fill_%0d", k));
      replay_expect_in_vseq(0, $sformatf("fill %0d", k));
    end
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 3 ||
        gy_env_model_query(0, MODEL_STRATEGY_PARTIALS) != 3)
      fail($sformatf("%0d cuts, %0d partial messages dropped, 3 and 3 expected",
                     gy_env_model_query(0, MODEL_CUTS_SEEN),
                     gy_env_model_query(0, MODEL_STRATEGY_PARTIALS)));

    // a bulletin cut after 300 bytes, and the first segment after it killed
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    gy_env_peer(0, PEER_SEND_BULLETIN, 9, 0, 0);
    replay_cut_after(300, "cut_killed", 1'b1);
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 4 ||
        gy_env_model_query(0, MODEL_STRATEGY_CUT_MARKS) != 5)
      fail($sformatf("%0d committed segments with cut and %0d first transfers with cut, 4 and 5 expected",
                     gy_env_model_query(0, MODEL_CUTS_SEEN),
                     gy_env_model_query(0, MODEL_STRATEGY_CUT_MARKS)));
    replay_expect_in_vseq(0, "killed segment");
    venue_mix(0, 6);
    one_order(0, 64'd33002);
    quiesce(0);
    check_tcp_registers(0);
    replay_report(0);
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Close inside a duplicate ---------------------------------------------------------------

  // The venue replays a bulletin below N and resets the connection after
  // its first 100 bytes. Its bytes were all dropped, so no message is open
  // and the next connection carries no cut. The venue then replays from N.
  task automatic t_cut_duplicate();
    /*verilator no_inline_task*/
    longint logins, base;
    int     len;
    bit     ok;
    replay_setup();
    gy_env_peer(0, PEER_SEND_BULLETIN, 3, 0, 0);
    gy_env_peer(0, PEER_SEND_BULLETIN, 4, 0, 0);
    quiesce(0);

    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, -2, 0, 0);
    logins = gy_env_peer_query(0, PEER_LOGINS);
    venue_rst(0);
    expect_reconnect(0, "cut_duplicate_open", 0, 1'b0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    wait_peer_count(0, PEER_LOGINS, logins, 4 * SES_MS, ok);
    if (!ok) fail("no login after the reconnect");
    gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
    base = gy_env_model_query(0, MODEL_COMMITTED);
    len = gy_env_peer_segment(0, 111, 0);
    if (len != 111) fail($sformatf("%0d of 111 bytes sent", len));
    replay_wait_committed(0);
    if (gy_env_model_query(0, MODEL_COMMITTED) - base != 111)
      fail($sformatf("%0d bytes committed before the loss",
                     gy_env_model_query(0, MODEL_COMMITTED) - base));
    if (gy_env_model_query(0, MODEL_CUT_DUE) != 0)
      fail("the model holds a cut before the second loss");
    venue_rst(0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    expect_reconnect(0, "cut_duplicate");
    quiesce(0);
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 0)
      fail($sformatf("%0d segments with cut", gy_env_model_query(0, MODEL_CUTS_SEEN)));
    venue_mix(0, 6);
    one_order(0, 64'd35001);
    quiesce(0);
    replay_expect_in_vseq(0, "after the replay");
    check_tcp_registers(0);
    replay_report(0);
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Duplicates in drained runs -------------------------------------------------------------

  // The venue reorders its short segments while it replays from N - 4, so
  // duplicates reach the stream from the out-of-order store as well as live.
  // In the second and third round a heartbeat follows the first or second
  // replayed message, so a drained segment can hold its first kept byte
  // after duplicates.
  task automatic t_replay_reorder();
    /*verilator no_inline_task*/
    longint dups;
    replay_setup();
    for (int round = 0; round < 3; round++) begin
      venue_mix(0, 8);
      gy_env_peer(0, PEER_SEND_BULLETIN, round, 0, 0);
      gy_env_peer(0, PEER_SEND_FILL, 64'h7300_0000 + round, 5, 777);
      gy_env_peer(0, PEER_SEND_REJECT, 64'h7400_0000 + round, 1, 0);
      gy_env_peer(0, PEER_SEND_CANCEL_ACK, 64'h7500_0000 + round, 0, 2);
      quiesce(0);
      dups = gy_env_model_query(0, MODEL_DUPS_DROPPED);
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, -4, 0, 0);
      gy_env_peer(0, PEER_SET_REPLAY_HB, round, 0, 0);
      gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 61);
      gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 300);
      venue_rst(0);
      expect_reconnect(0, $sformatf("replay_reorder_%0d", round));
      venue_mix(0, 8);
      quiesce(0);
      gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
      gy_env_peer(0, PEER_SET_REPLAY_HB, 0, 0, 0);
      if (gy_env_model_query(0, MODEL_DUPS_DROPPED) != dups + 4)
        fail($sformatf("round %0d: %0d duplicates dropped, 4 expected", round,
                       gy_env_model_query(0, MODEL_DUPS_DROPPED) - dups));
      replay_expect_in_vseq(0, $sformatf("round %0d", round));
    end
    $display("MEASURE %s drained_runs=%0d drained_bytes=%0d placed_by_kept_byte=%0d", run_name,
             gy_env_model_query(0, MODEL_DRAINED_RUNS), gy_env_model_query(0, MODEL_DRAINED_BYTES),
             gy_env_model_query(0, MODEL_DRAIN_PLACED_BY_KEPT));
    if (gy_env_model_query(0, MODEL_DRAINED_RUNS) == 0) fail("no drained run");
    if (gy_env_model_query(0, MODEL_DRAIN_PLACED_BY_KEPT) == 0)
      fail("no drained segment began among duplicates and held a kept byte");
    check_tcp_registers(0);
    replay_report(0);
    finish_test({REPLAY_ALLOW, ",Dup"});
  endtask

  // ---- Close with no open message -----------------------------------------------------------

  // Closes by venue RST and by venue FIN after whole messages. No segment
  // of either next connection may carry cut.
  task automatic t_cut_none();
    /*verilator no_inline_task*/
    longint closes;
    bit     ok;
    replay_setup();
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 37);
    venue_mix(0, 10);
    quiesce(0);
    venue_rst(0);
    expect_reconnect(0, "cut_none_rst");
    quiesce(0);

    venue_mix(0, 10);
    quiesce(0);
    closes = gy_env_peer_query(0, PEER_CLOSES);
    gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
    wait_peer_count(0, PEER_CLOSES, closes, 40000, ok);
    if (!ok) fail("the engine did not close after the venue's FIN");
    expect_reconnect(0, "cut_none_fin");
    venue_mix(0, 10);
    one_order(0, 64'd34001);
    quiesce(0);
    if (gy_env_model_query(0, MODEL_CUTS_SEEN) != 0)
      fail($sformatf("%0d segments with cut", gy_env_model_query(0, MODEL_CUTS_SEEN)));
    check_tcp_registers(0);
    replay_report(0);
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Random rounds ---------------------------------------------------------------------

  // Each round the venue sends a random mix, then loses the connection by
  // RST at a quiet point, by RST inside a message or by FIN, and accepts
  // the next login with R up to four below N, in segments of random length.
  task automatic t_replay_random();
    /*verilator no_inline_task*/
    longint dups, closes, in_vseq;
    int     back, mode, len;
    bit     ok;
    replay_setup();
    for (int round = 0; round < 8; round++) begin
      gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
      venue_mix(0, 4 + $urandom_range(8));
      quiesce(0);
      in_vseq = gy_env_model_query(0, MODEL_IN_VSEQ);
      back = $urandom_range(in_vseq < 4 ? int'(in_vseq) : 4);
      mode = $urandom_range(2);
      dups = gy_env_model_query(0, MODEL_DUPS_DROPPED);
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, -back, 0, 0);
      $display("MEASURE %s round%0d mode=%0d replay_below_n=%0d in_vseq=%0d", run_name, round,
               mode, back, in_vseq);
      case (mode)
        0: begin
          gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1 + $urandom_range(120));
          venue_rst(0);
        end
        1: begin
          gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
          if ($urandom_range(1)) gy_env_peer(0, PEER_SEND_BULLETIN, round, 0, 0);
          else gy_env_peer(0, PEER_SEND_FILL, 64'h7600_0000 + round, 5, 99);
          len = gy_env_peer_segment(0, 1 + $urandom_range(33), 0);
          replay_wait_committed(0);
          gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1 + $urandom_range(120));
          venue_rst(0);
        end
        default: begin
          gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1 + $urandom_range(120));
          closes = gy_env_peer_query(0, PEER_CLOSES);
          gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
          wait_peer_count(0, PEER_CLOSES, closes, 40000, ok);
          if (!ok) fail($sformatf("round %0d: the engine did not close after the FIN", round));
        end
      endcase
      expect_reconnect(0, $sformatf("replay_random_%0d", round));
      gy_env_peer(0, PEER_SET_REPLAY_OFFSET, 0, 0, 0);
      quiesce(0);
      if (gy_env_model_query(0, MODEL_DUPS_DROPPED) != dups + back)
        fail($sformatf("round %0d: %0d duplicates dropped, %0d expected", round,
                       gy_env_model_query(0, MODEL_DUPS_DROPPED) - dups, back));
      replay_expect_in_vseq(0, $sformatf("round %0d", round));
    end
    one_order(0, 64'd37001);
    quiesce(0);
    check_tcp_registers(0);
    replay_report(0);
    $display("MEASURE %s replay_checked_messages=%0d", run_name, gy_env_replay_check(0));
    finish_test(REPLAY_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_replay_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "replay_early": t_replay_early();
      "replay_gap":   t_replay_gap();
      "replay_split": t_replay_split();
      "cut_on_close": t_cut_on_close();
      "cut_none":     t_cut_none();
      "cut_duplicate": t_cut_duplicate();
      "replay_reorder": t_replay_reorder();
      "replay_random": t_replay_random();
      default:        found = 1'b0;
    endcase
  endtask
