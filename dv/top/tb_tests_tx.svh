// =============================================================================
// tb_tests_tx.svh : Transmit loss and recovery tests
// =============================================================================

  // ---- Helpers ---------------------------------------------------------------------

  localparam int unsigned TX_RTO_DEFAULT = 32'h0008_0001;
  let TX_MS = ms_cycles();

  task automatic tx_setup(input int s, input int port = 0,
                          input int unsigned rto_reg = TX_RTO_DEFAULT,
                          input int unsigned iss = 32'h1000_0000,
                          input int unsigned venue_iss = 32'h7000_0000);
    /*verilator no_inline_task*/
    logic [31:0] data;
    bit          ok;
    int          n = 0;
    note_session(s, port, 1'b0);
    configure_session(s, port, 1'b0, iss, venue_iss);
    if (rto_reg != TX_RTO_DEFAULT) begin
      csr_write(R_SHADOW_RTO, rto_reg);
      gy_env_tx_config(s, int'(rto_reg));
      csr_write(R_SHADOW_COMMIT, 32'(s) | 32'h8000_0000);
      do begin
        csr_read(R_SHADOW_COMMIT, data);
      end while (data[31] && ++n < 2000);
    end
    open_session(s, ok);
    if (!ok) finish_test("");
    quiesce(s);
  endtask

  // One order that may meet a busy port or a refusal
  task automatic tx_order(input int s, input longint unsigned clid, output ord_res_t res);
    /*verilator no_inline_task*/
    ord_req_t r;
    r = new_order(s, clid);
    r.expect_idle   = 1'b0;
    r.expect_status = -1;
    do_order(r, res);
  endtask

  // Waits until the engine's data of a session is acknowledged
  task automatic tx_drain(input int s, input longint limit);
    /*verilator no_inline_task*/
    longint t0 = cycle;
    while (gy_env_model_query(s, MODEL_TX_IN_FLIGHT) != 0) begin
      wait_cycles(50);
      if (cycle - t0 > limit) begin
        fail($sformatf("session %0d: %0d bytes still in flight after %0d cycles", s,
                       gy_env_model_query(s, MODEL_TX_IN_FLIGHT), limit));
        return;
      end
    end
  endtask

  task automatic tx_expect_model(input int s, input string what, input int query,
                                 input longint want);
    /*verilator no_inline_task*/
    longint seen = gy_env_model_query(s, query);
    if (seen != want) fail($sformatf("session %0d: %s %0d, expected %0d", s, what, seen, want));
  endtask

  task automatic tx_expect_retransmit_counter(input int s);
    /*verilator no_inline_task*/
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_expect(R_CNT_RETRANSMIT, 32'(gy_env_model_query(s, MODEL_TX_RETRANSMITS)));
  endtask

  // Sends orders back to back until one is refused or aborted for the send
  // limit, and returns how many were sent. No ACK comes back inside the
  // burst, so the count shows cwnd.
  task automatic tx_burst(input int s, input longint unsigned clid0, output int sent);
    /*verilator no_inline_task*/
    ord_res_t res;
    sent = 0;
    for (int i = 0; i < 60; i++) begin
      tx_order(s, clid0 + 64'(i), res);
      if (res.cause == int'(GY_REFUSE_SEND_LIMIT) || res.status == int'(GY_OSTAT_ABORT_SEND_LIMIT))
        return;
      if (res.cause != 0 || res.status != 0) begin
        fail($sformatf("session %0d burst order %0d: cause %0d status %0d", s, i, res.cause,
                       res.status));
        return;
      end
      sent++;
    end
    fail($sformatf("session %0d: 60 orders sent without reaching the send limit", s));
  endtask

  task automatic tx_report_timeout(input int s, input int k);
    /*verilator no_inline_task*/
    $display("MEASURE %s session%0d timeout%0d_cycles=%0d model=%0d srtt_us=%0d rttvar_us=%0d",
             run_name, s, k, gy_env_model_query(s, MODEL_TX_LAST_TIMEOUT),
             gy_env_model_query(s, MODEL_TX_TIMEOUT_WANT), gy_env_model_query(s, MODEL_TX_SRTT_US),
             gy_env_model_query(s, MODEL_TX_RTTVAR_US));
  endtask

  // Waits for the model to count the given number of timeouts
  task automatic tx_wait_timeouts(input int s, input int count, input longint limit);
    /*verilator no_inline_task*/
    longint t0 = cycle;
    int     seen = int'(gy_env_model_query(s, MODEL_TX_TIMEOUTS));
    while (gy_env_model_query(s, MODEL_TX_TIMEOUTS) < count) begin
      wait_cycles(100);
      if (gy_env_model_query(s, MODEL_TX_TIMEOUTS) > seen) begin
        seen = int'(gy_env_model_query(s, MODEL_TX_TIMEOUTS));
        tx_report_timeout(s, seen);
      end
      if (cycle - t0 > limit) begin
        fail($sformatf("session %0d: %0d timeouts of %0d after %0d cycles", s,
                       gy_env_model_query(s, MODEL_TX_TIMEOUTS), count, limit));
        return;
      end
    end
    if (seen < count) tx_report_timeout(s, count);
  endtask

  localparam string TX_ALLOW = {"retransmission,out-of-order,duplicate ack,dup ack,",
                                "acked segment,not captured,previous segment,spurious"};

  // ---- RTO with SRTT and RTTVAR and Karn's rule -----------------------------------------

  // The venue answers 230,000 cycles (589 us) late, so two timed orders lift
  // SRTT + 4 RTTVAR above the 1 ms floor. The venue then answers after 2,000
  // cycles, and one order of six is lost and recovered by fast
  // retransmission, which must give no RTT sample (Karn's rule). The next
  // loss must time out at the RTO of the slow samples. A sample taken from
  // the retransmitted order would bring the RTO down to the floor. The
  // doubling of the RTO is measured by top_small_tx_retry_limit.
  task automatic t_tx_rto();
    /*verilator no_inline_task*/
    ord_res_t res;
    longint   delay = 230000;
    longint   samples;
    longint   rto_us;
    max_cycles = 1_500_000;
    reset_and_wait();
    set_tick_step(64);
    delay = delay * longint'(GY_TICK_STEP_RESET) / longint'(tick_step);
    tx_setup(0);
    gy_env_peer(0, PEER_SET_RTO, 40_000_000, 0, 0);
    gy_env_peer(0, PEER_SET_DELAY, delay, 0, 0);
    for (int i = 0; i < 2; i++) begin
      tx_order(0, 64'd20000 + i, res);
      tx_drain(0, 3 * delay);
    end
    samples = gy_env_model_query(0, MODEL_TX_SAMPLES);
    rto_us  = gy_env_model_query(0, MODEL_TX_RTO_US);
    $display("MEASURE %s session0 rtt_samples=%0d srtt_us=%0d rttvar_us=%0d rto_us=%0d", run_name,
             samples, gy_env_model_query(0, MODEL_TX_SRTT_US),
             gy_env_model_query(0, MODEL_TX_RTTVAR_US), rto_us);
    if (rto_us <= 1000)
      fail("the model RTO did not rise above the 1 ms floor, so SRTT is not measured");

    // Karn's rule on a fast retransmission
    gy_env_peer(0, PEER_SET_DELAY, 2000, 0, 0);
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    for (int i = 0; i < 6; i++) tx_order(0, 64'd20010 + i, res);
    tx_drain(0, 40000);
    quiesce(0);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 1);
    tx_expect_model(0, "RTT samples", MODEL_TX_SAMPLES, samples);
    tx_expect_model(0, "RTO in us", MODEL_TX_RTO_US, rto_us);

    // timeout at the RTO of the slow samples
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    tx_order(0, 64'd20020, res);
    tx_wait_timeouts(0, 1, 3 * TX_MS);
    tx_drain(0, 40000);
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 1);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 1);
    if (gy_env_peer_query(0, PEER_ORDERS) != 9)
      fail($sformatf("venue received %0d orders, 9 sent", gy_env_peer_query(0, PEER_ORDERS)));
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    quiesce(0);
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask

  // ---- Fast retransmit and Reno recovery ------------------------------------------------

  // The venue answers 2,000 cycles late, so a burst of orders fills cwnd
  // before any ACK returns. The first burst shows the initial cwnd of four
  // SMSS. One order is lost inside the next five, the venue's duplicate ACKs
  // bring the fast retransmission, and the burst after recovery shows cwnd
  // deflated to ssthresh.
  task automatic t_tx_fast_rtx();
    /*verilator no_inline_task*/
    ord_res_t res;
    int       sent;
    longint   cwnd, ssthresh;
    longint   delay = 2000;
    reset_and_wait();
    tx_setup(0);
    gy_env_peer(0, PEER_SET_DELAY, delay, 0, 0);
    wait_cycles(int'(2 * delay));

    // initial cwnd
    cwnd = gy_env_model_query(0, MODEL_TX_CWND);
    tx_burst(0, 64'd30000, sent);
    $display("MEASURE %s first_burst_orders=%0d model_cwnd=%0d", run_name, sent, cwnd);
    // four SMSS at the SYN-ACK, grown in slow start by the 15-byte login
    if (cwnd != 4 * gy_env_model_query(0, MODEL_TX_SMSS) + 15)
      fail($sformatf("model cwnd %0d after the login, four SMSS and 15 bytes expected", cwnd));
    if (sent * 41 > cwnd || (sent + 1) * 41 <= cwnd)
      fail($sformatf("%0d orders of 41 bytes fit the initial cwnd of %0d bytes", sent, cwnd));
    tx_drain(0, 20 * delay);
    quiesce(0);

    // one loss, five orders behind it
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    for (int i = 0; i < 6; i++) tx_order(0, 64'd30100 + i, res);
    tx_drain(0, 20 * delay);
    quiesce(0);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 1);
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 0);
    ssthresh = gy_env_model_query(0, MODEL_TX_SSTHRESH);
    cwnd = gy_env_model_query(0, MODEL_TX_CWND);
    if (cwnd != ssthresh)
      fail($sformatf("model cwnd %0d after recovery, ssthresh %0d", cwnd, ssthresh));
    if (ssthresh != 2 * gy_env_model_query(0, MODEL_TX_SMSS))
      fail($sformatf("model ssthresh %0d, two SMSS expected for 246 bytes in flight", ssthresh));

    // cwnd deflated to ssthresh
    tx_burst(0, 64'd30200, sent);
    $display("MEASURE %s recovered_burst_orders=%0d model_cwnd=%0d model_ssthresh=%0d", run_name,
             sent, cwnd, ssthresh);
    if (sent * 41 > cwnd || (sent + 1) * 41 <= cwnd)
      fail($sformatf("%0d orders of 41 bytes fit after recovery, model cwnd %0d", sent, cwnd));
    tx_drain(0, 20 * delay);
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    quiesce(0);
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask

  // ---- Loss of a retransmission -----------------------------------------------------------

  // A fast retransmission is lost, so the RTO of 1 ms recovers the order.
  // A lost RTO retransmission and the doubled timeout after it are measured
  // by top_small_tx_retry_limit.
  task automatic t_tx_rtx_loss();
    /*verilator no_inline_task*/
    ord_res_t res;
    longint   delay = 2000;
    reset_and_wait();
    tx_setup(0);
    tx_order(0, 64'd40000, res);
    tx_drain(0, 20000);

    gy_env_peer(0, PEER_SET_DELAY, delay, 0, 0);
    wait_cycles(int'(2 * delay));
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    for (int i = 0; i < 5; i++) tx_order(0, 64'd40100 + i, res);
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 0, 0);
    tx_wait_timeouts(0, 1, 3 * TX_MS);
    tx_drain(0, 2 * TX_MS);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 1);
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 1);
    if (gy_env_peer_query(0, PEER_TX_DROPPED) != 2)
      fail($sformatf("venue lost %0d engine segments, 2 intended",
                     gy_env_peer_query(0, PEER_TX_DROPPED)));
    if (gy_env_peer_query(0, PEER_ORDERS) != 6)
      fail($sformatf("venue received %0d orders, 6 sent", gy_env_peer_query(0, PEER_ORDERS)));
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    quiesce(0);
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask

  // ---- Retry limit ------------------------------------------------------------------------

  // With a retry limit of one the second expiry, after the backed-off RTO
  // of 2 ms, resets the connection. The order in flight was never received,
  // so the login after the reopen reports it lost.
  task automatic t_tx_retry_limit();
    /*verilator no_inline_task*/
    ord_res_t    res;
    bit          ok;
    longint      rst_cycle = -1, rtx_cycle;
    logic [31:0] state;
    reset_and_wait();
    set_tick_step(64);
    tx_setup(0, 0, 32'h0001_0001);
    tx_order(0, 64'd50000, res);
    tx_drain(0, 20000);
    quiesce(0);

    gy_env_peer(0, PEER_DROP_TX_DATA, 1000, 0, 0);
    tx_order(0, 64'd50001, res);
    tx_wait_timeouts(0, 1, 2 * TX_MS);
    rtx_cycle = cycle;
    while (gy_env_peer_query(0, PEER_RST_RX) == 0 && cycle - rtx_cycle < 3 * TX_MS)
      @(posedge clk);
    if (gy_env_peer_query(0, PEER_RST_RX) == 0) fail("no RST after the retry limit");
    else rst_cycle = cycle;
    $display("MEASURE %s retransmissions=%0d rst_after_last_timeout_cycles=%0d rto_cycles=%0d",
             run_name, gy_env_model_query(0, MODEL_TX_RETRANSMITS), rst_cycle - rtx_cycle,
             2 * TX_MS);
    tx_expect_model(0, "timeouts", MODEL_TX_TIMEOUTS, 1);
    if (rst_cycle >= 0 && (rst_cycle - rtx_cycle < 2 * TX_MS - 4000 ||
                           rst_cycle - rtx_cycle > 2 * TX_MS + 4000))
      fail("RST not one backed-off RTO of 2 ms after the retransmission");
    wait_cycles(200);
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_SESSION_STATE, state);
    if (state[3:0] != 4'(GY_TCP_CLOSED) || state[8])
      fail($sformatf("session state %h after the retry limit", state));
    gy_env_set_live(0, 0);
    tx_expect_retransmit_counter(0);
    tx_order(0, 64'd50002, res);
    if (res.cause != int'(GY_REFUSE_SESSION))
      fail($sformatf("arm after the reset: cause %0d", res.cause));

    // reopen: the venue names order 50001 as its next, so it is lost
    gy_env_peer(0, PEER_DROP_TX_DATA, 0, 0, 0);
    open_session(0, ok);
    quiesce(0);
    tx_order(0, 64'd50003, res);
    if (res.status != 0) fail($sformatf("order after the reopen: status %0d", res.status));
    quiesce(0);
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",same ports"});
  endtask

  // ---- Random loss in both directions -----------------------------------------------------

  // Impairment rates per mille, the same in both directions
  localparam int TX_LOSS_PM    = 20;
  localparam int TX_DUP_PM     = 10;
  localparam int TX_REORDER_PM = 20;

  // Run size and watchdog of each build. The watchdog leaves room for the
  // open, the impaired phase and one timeout of the 1 ms minimum RTO.
  localparam int     TX_RANDOM_ORDERS_SMALL = 600;
  localparam int     TX_RANDOM_ORDERS_LARGE = 200;
  localparam int     TX_RANDOM_GAP_MAX      = 300;
  localparam longint TX_RANDOM_CYCLES_SMALL = 1_200_000;
  localparam longint TX_RANDOM_CYCLES_LARGE = 700_000;

  // Orders and venue messages run on every session while the venue loses,
  // duplicates and reorders the engine's segments and pure ACKs and its own
  // data. Once the impairments stop, each session that still has data in
  // flight gets up to three more orders, so that a loss at the tail of the
  // run is recovered by duplicate ACKs where cwnd allows rather than always
  // by a 1 ms timeout.
  task automatic tx_random_run(input int sessions, input int orders);
    /*verilator no_inline_task*/
    ord_res_t res;
    ord_req_t r;
    int       sent = 0, refused = 0, aborted = 0, tail = 0;
    longint   t0;
    bit       ok;
    reset_and_wait();

    // every session opens before the first waits for its delayed ACK
    for (int s = 0; s < sessions; s++) begin
      note_session(s, s % PORTS, 1'b0);
      configure_session(s, s % PORTS, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                        32'h7000_0000 + 32'(s) * 32'h0100_0000);
      open_session(s, ok);
      if (!ok) finish_test("");
    end
    for (int s = 0; s < sessions; s++) quiesce(s);
    gy_env_peer(0, PEER_SET_DELAY, 400, 0, 0);
    for (int s = 0; s < sessions; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 400);
    // The venue times out after 102 us, above the engine's delayed ACK of
    // at most 40 us plus two reply delays.
    gy_env_peer(0, PEER_SET_RTO, 40000, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, TX_LOSS_PM, TX_DUP_PM, TX_REORDER_PM);
    gy_env_peer(0, PEER_SET_TX_IMPAIR, TX_LOSS_PM, TX_DUP_PM, TX_REORDER_PM);
    t0 = cycle;

    // orders and venue traffic under loss
    for (int i = 0; sent + aborted < orders; i++) begin
      int s = i % sessions;
      r = new_order(s, 64'h0009_0000_0000 + 64'(i));
      r.expect_idle   = 1'b0;
      r.expect_status = -1;
      do_order(r, res);
      if (res.cause != 0) begin
        // refused in RTO recovery or at the send limit
        refused++;
        wait_cycles(200);
        if (refused > 20000) begin
          fail("arms refused for too long");
          break;
        end
      end else if (res.status != 0) begin
        aborted++;
      end else begin
        sent++;
        // a fill of every lot frees the order-table entry
        gy_env_peer(s, PEER_SEND_FILL_LEAVES, longint'(r.clid), longint'(r.qty), 0);
      end
      if (i % 8 == 0) venue_mix((i / 8) % sessions, 2);
      wait_cycles($urandom_range(TX_RANDOM_GAP_MAX));
    end
    $display("MEASURE %s impaired_phase_cycles=%0d", run_name, cycle - t0);
    gy_env_peer(0, PEER_SET_TX_IMPAIR, 0, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);

    // tail orders without loss, once the last ACKs are back
    wait_cycles(2000);
    for (int k = 0; k < 3; k++)
      for (int s = 0; s < sessions; s++) begin
        if (gy_env_model_query(s, MODEL_TX_IN_FLIGHT) == 0) continue;
        r = new_order(s, 64'h000A_0000_0000 + 64'(k * 64 + s));
        r.expect_idle   = 1'b0;
        r.expect_status = -1;
        do_order(r, res);
        tail++;
        if (res.cause != 0) refused++;
        else if (res.status != 0) aborted++;
        else begin
          sent++;
          gy_env_peer(s, PEER_SEND_FILL_LEAVES, longint'(r.clid), longint'(r.qty), 0);
        end
      end

    for (int s = 0; s < sessions; s++) begin
      tx_drain(s, 6 * TX_MS);
      quiesce(s, 1000000);
    end
    $display("MEASURE %s orders_sent=%0d refused=%0d aborted=%0d tail_orders=%0d cycles=%0d",
             run_name, sent, refused, aborted, tail, cycle - t0);
    for (int s = 0; s < sessions; s++) begin
      $display("MEASURE %s session%0d venue_orders=%0d engine_lost=%0d dup=%0d reordered=%0d",
               run_name, s, gy_env_peer_query(s, PEER_ORDERS), gy_env_peer_query(s, PEER_TX_DROPPED),
               gy_env_peer_query(s, PEER_TX_DUPLICATED), gy_env_peer_query(s, PEER_TX_REORDERED));
      $display("MEASURE %s session%0d venue_bytes=%0d venue_lost=%0d dup=%0d reordered=%0d",
               run_name, s, gy_env_model_query(s, MODEL_COMMITTED),
               gy_env_peer_query(s, PEER_RX_LOST), gy_env_peer_query(s, PEER_RX_DUPLICATED),
               gy_env_peer_query(s, PEER_RX_REORDERED));
      tx_expect_retransmit_counter(s);
      check_tcp_registers(s);
    end
    begin
      longint total = 0, lost_tx = 0, lost_rx = 0;
      for (int s = 0; s < sessions; s++) begin
        total   += gy_env_peer_query(s, PEER_ORDERS);
        lost_tx += gy_env_peer_query(s, PEER_TX_DROPPED);
        lost_rx += gy_env_peer_query(s, PEER_RX_LOST);
      end
      if (total != sent) fail($sformatf("venue received %0d orders, %0d sent", total, sent));
      // loss that never hit one direction
      if (lost_tx == 0) fail("the venue lost none of the engine's frames");
      if (lost_rx == 0) fail("none of the venue's data segments was lost");
    end
    // A duplicated one-byte venue segment at RCV.NXT - 1 reads as a keep-alive
    finish_test({TX_ALLOW, ",fast retransmission,keep-alive"});
  endtask

  task automatic t_tx_loss_random();
    /*verilator no_inline_task*/
    max_cycles = SMALL ? TX_RANDOM_CYCLES_SMALL : TX_RANDOM_CYCLES_LARGE;
    if (SMALL) tx_random_run(2, TX_RANDOM_ORDERS_SMALL);
    else tx_random_run(4, TX_RANDOM_ORDERS_LARGE);
  endtask

  // ---- RTO during a speculative send --------------------------------------------------------

  // The venue loses every new data segment and lets retransmissions through,
  // so the timer of the first lost order runs while more orders pile up in
  // flight. Across the model's expiry the orders form a chain: each is armed
  // in cycle F - 2 of the one before, the first cycle in which that one no
  // longer refuses it UNDECIDED, and its go comes at its own F - 2. Every
  // cycle from the first arm on then belongs to the send-limit checks of
  // one order, its arm check in cycle 1 or its go deadline check in F - 2.
  // The collapse of cwnd at the expiry therefore either aborts an undecided
  // order (ABORT_SEND_LIMIT) or falls on the one cycle between an order's
  // go deadline check and the next arm check, which sends that order and
  // refuses the next arm. The chain ends at the first refusal, which must be
  // SESSION. One pass is enough, because the chain needs the cwnd room of
  // about 8 links that only the first timeout leaves. The model checks every
  // committed order against the send limit of its decision, and the
  // environment checks the retransmitted bytes.
  task automatic t_tx_rto_spec();
    /*verilator no_inline_task*/
    localparam int PASSES = 1;
    localparam int LINKS  = 40;
    ord_req_t        r;
    ord_res_t        res;
    int              aborted_near = 0, bracketed = 0, refused = 0;
    longint unsigned filled[$];
    int unsigned     qty[$];
    reset_and_wait();
    set_tick_step(64);
    tx_setup(0);
    for (int k = 0; k < PASSES; k++) begin
      longint   due;
      longint   fcs_prev;
      int       clid = 60000 + 100 * k;
      int       last;
      ord_req_t chain_req[LINKS];
      ord_res_t chain_res[LINKS];
      bit       chain_done[LINKS];
      gy_env_peer(0, PEER_DROP_TX_NEW, 1, 0, 0);
      for (int i = 0; i < 6; i++) begin
        r = new_order(0, 64'(clid + i));
        r.expect_idle = 1'b0;
        do_order(r, res);
        filled.push_back(r.clid);
        qty.push_back(r.qty);
      end
      due = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
      if (due < 0) begin
        fail("no retransmission timer running in the model");
        break;
      end

      // chain across the expiry window, one tick early to the timer
      // latency late, with cwnd room for about 16 links
      for (int i = 0; i < LINKS; i++) begin
        chain_req[i] = new_order(0, 64'(clid + 10 + i));
        chain_req[i].expect_idle   = 1'b0;
        chain_req[i].expect_status = -1;
        chain_req[i].go_off        = -2;
        chain_done[i]              = 1'b0;
      end
      order_fcs_cycle[0] = -1;
      fcs_prev = -1;
      last = -1;
      wait_until(due - ms_cycles() / 1000 - 60);
      for (int i = 0; i < LINKS; i++) begin
        fork
          automatic int link = i;
          begin
            do_order(chain_req[link], chain_res[link]);
            chain_done[link] = 1'b1;
          end
        join_none
        last = i;
        // the next link waits for this one's FCS cycle, or ends the chain
        // at its refusal
        while (!chain_done[i] && order_fcs_cycle[0] == fcs_prev) @(posedge clk);
        if (order_fcs_cycle[0] == fcs_prev) break;
        fcs_prev = order_fcs_cycle[0];
        wait_until(fcs_prev - 2);
      end
      wait fork;

      // the chain must have no slip and must end at the expiry
      for (int i = 1; i <= last; i++)
        if (chain_res[i].cause == 0 || i == last) begin
          if (chain_res[i].arm_cycle != chain_res[i - 1].fcs_cycle - 2)
            fail($sformatf("pass %0d link %0d armed in %0d, F - 2 of the link before is %0d", k,
                           i, chain_res[i].arm_cycle, chain_res[i - 1].fcs_cycle - 2));
        end
      for (int i = 0; i <= last; i++)
        if (chain_res[i].cause == 0 && chain_res[i].status == 0) begin
          filled.push_back(chain_req[i].clid);
          qty.push_back(chain_req[i].qty);
        end
      if (last < 1 || chain_res[last].cause != int'(GY_REFUSE_SESSION)) begin
        fail($sformatf("pass %0d: chain of %0d links ended with cause %0d before the expiry", k,
                       last + 1, (last >= 0) ? chain_res[last].cause : -1));
      end else begin
        refused++;
        if (chain_res[last - 1].status == int'(GY_OSTAT_ABORT_SEND_LIMIT)) aborted_near++;
        else if (chain_res[last - 1].status == 0) bracketed++;
        else
          fail($sformatf("pass %0d: link %0d before the refusal ended with status %0d", k,
                         last - 1, chain_res[last - 1].status));
        for (int i = 0; i < last - 1; i++)
          if (chain_res[i].cause != 0 || chain_res[i].status != 0)
            fail($sformatf("pass %0d link %0d before the expiry: cause %0d status %0d", k, i,
                           chain_res[i].cause, chain_res[i].status));
        $display("MEASURE %s pass=%0d links=%0d model_due=%0d refused_arm=%0d last_go_check=%0d last_status=%0d",
                 run_name, k, last + 1, due, chain_res[last].arm_cycle,
                 chain_res[last - 1].fcs_cycle - 2, chain_res[last - 1].status);
      end

      gy_env_peer(0, PEER_DROP_TX_NEW, 0, 0, 0);
      tx_drain(0, 3 * TX_MS);
      quiesce(0);
      while (filled.size() > 0) begin
        gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(filled.pop_front()),
                    longint'(qty.pop_front()), 0);
      end
      // a timed order ends the backoff before the next pass
      tx_order(0, 64'(clid + 99), res);
      tx_drain(0, 20000);
      quiesce(0);
    end
    $display("MEASURE %s passes=%0d aborted_send_limit=%0d sent_then_refused=%0d refused_in_recovery=%0d timeouts=%0d",
             run_name, PASSES, aborted_near, bracketed, refused,
             gy_env_model_query(0, MODEL_TX_TIMEOUTS));
    if (refused != PASSES)
      fail($sformatf("arms refused in recovery in %0d of %0d passes", refused, PASSES));
    tx_expect_retransmit_counter(0);
    check_tcp_registers(0);
    finish_test(TX_ALLOW);
  endtask

  // ---- Abort in the last cycle with an ACK queued ------------------------------------------

  // A duplicate venue segment makes the engine queue an immediate ACK in the
  // cycles around the arm. The order is aborted in its last allowed cycle,
  // F - 2. The ACK that follows must carry the SND.NXT from before the order
  // (the environment checks every pure ACK) and the next order must take
  // that sequence number.
  task automatic t_tx_abort_ack();
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    int       aborts = 0;
    reset_and_wait();
    tx_setup(0);
    venue_mix(0, 4, 1'b0);
    quiesce(0);
    for (int k = 0; k < 24; k++) begin
      void'(gy_env_peer_range(0, 0, 16, 0));
      wait_cycles(k);
      r = new_order(0, 64'd70000 + k);
      r.expect_idle   = 1'b0;
      r.go_mode       = GO_FROM_FCS;
      r.go_off        = -2;
      r.abort         = 1'b1;
      r.expect_status = int'(GY_OSTAT_ABORT_STRATEGY);
      do_order(r, res);
      if (res.status == int'(GY_OSTAT_ABORT_STRATEGY)) aborts++;
      r = new_order(0, 64'd70100 + k);
      r.expect_idle = 1'b0;
      do_order(r, res);
      quiesce(0);
    end
    $display("MEASURE %s aborted_at_f_minus_2=%0d", run_name, aborts);
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_expect(R_CNT_ABORT, 32'(aborts));
    check_tcp_registers(0);
    check_tx_counters(0);
    finish_test({TX_ALLOW, ",keep-alive"});
  endtask

  // ---- Peer window closing while an order is armed -----------------------------------------

  // The venue closes its window in a heartbeat segment, and the arm of an
  // order is swept one cycle at a time across the cycle in which that
  // segment reaches the engine. The outcome moves from SENT through
  // ABORT_SEND_LIMIT (window closed between the arm check and the go
  // deadline) to a SEND_LIMIT refusal, and the model checks every sent
  // order against the window in force at its decision.
  task automatic t_tx_window_armed();
    /*verilator no_inline_task*/
    ord_res_t res;
    int       outcome[3];
    reset_and_wait();
    set_tick_step(64);
    tx_setup(0);
    outcome = '{0, 0, 0};
    for (int k = 0; k < 48; k++) begin
      gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      wait_cycles(k);
      tx_order(0, 64'd80000 + 64'(k), res);
      if (res.cause == int'(GY_REFUSE_SEND_LIMIT)) outcome[2]++;
      else if (res.status == int'(GY_OSTAT_ABORT_SEND_LIMIT)) outcome[1]++;
      else if (res.status == 0) outcome[0]++;
      else fail($sformatf("window pass %0d: cause %0d status %0d", k, res.cause, res.status));
      gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
      gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
      tx_drain(0, 20000);
      quiesce(0);
    end
    $display("MEASURE %s window_sweep sent=%0d aborted=%0d refused=%0d", run_name, outcome[0],
             outcome[1], outcome[2]);
    if (outcome[1] == 0) fail("no order aborted by the window that closed under it");
    if (outcome[2] == 0) fail("no arm refused for the closed window");
    check_tcp_registers(0);
    finish_test({TX_ALLOW, ",window full,zero window,zerowindow,completely full"});
  endtask

  // ---- Loss around the sequence wrap --------------------------------------------------------

  // Session 0 (port 0) loses the order that spans 2^32 and recovers it by
  // fast retransmission. Session 1 (port 1) loses the same order and
  // recovers it by the RTO. Both start their send sequence at 0xFFFF_FF00.
  task automatic t_tx_wrap_loss();
    /*verilator no_inline_task*/
    ord_res_t res;
    longint   delay = 2000;
    reset_and_wait();
    tx_setup(0, 0, TX_RTO_DEFAULT, 32'hFFFF_FF00, 32'hFFFF_FE80);
    tx_setup(1, PORTS - 1, TX_RTO_DEFAULT, 32'hFFFF_FF00, 32'hFFFF_FF80);
    gy_env_peer(0, PEER_SET_DELAY, delay, 0, 0);
    wait_cycles(int'(2 * delay));
    gy_env_peer(0, PEER_DROP_TX_DATA, 1, 5, 0);
    gy_env_peer(1, PEER_DROP_TX_DATA, 1, 5, 0);
    for (int i = 0; i < 5; i++) begin
      tx_order(0, 64'd90000 + i, res);
      tx_order(1, 64'd91000 + i, res);
    end
    tx_drain(0, 20 * delay);
    tx_drain(1, 20 * delay);
    // order 6 spans the wrap on both sessions
    tx_order(1, 64'd91005, res);
    for (int i = 5; i < 10; i++) tx_order(0, 64'd90000 + i, res);
    tx_drain(0, 20 * delay);
    tx_drain(1, 3 * TX_MS);
    tx_expect_model(0, "fast retransmissions", MODEL_TX_FAST_RTX, 1);
    tx_expect_model(1, "timeouts", MODEL_TX_TIMEOUTS, 1);
    gy_env_peer(0, PEER_SET_DELAY, 16, 0, 0);
    for (int s = 0; s < 2; s++) begin
      logic [31:0] nxt;
      quiesce(s);
      csr_write(R_SESSION_SELECT, 32'(s));
      csr_read(R_SND_NXT, nxt);
      if (nxt > 32'h0001_0000) fail($sformatf("session %0d: SND.NXT %h has not wrapped", s, nxt));
      tx_expect_retransmit_counter(s);
      check_tcp_registers(s);
    end
    finish_test({TX_ALLOW, ",fast retransmission"});
  endtask
