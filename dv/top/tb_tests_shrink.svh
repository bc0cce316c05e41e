// =============================================================================
// tb_tests_shrink.svh : Retransmission under a window shrunk mid-timeout
// =============================================================================

  // ---- Settings -------------------------------------------------------------------------

  localparam int     SHRINK_ORDERS = 12;
  localparam int     SHRINK_MSG    = 41;
  localparam int     SHRINK_WINDOW = 41;
  localparam int     SHRINK_OPEN   = 65535;
  // Orders 1 to 4 reach the holding venue, so its ACK moves SND.UNA by
  // 164 bytes
  localparam int     SHRINK_TAKEN  = 4;
  // A frame that starts this many cycles after the send limit changed was
  // granted under the new limit
  localparam int     SHRINK_GRANT  = 4;
  localparam longint SHRINK_CLID   = 64'h0000_5100;
  localparam longint SHRINK_PROBE  = 64'h5300_0000;
  localparam string  SHRINK_ALLOW  = {TXF_ALLOW, ",spurious,fast retransmission,dup ack,",
                                      "Dup ACK"};

  // ---- Helpers ---------------------------------------------------------------------------

  function automatic longint shrink_us(input longint us);
    return us * longint'(GY_TICK_PERIOD) / longint'(tick_step);
  endfunction

  // Cycles by which a timeout's retransmission may start after its RTO,
  // the reference model's allowance: 8 us, 1 %, the timer latency with no
  // flag ahead (Interface Specification, section 5.3) and 64 cycles for the
  // frame build and a frame ahead
  function automatic longint shrink_late(input longint want);
    return shrink_us(8) + want / 100 + (SMALL ? 76 : 1842) + 64;
  endfunction

  // Cycle from which a venue segment that ends in cycle t is in the send
  // limit at the latest (Interface Specification, section 3.1)
  function automatic longint shrink_effect(input longint t);
    return t + 12 + 3 * longint'(PORTS);
  endfunction

  // First data segment of a session that starts in [from, to), or -1
  function automatic int shrink_find(input int s, input longint from, input longint to);
    foreach (txf_segs[i])
      if (txf_segs[i].session == s && !txf_segs[i].killed && txf_segs[i].pay_len > 0 &&
          txf_segs[i].start >= from && txf_segs[i].start < to)
        return i;
    return -1;
  endfunction

  task automatic shrink_open(input int s);
    /*verilator no_inline_task*/
    bit ok;
    note_session(s, 0, 1'b0);
    configure_session(s, 0, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                      32'h7000_0000 + 32'(s) * 32'h0100_0000);
    // unscaled, so that the venue can advertise a window of 41 bytes
    gy_env_peer(s, PEER_SET_WSCALE, 0, 0, 0);
    open_session(s, ok);
    if (!ok) finish_test("");
    quiesce(s);
    if (gy_env_model_query(s, MODEL_TX_RTO_US) != 1000)
      fail($sformatf("session %0d: model RTO %0d us after the login, the 1 ms minimum expected",
                     s, gy_env_model_query(s, MODEL_TX_RTO_US)));
  endtask

  // The venue's pure ACK of its RCV.NXT with a window of 41 bytes, on
  // xgmii_rx from the next cycle
  task automatic shrink_send_ack(output longint sent);
    /*verilator no_inline_task*/
    gy_env_peer(0, PEER_SET_WINDOW, SHRINK_WINDOW, 0, 0);
    gy_env_peer(0, PEER_SET_DELAY, 1, 0, 0);
    gy_env_peer(0, PEER_SEND_PURE_ACK, 0, 0, 0);
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    sent = cycle;
  endtask

  // Cycle in which the venue segment sent in cycle `sent` ends on xgmii_rx
  task automatic shrink_wait_term(input longint sent, output longint term);
    /*verilator no_inline_task*/
    term = -1;
    while (gy_env_model_query(0, MODEL_SEG_TERM_AT) <= sent && cycle - sent < 400)
      @(posedge clk);
    if (gy_env_model_query(0, MODEL_SEG_TERM_AT) > sent)
      term = gy_env_model_query(0, MODEL_SEG_TERM_AT);
    else fail("stimulus: the venue's ACK did not reach the engine within 400 cycles");
  endtask

  // ---- ACK while the first cut is on the wire --------------------------------------------

  // The first frame on port 0 from the RTO on is the first cut. The ACK
  // sent at its start character is in the send limit before the frame ends,
  // so the next cut meets the shrunk limit at its grant.
  task automatic shrink_ack_on_wire(input longint due, input longint want, input longint early,
                                    input int unsigned una, output longint cut_start,
                                    output longint ack_term);
    /*verilator no_inline_task*/
    longint prev = tx_start_cycle[0];
    longint sent;
    int     k;
    cut_start = -1;
    ack_term = -1;
    while (cut_start < 0 && cycle < due + shrink_late(want) + 200) begin
      @(posedge clk);
      if (tx_start_cycle[0] != prev && tx_start_cycle[0] >= due - early)
        cut_start = tx_start_cycle[0];
      prev = tx_start_cycle[0];
    end
    if (cut_start < 0) begin
      fail($sformatf("session 0: no frame on port 0 from its RTO due in cycle %0d to cycle %0d",
                     due, cycle));
      return;
    end
    shrink_send_ack(sent);
    shrink_wait_term(sent, ack_term);
    if (ack_term < 0) return;

    // stimulus as intended
    wait_cycles(60);
    k = shrink_find(0, cut_start, cut_start + 1);
    if (k < 0 || txf_segs[k].seq != una || txf_segs[k].pay_len <= SHRINK_WINDOW)
      fail($sformatf({"stimulus: the frame started in cycle %0d is not session 0's first cut ",
                      "from SND.UNA %h reaching past %0d bytes"}, cut_start, una, SHRINK_WINDOW));
    else if (shrink_effect(ack_term) > cut_start + (8 + 54 + txf_segs[k].pay_len + 4) / 8)
      fail($sformatf({"stimulus: the ACK that ended in cycle %0d is in the send limit only after ",
                      "the first cut %s has left the wire"}, ack_term, txf_text(txf_segs[k])));
    else
      $display("MEASURE %s first_cut %s ack_end=%0d in_send_limit=%0d", run_name,
               txf_text(txf_segs[k]), ack_term, shrink_effect(ack_term));
  endtask

  // ---- ACK between the expiry and the first grant ----------------------------------------

  // Session 0 arms the heartbeat template once in every cycle from `from`.
  // Each arm is refused in its cycle 3, TEMPLATE until the session has acted
  // on its expiry and SESSION after it, and holds the port until then
  // (Interface Specification, sections 3.1 and 3.2), so no retransmission
  // is granted while the arms run. At the first SESSION refusal the venue
  // sends its ACK, and the arms stop once the ACK is in the send limit.
  task automatic shrink_hold_port(input longint from, input longint limit, output longint flip,
                                  output longint ack_term, output longint release_at);
    /*verilator no_inline_task*/
    longint arms[$];
    longint sent = -1;
    longint k = 0;
    longint template_count = 0;
    bit     stop = 1'b0;
    flip = -1;
    ack_term = -1;
    release_at = -1;
    wait_until(from);
    arm_lock.get(1);
    arm_owned = 1'b1;
    ord_arm_valid <= 1'b1;
    ord_arm <= '{session: 6'd0, tpl: 4'd3, clid: SHRINK_PROBE, orig_clid: 64'd0};
    while (1) begin
      @(posedge clk);

      // arm of this cycle
      if (!stop) begin
        arms.push_back(cycle);
        k++;
        ord_arm <= '{session: 6'd0, tpl: 4'd3, clid: SHRINK_PROBE + 64'(k), orig_clid: 64'd0};
      end

      // refusal of the arm 3 cycles back
      if (ord_refuse_valid) begin
        if (arms.size() == 0 || arms[0] != cycle - 3 || ord_refuse.session != 6'd0) begin
          fail($sformatf("session %0d refused in cycle %0d, no hold arm in cycle %0d",
                         ord_refuse.session, cycle, cycle - 3));
        end else begin
          void'(arms.pop_front());
          if (ord_refuse.cause == GY_REFUSE_SESSION) begin
            if (flip < 0) begin
              flip = cycle;
              shrink_send_ack(sent);
            end
          end else if (ord_refuse.cause == GY_REFUSE_TEMPLATE) begin
            template_count++;
            if (flip >= 0)
              fail($sformatf("hold arm of cycle %0d refused TEMPLATE after SESSION in cycle %0d",
                             cycle - 3, flip));
          end else begin
            fail($sformatf("hold arm of cycle %0d refused with cause %0d, TEMPLATE or SESSION",
                           cycle - 3, ord_refuse.cause));
          end
        end
      end
      while (arms.size() > 0 && arms[0] < cycle - 3) begin
        fail($sformatf("hold arm of session 0 in cycle %0d not refused in its cycle 3", arms[0]));
        void'(arms.pop_front());
      end
      if (ord_start_valid && ord_start.session == 6'd0)
        fail($sformatf("a hold arm of session 0 started a frame in cycle %0d", cycle - 1));

      // stop once the ACK is in the send limit
      if (stop) begin
        if (arms.size() == 0) break;
        continue;
      end
      if (sent >= 0 && ack_term < 0 && gy_env_model_query(0, MODEL_SEG_TERM_AT) > sent)
        ack_term = gy_env_model_query(0, MODEL_SEG_TERM_AT);
      if ((ack_term >= 0 && cycle >= shrink_effect(ack_term) + SHRINK_GRANT) || cycle > limit)
      begin
        stop = 1'b1;
        release_at = cycle;
        arm_owned = 1'b0;
        arm_lock.put(1);
      end
    end
    $display("%s", $sformatf({"MEASURE %s hold_arms=%0d template_refusals=%0d ",
                              "session_refusal_cycle=%0d ack_end=%0d release=%0d"},
                             run_name, k, template_count, flip, ack_term, release_at));
    if (flip < 0)
      fail($sformatf("no SESSION refusal of session 0 from cycle %0d to %0d, no timeout acted on",
                     from, limit));
  endtask

  // ---- Window shrunk during a timeout's retransmission -----------------------------------

  // Sessions 0 and 1 on port 0, minimum RTO 1 ms and retry limit 8, the
  // venue's window unscaled at 65,535 bytes. The venue stops acknowledging
  // and session 0 sends 12 orders of 41 bytes, session 1 one order 0.3 ms
  // later. At session 0's timeout the venue sends a pure ACK with a window
  // of 41 bytes, so the send limit falls below the rest of the timeout's
  // range (Interface Specification, sections 3.4 and 5.4, RFC 9293 section
  // 3.8.6.2.1).
  //
  // rtx_shrink_window: the venue loses every segment of session 0, and its
  // ACK of SND.UNA is in the send limit while the first cut is on the wire,
  // so the next cut is past the limit at its grant.
  //
  // rtx_shrink_ack: the venue takes orders 1 to 4, loses the rest and holds
  // its ACKs. Its ACK moves SND.UNA forward by 164 bytes after the session
  // has acted on the expiry and before the first cut is granted, which arms
  // that hold the port make certain. The first cut then starts below
  // SND.UNA at its grant (section 8, staged retransmission and an ACK or
  // window change before its grant).
  //
  // Expected in both: every segment ends within the send limit, a cut that
  // is discarded is cut again from SND.UNA within it, session 1 is sent
  // again at its own timeout, session 0's next timeout resends from SND.UNA
  // the 41 bytes the window allows, and once the venue acknowledges and
  // reopens its window every order is delivered.
  task automatic t_rtx_shrink(input bit moves_una);
    /*verilator no_inline_task*/
    let MS = ms_cycles();
    ord_res_t    res;
    int unsigned una0, una1, una_now, right_edge;
    longint      t_burst = -1, due0, due1, due_next, want0, want1, early;
    longint      cut_start, ack_term, effect, release_at = -1, flip;
    longint      deadline, t0;
    int          k;

    max_cycles = 400_000;
    reset_and_wait();
    set_tick_step(1024);
    early = shrink_us(4);
    shrink_open(0);
    shrink_open(1);
    una0 = 32'(gy_env_peer_query(0, PEER_RCV_NXT));
    una1 = 32'(gy_env_peer_query(1, PEER_RCV_NXT));

    // venue stops acknowledging
    if (!moves_una) begin
      gy_env_peer(0, PEER_DROP_TX_DATA, 1000, 0, 0);
    end else begin
      gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
      gy_env_peer(0, PEER_SET_HOLD_ACKS, 1, 0, 0);
      gy_env_peer(0, PEER_DROP_TX_DATA, SHRINK_ORDERS - SHRINK_TAKEN, SHRINK_TAKEN, 0);
    end
    gy_env_peer(1, PEER_DROP_TX_DATA, 1, 0, 0);
    txf_watch();

    // 12 orders on session 0, one on session 1 0.3 ms later
    for (int i = 0; i < SHRINK_ORDERS; i++) begin
      tx_order(0, SHRINK_CLID + 64'(i), res);
      if (res.cause != 0 || res.status != 0)
        fail($sformatf("stimulus: order %0d of session 0 refused with cause %0d, status %0d", i,
                       res.cause, res.status));
      if (i == 0) t_burst = res.start_cycle;
    end
    due0  = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
    want0 = shrink_us(gy_env_model_query(0, MODEL_TX_RTO_US));
    wait_until(t_burst + 3 * MS / 10);
    tx_order(1, SHRINK_CLID + 64'h100, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("stimulus: order of session 1 refused with cause %0d, status %0d", res.cause,
                     res.status));
    due1  = gy_env_model_query(1, MODEL_TX_TIMER_DUE);
    want1 = shrink_us(gy_env_model_query(1, MODEL_TX_RTO_US));
    $display("%s", $sformatf({"MEASURE %s burst_start=%0d session0_una=%h rto0_due=%0d ",
                              "session1_order=%0d rto1_due=%0d"},
                             run_name, t_burst, una0, due0, res.start_cycle, due1));

    if (!moves_una) begin
      // ACK of SND.UNA with window 41 while the first cut is on the wire
      shrink_ack_on_wire(due0, want0, early, una0, cut_start, ack_term);
      if (ack_term < 0) finish_test(SHRINK_ALLOW);
      una_now = una0;
      right_edge = una_now + SHRINK_WINDOW;
      effect = shrink_effect(ack_term);
      tx_report_timeout(0, 1);
      due_next = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
    end else begin
      // ACK of 164 more bytes with window 41 between the expiry and the grant
      shrink_hold_port(due0 - early - 60, due0 + shrink_late(want0), flip, ack_term, release_at);
      if (ack_term < 0) finish_test(SHRINK_ALLOW);
      una_now = una0 + SHRINK_TAKEN * SHRINK_MSG;
      right_edge = una_now + SHRINK_WINDOW;
      effect = shrink_effect(ack_term);
      if (32'(gy_env_peer_query(0, PEER_RCV_NXT)) != una_now)
        fail($sformatf("stimulus: venue RCV.NXT %h at its ACK, %h expected",
                       32'(gy_env_peer_query(0, PEER_RCV_NXT)), una_now));
      k = shrink_find(0, due0 - early - 60, release_at + 1);
      if (k >= 0)
        fail($sformatf("stimulus: session 0 sent %s while the hold arms ran",
                       txf_text(txf_segs[k])));

      // the first cut, below SND.UNA at its grant, cut again from SND.UNA
      wait_until(release_at + shrink_late(want0) + 100);
      k = shrink_find(0, release_at, release_at + shrink_late(want0));
      if (k < 0) begin
        fail($sformatf({"session 0: nothing sent from cycle %0d, when the ACK of %h with window ",
                        "%0d was in the send limit, to cycle %0d. The first cut from %h is below ",
                        "SND.UNA at its grant and must be cut again from SND.UNA %h within the ",
                        "send limit %h"},
                       release_at, una_now, SHRINK_WINDOW, release_at + shrink_late(want0), una0,
                       una_now, right_edge));
        // the timer starts again at the new ACK, with the RTO the expiry doubled
        due_next = ack_term + 2 * want0;
      end else begin
        if (txf_segs[k].seq != una_now || txf_segs[k].pay_len != SHRINK_WINDOW)
          fail($sformatf("session 0: first retransmission after the ACK is %s, [%h, %h) expected",
                         txf_text(txf_segs[k]), una_now, right_edge));
        $display("MEASURE %s restaged %s after_release=%0d", run_name, txf_text(txf_segs[k]),
                 txf_segs[k].start - release_at);
        tx_report_timeout(0, 1);
        due_next = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
      end
    end

    // session 1 at its own timeout
    wait_until(due1 + shrink_late(want1) + 300);
    k = shrink_find(1, due1 - early, due1 + shrink_late(want1));
    if (k < 0)
      fail($sformatf({"session 1: its order [%h, %h) not sent again from its RTO due in cycle %0d ",
                      "to cycle %0d, the model's allowance"},
                     una1, una1 + SHRINK_MSG, due1, due1 + shrink_late(want1)));
    else if (txf_segs[k].seq != una1 || txf_segs[k].pay_len != SHRINK_MSG)
      fail($sformatf("session 1: retransmission at its timeout is %s, [%h, %h) expected",
                     txf_text(txf_segs[k]), una1, una1 + SHRINK_MSG));
    else begin
      $display("MEASURE %s session1_rtx %s after_due=%0d", run_name, txf_text(txf_segs[k]),
               txf_segs[k].start - due1);
      tx_report_timeout(1, 1);
    end

    // session 0's next timeout resends the 41 bytes from SND.UNA
    wait_until(due_next + shrink_late(2 * want0) + 300);
    k = shrink_find(0, due_next - early, due_next + shrink_late(2 * want0));
    while (k >= 0 && txf_segs[k].seq != una_now)
      k = shrink_find(0, txf_segs[k].start + 1, due_next + shrink_late(2 * want0));
    if (k < 0)
      fail($sformatf({"session 0: nothing sent again from SND.UNA %h at its next timeout, due in ",
                      "cycle %0d (RTO %0d cycles), to cycle %0d. [%h, %h) expected, the %0d ",
                      "bytes the window allows"},
                     una_now, due_next, 2 * want0, due_next + shrink_late(2 * want0), una_now,
                     right_edge, SHRINK_WINDOW));
    else if (txf_segs[k].pay_len != SHRINK_WINDOW)
      fail($sformatf("session 0: next timeout resent %s, [%h, %h) expected",
                     txf_text(txf_segs[k]), una_now, right_edge));
    else begin
      $display("MEASURE %s session0_next_timeout %s after_due=%0d", run_name,
               txf_text(txf_segs[k]), txf_segs[k].start - due_next);
      tx_report_timeout(0, 2);
    end

    // every segment of session 0 within the shrunk send limit
    begin
      int sent = 0;
      foreach (txf_segs[i])
        if (txf_segs[i].session == 0 && !txf_segs[i].killed && txf_segs[i].pay_len > 0 &&
            txf_segs[i].start >= effect + SHRINK_GRANT) begin
          sent++;
          if (int'(txf_segs[i].seq - una_now) < 0 ||
              int'(txf_segs[i].seq + 32'(txf_segs[i].pay_len) - right_edge) > 0)
            fail($sformatf("session 0: %s outside SND.UNA %h to the send limit %h from cycle %0d",
                           txf_text(txf_segs[i]), una_now, right_edge, effect));
        end
      $display("MEASURE %s session0_segments_in_shrunk_window=%0d", run_name, sent);
    end

    // the venue acknowledges and reopens its window, and everything arrives
    gy_env_peer(0, PEER_SET_WINDOW, SHRINK_OPEN, 0, 0);
    gy_env_peer(0, PEER_DROP_TX_DATA, 0, 0, 0);
    gy_env_peer(0, PEER_SET_HOLD_ACKS, 0, 0, 0);
    gy_env_peer(0, PEER_SEND_PURE_ACK, 0, 0, 0);
    t0 = cycle;
    due_next = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
    deadline = (due_next > t0 ? due_next : t0) + shrink_late(4 * want0) + MS;
    while (gy_env_model_query(0, MODEL_TX_IN_FLIGHT) != 0 && cycle < deadline) wait_cycles(50);
    if (gy_env_model_query(0, MODEL_TX_IN_FLIGHT) != 0)
      fail($sformatf({"session 0: %0d bytes unacknowledged in cycle %0d, 1 ms past the timeout ",
                      "due in cycle %0d after the window reopened in cycle %0d"},
                     gy_env_model_query(0, MODEL_TX_IN_FLIGHT), cycle, due_next, t0));
    else
      $display("MEASURE %s reopen_to_delivered_cycles=%0d", run_name, cycle - t0);
    if (gy_env_peer_query(0, PEER_ORDERS) != SHRINK_ORDERS)
      fail($sformatf("venue received %0d orders of session 0, %0d sent",
                     gy_env_peer_query(0, PEER_ORDERS), SHRINK_ORDERS));
    if (gy_env_peer_query(1, PEER_ORDERS) != 1)
      fail($sformatf("venue received %0d orders of session 1, 1 sent",
                     gy_env_peer_query(1, PEER_ORDERS)));
    $display("MEASURE %s timeouts=%0d,%0d retransmissions=%0d,%0d", run_name,
             gy_env_model_query(0, MODEL_TX_TIMEOUTS), gy_env_model_query(1, MODEL_TX_TIMEOUTS),
             gy_env_model_query(0, MODEL_TX_RETRANSMITS),
             gy_env_model_query(1, MODEL_TX_RETRANSMITS));

    gy_env_peer(0, PEER_SET_AUTO_REPLY, 1, 0, 0);
    txf_on = 1'b0;
    for (int s = 0; s < 2; s++) begin
      quiesce(s);
      tx_expect_retransmit_counter(s);
      check_tcp_registers(s);
    end
    finish_test(SHRINK_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_shrink_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "rtx_shrink_window": t_rtx_shrink(1'b0);
      "rtx_shrink_ack":    t_rtx_shrink(1'b1);
      default:             found = 1'b0;
    endcase
  endtask
