// =============================================================================
// tb_tests_plan.svh : Full set, session abort and close-race tests
// =============================================================================

  // ---- Helpers ---------------------------------------------------------------------

  localparam string PLAN_ALLOW = {"same ports,ACKed segment,not captured,retransmission,",
                                  "out-of-order,Previous segment,Dup"};

  // Cycle of the next terminate character on a receive port
  task automatic plan_rx_terminate(input int port, input longint limit, output longint at);
    /*verilator no_inline_task*/
    longint t0 = cycle;
    at = -1;
    while (cycle - t0 < limit) begin
      @(posedge clk);
      for (int lane = 0; lane < 8; lane++)
        if (xgmii_rx_ctrl[port][lane] && xgmii_rx_data[port][8*lane+:8] == GY_XGMII_TERM) begin
          at = cycle;
          return;
        end
    end
  endtask

  task automatic plan_expect_closed(input int s, input string what);
    /*verilator no_inline_task*/
    logic [31:0] state, una, nxt;
    session_state(s, state);
    if (state[3:0] != 4'(GY_TCP_CLOSED) || state[6:4] != 3'(GY_VEN_IDLE) || state[8])
      fail($sformatf("%s: state %h, CLOSED and IDLE expected", what, state));
    csr_read(R_SND_UNA, una);
    csr_read(R_SND_NXT, nxt);
    if (una !== nxt) fail($sformatf("%s: SND.UNA %h, SND.NXT %h after the close", what, una, nxt));
  endtask

  task automatic plan_session(input logic [31:0] close_ms);
    /*verilator no_inline_task*/
    bit ok;
    rst_session(close_ms, 32'h0);
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);
  endtask

  // ---- Full order-table set -----------------------------------------------------------

  // The set index is an XOR fold of the client order ID (Gauley-TOE
  // Architecture, section 6.3). The masks below cancel under folds of 7 and
  // 10 bits and under halving folds, so every ID of the group shares one set
  // whatever the fold width, and ID ^ 1 falls in another set.
  function automatic longint unsigned plan_same_set(input longint unsigned base, input int k);
    longint unsigned pattern = 64'h2_0481;
    longint unsigned mask    = pattern | (pattern << 32);
    longint unsigned id      = base;
    for (int bit_index = 0; bit_index < 3; bit_index++)
      if (k[bit_index]) id ^= mask << bit_index;
    return id;
  endfunction

  task automatic plan_arm(input longint unsigned clid, output ord_res_t res);
    /*verilator no_inline_task*/
    ord_req_t r;
    r = new_order(0, clid);
    r.expect_status = -1;
    do_order(r, res);
  endtask

  // Four live orders take the four ways of one set. A fifth ID of the set is
  // refused SET_FULL and an ID of another set is accepted. A fill of one
  // order frees its way, and the refused ID is then accepted.
  task automatic t_set_full();
    /*verilator no_inline_task*/
    localparam longint unsigned Base = 64'h0000_0000_0007_1000;
    ord_res_t res;
    max_cycles = 600_000;
    plan_session(32'h03E8_03E8);

    for (int k = 0; k < 4; k++) one_order(0, plan_same_set(Base, k));
    quiesce(0);

    plan_arm(plan_same_set(Base, 4), res);
    if (res.cause != int'(GY_REFUSE_SET_FULL))
      fail($sformatf("fifth ID of a full set: cause %0d, SET_FULL expected", res.cause));
    $display("MEASURE %s set_full fifth_cause=%0d", run_name, res.cause);

    one_order(0, Base ^ 64'd1);
    quiesce(0);

    gy_env_peer(0, PEER_SEND_FILL_LEAVES, longint'(plan_same_set(Base, 2)),
                longint'(100 + plan_same_set(Base, 2) % 900), 0);
    quiesce(0);
    one_order(0, plan_same_set(Base, 4));
    quiesce(0);
    finish_test(PLAN_ALLOW);
  endtask

  // ---- Abort by a venue RST -------------------------------------------------------------

  // The arm lands in the cycles before the RST's event retires, so cycles 1
  // and 2 still see the session logged in and the go check at F - 2 follows
  // the close (specification section 3.1, latest event t + 15 in the small
  // build). Go arrives in time, so ABORT_SESSION is the only abort.
  task automatic t_abort_session();
    /*verilator no_inline_task*/
    localparam int ArmAfterTerminate = 4;
    ord_req_t    r;
    ord_res_t    res;
    logic [31:0] aborts_before, aborts_after;
    longint      t, accepted;
    max_cycles = 600_000;
    plan_session(32'h03E8_03E8);
    one_order(0, 64'd71001);
    quiesce(0);
    csr_read(R_CNT_ABORT, aborts_before);
    accepted = gy_env_model_query(0, MODEL_RST_ACCEPTED);

    gy_env_peer(0, PEER_SEND_RST_AT, 0, RST_ACK | RST_CLOSE, 0);
    plan_rx_terminate(0, 2000, t);
    if (t < 0) begin
      fail("venue RST never on the receive port");
      finish_test(PLAN_ALLOW);
    end
    wait_until(t + ArmAfterTerminate);
    r = new_order(0, 64'd71002);
    r.expect_status = int'(GY_OSTAT_ABORT_SESSION);
    do_order(r, res);
    gy_env_set_live(0, 0);
    if (res.cause != 0)
      fail($sformatf("arm in cycle t + %0d refused with cause %0d", res.arm_cycle - t, res.cause));
    $display("MEASURE %s abort_session arm_minus_t=%0d go_check_minus_t=%0d status=%0d", run_name,
             res.arm_cycle - t, res.fcs_cycle - 2 - t, res.status);

    wait_cycles(RST_SETTLE);
    if (gy_env_model_query(0, MODEL_RST_ACCEPTED) != accepted + 1)
      fail("the model did not accept the venue RST");
    plan_expect_closed(0, "abort_session");
    csr_read(R_CNT_ABORT, aborts_after);
    if (aborts_after != aborts_before + 1)
      fail($sformatf("CNT_ABORT %0d before, %0d after", aborts_before, aborts_after));
    finish_test(PLAN_ALLOW);
  endtask

  // ---- FIN-WAIT-1 to TIME-WAIT ----------------------------------------------------------

  // The venue answers the engine's FIN with one segment holding its own FIN
  // and the ACK of the engine's. FIN-WAIT-2 is 1,000 ms long, so a stop in
  // it would be seen, and TIME-WAIT is 1 ms.
  task automatic t_fin_ack_close();
    /*verilator no_inline_task*/
    logic [31:0] state;
    int          states[$];
    longint      t0;
    max_cycles = 1_500_000;
    plan_session((32'd1 << 16) | 32'd1000);

    gy_env_peer(0, PEER_SET_FIN_WITH_ACK, 1, 0, 0);
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);

    csr_write(R_SESSION_SELECT, 32'd0);
    t0 = cycle;
    do begin
      csr_read(R_SESSION_STATE, state);
      if (states.size() == 0 || states[$] != int'(state[3:0])) states.push_back(int'(state[3:0]));
    end while (state[3:0] != 4'(GY_TCP_CLOSED) && cycle - t0 < 4 * SES_MS);
    gy_env_peer(0, PEER_SET_FIN_WITH_ACK, 0, 0, 0);

    $display("MEASURE %s fin_ack_close states=%p cycles=%0d", run_name, states, cycle - t0);
    if (states[0] == int'(GY_TCP_ESTABLISHED)) void'(states.pop_front());
    if (states.size() != 3 || states[0] != int'(GY_TCP_FIN_WAIT_1) ||
        states[1] != int'(GY_TCP_TIME_WAIT) || states[2] != int'(GY_TCP_CLOSED))
      fail($sformatf("TCP states %p, FIN-WAIT-1, TIME-WAIT, CLOSED expected", states));
    if (gy_env_peer_query(0, PEER_FIN_RCVD) == 0) fail("the venue never took the engine's FIN");
    plan_expect_closed(0, "fin_ack_close");
    finish_test(PLAN_ALLOW);
  endtask

  // ---- CLOSE-WAIT to CLOSED -------------------------------------------------------------

  // The venue sends FIN and RST back to back. An order armed just before
  // the FIN's event holds the port, and from its cycle 0 no lower-priority
  // frame is granted there (specification section 3.2), so the engine's FIN
  // waits and the RST retires in CLOSE-WAIT. Each pass arms at another
  // offset from the FIN's terminate. An accepted RST sends nothing, so a
  // pass in which SND.NXT did not step over a FIN closed from CLOSE-WAIT.
  task automatic t_close_wait_rst();
    /*verilator no_inline_task*/
    int          offsets[3] = '{6, 8, 10};
    int          without_fin = 0;
    ord_req_t    r;
    ord_res_t    res;
    logic [31:0] nxt_before, nxt_after;
    longint      t, accepted;
    max_cycles = 1_500_000;
    plan_session(32'h03E8_03E8);

    foreach (offsets[pass]) begin
      if (pass > 0) reopen(0);
      csr_write(R_SESSION_SELECT, 32'd0);
      csr_read(R_SND_NXT, nxt_before);
      accepted = gy_env_model_query(0, MODEL_RST_ACCEPTED);

      gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
      gy_env_peer(0, PEER_SEND_RST_AT, 0, RST_ACK | RST_CLOSE, 0);
      plan_rx_terminate(0, 2000, t);
      if (t < 0) begin
        fail("venue FIN never on the receive port");
        finish_test(PLAN_ALLOW);
      end
      wait_until(t + offsets[pass] - 1);
      r = new_order(0, 64'd72001 + 64'(pass));
      r.expect_status = -1;
      r.expect_idle   = 1'b0;
      r.check_frame   = 1'b0;
      do_order(r, res);
      gy_env_set_live(0, 0);
      gy_env_recon_disarm(0);

      wait_cycles(RST_SETTLE);
      if (gy_env_model_query(0, MODEL_RST_ACCEPTED) != accepted + 1)
        fail($sformatf("pass %0d: the model did not accept the venue RST", pass));
      plan_expect_closed(0, $sformatf("close_wait pass %0d", pass));
      csr_read(R_SND_NXT, nxt_after);
      $display("MEASURE %s close_wait pass %0d arm_minus_t=%0d cause=%0d status=%0d snd_nxt_step=%0d",
               run_name, pass, res.arm_cycle - t, res.cause, res.status, nxt_after - nxt_before);
      if (res.cause == 0 && res.status == int'(GY_OSTAT_SENT)) nxt_after -= 32'(msg_len(0));
      if (nxt_after == nxt_before) without_fin++;
      else if (nxt_after != nxt_before + 1)
        fail($sformatf("pass %0d: SND.NXT moved by %0d", pass, nxt_after - nxt_before));
    end
    if (without_fin == 0) fail("the engine sent its FIN ahead of the RST in every pass");
    finish_test(PLAN_ALLOW);
  endtask

  // ---- Session reset with an ACK behind an order ---------------------------------------

  // As close_wait_rst, with SESSION_CMD reset in place of the venue RST. The
  // venue's FIN asks for an ACK at once and the engine's own FIN follows it,
  // an order armed after the FIN's terminate holds the port, and the reset
  // command is written one cycle later in each pass, so that the close falls
  // before, inside and after the window from the grant to the commit of the
  // pure ACK and then of the FIN. A frame whose session closes in that window
  // ends with an error character (specification section 5.2), so a pass
  // kills the order and may kill one of the two, and the venue must never
  // see a frame of the session after its RST. At least one pass must meet a
  // window.
  task automatic t_close_cmd_ack();
    /*verilator no_inline_task*/
    localparam int Passes = 24;
    localparam int ArmAfterTerminate = 5;
    int          hits = 0;
    ord_req_t    r;
    ord_res_t    res;
    logic [31:0] killed_before, killed_after, rst_before;
    longint      t;
    max_cycles = 2_000_000;
    plan_session(32'h03E8_03E8);

    for (int pass = 0; pass < Passes; pass++) begin
      if (pass > 0) reopen(0);
      csr_read(R_PORT_BASE + 16'h20, killed_before);
      rst_before = 32'(gy_env_peer_query(0, PEER_RST_RX));

      gy_env_peer(0, PEER_SEND_FIN, 0, 0, 0);
      plan_rx_terminate(0, 2000, t);
      if (t < 0) begin
        fail("venue FIN never on the receive port");
        finish_test(PLAN_ALLOW);
      end
      wait_until(t + ArmAfterTerminate);
      r = new_order(0, 64'd73001 + 64'(pass));
      r.expect_status = -1;
      r.expect_idle   = 1'b0;
      r.check_frame   = 1'b0;
      fork
        do_order(r, res);
        begin
          wait_until(t + ArmAfterTerminate + 1 + pass);
          session_cmd(0, 3);
        end
      join
      gy_env_set_live(0, 0);
      gy_env_recon_disarm(0);

      wait_cycles(RST_SETTLE);
      plan_expect_closed(0, $sformatf("close_cmd_ack pass %0d", pass));
      if (32'(gy_env_peer_query(0, PEER_RST_RX)) == rst_before)
        fail($sformatf("pass %0d: no RST after the reset command", pass));
      csr_read(R_PORT_BASE + 16'h20, killed_after);
      $display("MEASURE %s close_cmd_ack pass %0d write_minus_t=%0d status=%0d killed=%0d", run_name,
               pass, ArmAfterTerminate + 1 + pass, res.status, killed_after - killed_before);
      if (killed_after - killed_before
          > 32'(res.start_cycle >= 0 && res.status != int'(GY_OSTAT_SENT))) hits++;
    end
    $display("MEASURE %s close_cmd_ack passes_with_a_killed_frame_of_the_closed_session=%0d",
             run_name, hits);
    if (hits == 0) fail("no pass closed the session between a grant and its commit");
    finish_test(PLAN_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_plan_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "set_full":       t_set_full();
      "abort_session":  t_abort_session();
      "fin_ack_close":  t_fin_ack_close();
      "close_wait_rst": t_close_wait_rst();
      "close_cmd_ack":  t_close_cmd_ack();
      default:          found = 1'b0;
    endcase
  endtask
