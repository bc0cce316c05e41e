// =============================================================================
// tb_tests_ackrace.svh : Venue answers right after the engine's frames
// =============================================================================

  // ---- Marks of live segments -----------------------------------------------------------

  // Cycle of each session's last commit and kill mark of a live segment on
  // the decoded stream
  longint ackrace_commit_at[64];
  longint ackrace_kill_at[64];

  always @(posedge clk) begin : ackrace_mark_watch
    if (rst_n && !finished)
      for (int p = 0; p < PORTS; p++)
        if (dec_tvalid[p] && dec_tlast[p] && !dec_tuser[p].drained) begin
          if (dec_tuser[p].commit) ackrace_commit_at[dec_tuser[p].session] = cycle;
          if (dec_tuser[p].kill) ackrace_kill_at[dec_tuser[p].session] = cycle;
        end
  end

  // ---- Helpers ----------------------------------------------------------------------------

  // Answers from t + 1 to t + 12. Up to t + 2 every arm wait up to 27
  // cycles is tried with the heartbeat in both lanes, and beyond that every
  // fourth wait with the lanes taken in turn. Orders behind another
  // session's order are answered up to t + 3.
  localparam int    ACKRACE_TICK        = 1024;
  localparam int    ACKRACE_GAP_MAX     = 12;
  localparam int    ACKRACE_FINE        = 2;
  localparam int    ACKRACE_ARM_MAX     = 27;
  localparam int    ACKRACE_COARSE      = 4;
  localparam int    ACKRACE_BEHIND_MAX  = 3;
  localparam int    ACKRACE_BEHIND_ARM  = 10;
  // The engine's ACK, immediate or delayed by at most 40 us (123 cycles at
  // this tick step), reaches the venue within this many cycles of a terminate
  localparam int    ACKRACE_ACK_WAIT    = 300;
  // The minimum RTO of 1 ms with the timer latency of either build
  localparam int    ACKRACE_RTO_MAX     = 8000;
  localparam int    ACKRACE_PEER_EST    = 2;
  localparam string ACKRACE_ALLOW       = {RX_ALLOW, ",dup ack,previous segment"};

  int              ackrace_cases;
  int              ackrace_failed;
  int              ackrace_offsets[int];
  longint unsigned ackrace_clid = 64'd50000;

  function automatic int ackrace_step(input int k);
    return k > ACKRACE_FINE ? ACKRACE_COARSE : 1;
  endfunction

  // Latest start of a timeout's retransmission after the timer start, as
  // the model allows it
  function automatic longint ackrace_rto_late(input int s);
    longint want = gy_env_model_query(s, MODEL_TX_RTO_US) * GY_TICK_PERIOD / tick_step;
    return want + 8 * GY_TICK_PERIOD / tick_step + want / 100 + (SMALL ? 76 : 1842) + 64;
  endfunction

  // Sessions 0 to sessions - 1 logged in, on port 0 up to session port1_from
  // - 1 and on the last port from there. The venue sends each message in one
  // segment, retransmits nothing by itself within a test and makes no fast
  // retransmission, so every venue segment is the test's own.
  task automatic ackrace_open(input int sessions, input int port1_from = 64);
    /*verilator no_inline_task*/
    int port;
    reset_and_wait();
    set_tick_step(ACKRACE_TICK);
    gy_env_peer(0, PEER_SET_RTO, 10_000_000, 0, 0);
    for (int s = 0; s < sessions; s++) begin
      port = s >= port1_from ? PORTS - 1 : 0;
      rx_viss[s] = 32'h7000_0000 + 32'(s) * 32'h0100_0000;
      note_session(s, port, 1'b0);
      setup_session(s, port, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000, rx_viss[s]);
      gy_env_peer(s, PEER_SET_FAST_RTX, 0, 0, 0);
      gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1460, 1460);
      ackrace_commit_at[s] = -1;
      ackrace_kill_at[s] = -1;
    end
    for (int s = 0; s < sessions; s++) quiesce(s);
  endtask

  // A new order of session s that the venue acknowledges, so that it is live
  task automatic ackrace_live_order(input int s, output longint unsigned clid);
    /*verilator no_inline_task*/
    ord_req_t r;
    ord_res_t res;
    clid = ackrace_clid++;
    r = new_order(s, clid);
    r.expect_idle = 1'b0;
    do_order(r, res);
    if (res.cause != 0 || res.status != 0)
      fail($sformatf("session %0d clid %0d: live order refused %0d or ended %0d", s, clid,
                     res.cause, res.status));
    quiesce(s);
  endtask

  // The venue fills an order whole, so that its table entry is freed
  task automatic ackrace_fill(input int s, input ord_req_t r);
    /*verilator no_inline_task*/
    gy_env_peer(s, PEER_SEND_FILL_LEAVES, longint'(r.clid), longint'(r.qty), 0);
    quiesce(s);
  endtask

  task automatic ackrace_note(input bit bad, input int offset);
    /*verilator no_inline_task*/
    ackrace_cases++;
    if (bad) begin
      ackrace_failed++;
      if (ackrace_offsets.exists(offset)) ackrace_offsets[offset]++;
      else ackrace_offsets[offset] = 1;
    end
  endtask

  task automatic ackrace_summary(input string label);
    /*verilator no_inline_task*/
    string offsets = "";
    foreach (ackrace_offsets[k]) offsets = {offsets, $sformatf(" t+%0d:%0d", k, ackrace_offsets[k])};
    $display("MEASURE %s %s cases=%0d failed=%0d failed_by_answer_start%s", run_name, label,
             ackrace_cases, ackrace_failed, offsets == "" ? " none" : offsets);
  endtask

  // ---- One order answered at a fixed distance ---------------------------------------------

  typedef struct {
    string    label;
    int       other;         // session that gets a HEARTBEAT too, or -1
    bit       other_first;   // its HEARTBEAT goes ahead of the order's session's
    int       arm_wait;      // cycles from the HEARTBEAT to the first arm, negative when it follows
    bit       ahead;         // ahead_order is armed first, so that the order waits for the port
    ord_req_t ahead_order;
    int       k;             // answer start from the order frame's terminate
    bit       hb_lane4;      // the order session's HEARTBEAT starts in lane 4
    bit       answer_lane4;
    int       ack_off;       // Ack of the answer less the order's end
  } ackrace_cfg_t;

  function automatic ackrace_cfg_t ackrace_cfg(input string label, input int k,
                                               input int arm_wait);
    ackrace_cfg_t c;
    c.label        = label;
    c.other        = -1;
    c.other_first  = 1'b0;
    c.arm_wait     = arm_wait;
    c.ahead        = 1'b0;
    c.k            = k;
    c.hb_lane4     = 1'b0;
    c.answer_lane4 = 1'b0;
    c.ack_off      = 0;
    return c;
  endfunction

  // The venue sends a HEARTBEAT at RCV.NXT to the order's session (and to
  // c.other), and the strategy arms order r c.arm_wait cycles later, behind
  // c.ahead_order when c.ahead is set. The venue answers r's frame with its
  // reply and the ACK flag, c.k cycles after the frame's terminate, with an
  // Ack c.ack_off above the order's end. Returns whether a check failed and
  // the answer's start from the terminate.
  task automatic ackrace_case(input ackrace_cfg_t c, input ord_req_t r, output bit bad,
                              output int offset);
    /*verilator no_inline_task*/
    int          s = r.session;
    ord_res_t    res, ahead_res;
    longint      start_prev = gy_env_peer_query(s, PEER_SEG_START_AT);
    longint      answers = gy_env_peer_query(s, PEER_ANSWERS);
    longint      rtx0 = gy_env_peer_query(s, PEER_RTX_SEGS);
    longint      hb_start = -1, t_end, ans_start, ans_term = -1, rtx_at = -1, deadline;
    longint      commit_at, kill_at, una_at = -1;
    int unsigned ans_seq, order_end;
    int          ans_len, off;
    logic [31:0] una;
    longint      acks_at_term;
    string       what, where, other = "", ahead = "";

    bad = 1'b0;
    offset = -1;
    if (c.other >= 0 && c.other_first)
      other = $sformatf(" heartbeat of session %0d first", c.other);
    else if (c.other >= 0)
      other = $sformatf(" heartbeat of session %0d next", c.other);
    if (c.ahead) begin
      if (c.ahead_order.tpl == 1) ahead = "CANCEL";
      else if (c.ahead_order.tpl == 2) ahead = "REPLACE";
      else ahead = "NEW_ORDER";
      ahead = $sformatf(" behind a %s of session %0d", ahead, c.ahead_order.session);
    end
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, c.hb_lane4 ? 1000 : 0);
    ackrace_commit_at[s] = -1;
    ackrace_kill_at[s] = -1;
    gy_env_peer(s, PEER_ANSWER_NEXT, c.k, c.ack_off, 0);
    // the order ahead is answered after the order under test
    if (c.ahead) gy_env_peer(c.ahead_order.session, PEER_ANSWER_NEXT, 80, 0, 0);
    fork
      begin
        if (c.arm_wait < 0) wait_cycles(-c.arm_wait);
        if (c.other >= 0 && c.other_first) begin
          gy_env_peer(c.other, PEER_SEND_HEARTBEAT, 0, 0, 0);
          @(posedge clk);
        end
        gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
        if (c.other >= 0 && !c.other_first) gy_env_peer(c.other, PEER_SEND_HEARTBEAT, 0, 0, 0);
      end
      begin
        if (c.arm_wait > 0) wait_cycles(c.arm_wait);
        if (c.ahead) begin
          fork
            do_order(c.ahead_order, ahead_res);
          join_none
          // The order is armed once the order ahead has started, which the
          // model learns from ord_start, so that it expects no PORT_BUSY
          // refusal.
          for (int n = 0; n < 100; n++) begin
            @(posedge clk);
            if (ord_start_valid && ord_start.session == 6'(c.ahead_order.session)) break;
          end
        end
        do_order(r, res);
        if (c.ahead) wait fork;
      end
      begin
        for (int n = 0; n < 200 && hb_start < 0; n++) begin
          @(posedge clk);
          if (gy_env_peer_query(s, PEER_SEG_START_AT) != start_prev)
            hb_start = gy_env_peer_query(s, PEER_SEG_START_AT);
        end
        gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, c.answer_lane4 ? 1000 : 0);
      end
    join
    what = $sformatf("%s k=%0d arm_wait=%0d heartbeat lane %0d answer lane %0d%s%s ack_off=%0d",
                     c.label, c.k, c.arm_wait, c.hb_lane4 ? 4 : 0, c.answer_lane4 ? 4 : 0,
                     other, ahead, c.ack_off);
    if (res.cause != 0 || res.status != 0 || gy_env_peer_query(s, PEER_ANSWERS) == answers ||
        (c.ahead && (ahead_res.cause != 0 || ahead_res.status != 0))) begin
      fail($sformatf("%s: order refused %0d or ended %0d, or not answered", what, res.cause,
                     res.status));
      bad = 1'b1;
      quiesce(s);
      return;
    end

    // the answer on xgmii_rx
    t_end = gy_env_peer_query(s, PEER_ANSWER_FROM);
    ans_seq = 32'(gy_env_peer_query(s, PEER_ANSWER_SEQ));
    ans_len = int'(gy_env_peer_query(s, PEER_ANSWER_LEN));
    order_end = 32'(gy_env_peer_query(s, PEER_RCV_NXT));
    off = rx_off_of(s, ans_seq);
    for (int n = 0; n < 400 && ans_term < 0; n++) begin
      ans_term = gy_env_peer_query(s, PEER_ANSWER_TERM);
      if (ans_term < 0) @(posedge clk);
    end
    if (ans_term < 0) begin
      fail($sformatf("%s: the answer to the frame ending in cycle %0d never reached xgmii_rx",
                     what, t_end));
      bad = 1'b1;
      quiesce(s);
      return;
    end
    ans_start = gy_env_peer_query(s, PEER_ANSWER_START);
    offset = int'(ans_start - t_end);
    where = $sformatf({"arm %0d, order start %0d lane %0d F %0d terminate t %0d, heartbeat ",
                       "start %0d (arm %s%0d), answer [%h,+%0d) Ack %h start %0d (t+%0d) ",
                       "terminate %0d"},
                      res.arm_cycle, res.start_cycle, res.lane4 * 4, res.fcs_cycle, t_end,
                      hb_start, hb_start >= res.arm_cycle ? "+" : "-",
                      hb_start >= res.arm_cycle ? hb_start - res.arm_cycle
                                                : res.arm_cycle - hb_start,
                      ans_seq, ans_len, order_end + 32'(c.ack_off), ans_start, offset, ans_term);

    // stream mark within 8 cycles of the terminate (section 4.2), then the
    // engine's ACK and SND.UNA
    acks_at_term = gy_env_peer_query(s, PEER_ENG_ACKS);
    wait_until(ans_term + 9);
    commit_at = ackrace_commit_at[s] > ans_term ? ackrace_commit_at[s] : -1;
    kill_at = ackrace_kill_at[s] > ans_term ? ackrace_kill_at[s] : -1;
    while (cycle < ans_term + ACKRACE_ACK_WAIT) begin
      @(posedge clk);
      if (una_at < 0 && int'(32'(gy_env_peer_query(s, PEER_SND_UNA)) - ans_seq) > 0) una_at = cycle;
    end
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_SND_UNA, una);

    if (c.ack_off == 0) begin
      if (commit_at < 0) begin
        bad = 1'b1;
        fail($sformatf({"%s: %s. Expected the answer delivered with its commit mark by cycle ",
                        "%0d (RFC 9293 3.10.7.4, SEG.ACK = SND.NXT), seen %s"}, what, where,
                       ans_term + 8, kill_at >= 0 ? $sformatf("a kill mark in cycle %0d", kill_at)
                                                  : "no mark and no byte delivered"));
      end
      if (32'(gy_env_peer_query(s, PEER_SND_UNA)) != ans_seq + 32'(ans_len)) begin
        bad = 1'b1;
        fail($sformatf({"%s: expected RCV.NXT %h acknowledged to the venue by cycle %0d, ",
                        "seen the engine's ACK at %h"}, what, ans_seq + 32'(ans_len),
                       ans_term + ACKRACE_ACK_WAIT, 32'(gy_env_peer_query(s, PEER_SND_UNA))));
      end
      if (una != order_end) begin
        bad = 1'b1;
        fail($sformatf("%s: expected SESSION_SND_UNA %h (the order's end) in cycle %0d, seen %h",
                       what, order_end, cycle, una));
      end

      // no retransmission of the order at its timeout
      deadline = res.start_cycle + ackrace_rto_late(s);
      if (deadline > res.start_cycle + ACKRACE_RTO_MAX) begin
        fail($sformatf("%s: model RTO %0d us, longer than this test waits", what,
                       gy_env_model_query(s, MODEL_TX_RTO_US)));
        deadline = res.start_cycle + ACKRACE_RTO_MAX;
      end
      while (cycle < deadline) begin
        @(posedge clk);
        if (rtx_at < 0 && gy_env_peer_query(s, PEER_RTX_SEGS) != rtx0) rtx_at = cycle;
      end
      if (rtx_at >= 0) begin
        bad = 1'b1;
        fail($sformatf("%s: expected no retransmission of the order, seen one in cycle %0d",
                       what, rtx_at));
      end
      if (bad && commit_at < 0) begin
        if (gy_env_peer_range(s, off, ans_len, SEG_GOOD) != ans_len)
          fail($sformatf("%s: venue could not send the answer again", what));
        wait_cycles(RX_SETTLE);
      end
    end else begin
      if (commit_at >= 0 || gy_env_model_query(s, MODEL_COMMITTED) != off) begin
        bad = 1'b1;
        fail($sformatf({"%s: %s. Expected the answer dropped (SEG.ACK above SND.NXT), seen ",
                        "%0d of its bytes committed, commit mark in cycle %0d"}, what, where,
                       gy_env_model_query(s, MODEL_COMMITTED) - off, commit_at));
      end
      if (32'(gy_env_peer_query(s, PEER_SND_UNA)) != ans_seq || una_at >= 0 ||
          gy_env_peer_query(s, PEER_ENG_ACKS) == acks_at_term) begin
        bad = 1'b1;
        fail($sformatf({"%s: expected an ACK of RCV.NXT %h after the answer, seen %0d ACKs, ",
                        "the last at %h, moved in cycle %0d"}, what, ans_seq,
                       gy_env_peer_query(s, PEER_ENG_ACKS) - acks_at_term,
                       32'(gy_env_peer_query(s, PEER_SND_UNA)), una_at));
      end
      if (gy_env_peer_range(s, off, ans_len, SEG_GOOD) != ans_len)
        fail($sformatf("%s: venue could not send the answer again", what));
      wait_cycles(RX_SETTLE);
      if (gy_env_model_query(s, MODEL_COMMITTED) != off + ans_len) begin
        bad = 1'b1;
        fail($sformatf("%s: the answer sent again with a good Ack delivered %0d of %0d bytes",
                       what, gy_env_model_query(s, MODEL_COMMITTED) - off, ans_len));
      end
    end
    $display("ACKRACE %s: %s: %s", what, where, bad ? "FAILED" : "ok");
    quiesce(s);
    if (c.other >= 0) quiesce(c.other);
    if (c.ahead) quiesce(c.ahead_order.session);
  endtask

  // ---- Cancel answered right after its frame ----------------------------------------------

  // Session 0 holds a live order. The venue sends a HEARTBEAT, the strategy
  // arms a CANCEL of the live order a few cycles later, and the venue's
  // CANCEL_ACK acknowledges the cancel from 1 to 12 cycles after the cancel's
  // frame ends. RFC 9293, section 3.10.7.4, accepts SEG.ACK = SND.NXT, so
  // every answer must be delivered and must move SND.UNA to the cancel's end.
  task automatic t_ack_race_cancel();
    /*verilator no_inline_task*/
    longint unsigned live;
    ackrace_cfg_t    c;
    ord_req_t        r;
    bit              bad;
    int              offset;
    max_cycles = 6_000_000;
    ackrace_open(1);
    for (int k = 1; k <= ACKRACE_GAP_MAX; k++)
      for (int wait_arm = 0; wait_arm <= ACKRACE_ARM_MAX; wait_arm += ackrace_step(k))
        for (int lane = 0; lane < 2; lane++) begin
          if (k > ACKRACE_FINE && lane != (wait_arm / ACKRACE_COARSE + k) % 2) continue;
          ackrace_live_order(0, live);
          r = new_order(0, ackrace_clid++, 1);
          r.orig = live;
          r.expect_idle = 1'b0;
          c = ackrace_cfg("cancel", k, wait_arm);
          c.hb_lane4 = 1'(lane);
          c.answer_lane4 = 1'(k > ACKRACE_FINE && lane);
          ackrace_case(c, r, bad, offset);
          ackrace_note(bad, offset);
        end
    ackrace_summary("cancel");
    check_tcp_registers(0);
    finish_test(ACKRACE_ALLOW);
  endtask

  // ---- Order answered right after its frame, another session in flight --------------------

  // Sessions 0 and 1 share port 0. The venue sends a HEARTBEAT to both, so
  // that session 1's segment and commit events are queued while session 0's
  // new order commits, and the venue's ACK of the order answers its frame
  // from 1 to 12 cycles after it ends. In a second sweep session 1 arms a
  // CANCEL or a REPLACE of one of its live orders first, and session 0's
  // order waits for the port behind it, so that it starts in lane 0 or 4
  // after the frame ahead and its commit follows session 1's.
  task automatic t_ack_race_order();
    /*verilator no_inline_task*/
    longint unsigned live;
    ackrace_cfg_t    c;
    ord_req_t        r;
    bit              bad;
    int              offset;
    max_cycles = 8_000_000;
    ackrace_open(2);
    for (int k = 1; k <= ACKRACE_GAP_MAX; k++)
      for (int wait_arm = 0; wait_arm <= ACKRACE_ARM_MAX; wait_arm += ackrace_step(k))
        for (int first = 0; first < 2; first++) begin
          if (k > ACKRACE_FINE && first != (wait_arm / ACKRACE_COARSE + k) % 2) continue;
          r = new_order(0, ackrace_clid++);
          r.expect_idle = 1'b0;
          c = ackrace_cfg("order", k, wait_arm);
          c.other = 1;
          c.other_first = 1'(first);
          c.hb_lane4 = 1'(wait_arm % 2);
          c.answer_lane4 = 1'(k > ACKRACE_FINE && wait_arm % 2);
          ackrace_case(c, r, bad, offset);
          ackrace_note(bad, offset);
          ackrace_fill(0, r);
        end
    for (int k = 1; k <= ACKRACE_BEHIND_MAX; k++)
      for (int wait_arm = -ACKRACE_BEHIND_ARM; wait_arm <= ACKRACE_BEHIND_ARM; wait_arm++)
        for (int tpl = 1; tpl <= 2; tpl++) begin
          ackrace_live_order(1, live);
          r = new_order(0, ackrace_clid++);
          r.expect_idle = 1'b0;
          c = ackrace_cfg("order", k, wait_arm);
          c.other = 1;
          c.ahead = 1'b1;
          c.ahead_order = new_order(1, ackrace_clid++, tpl);
          c.ahead_order.orig = live;
          c.ahead_order.expect_idle = 1'b0;
          c.hb_lane4 = 1'(wait_arm % 2 != 0);
          ackrace_case(c, r, bad, offset);
          ackrace_note(bad, offset);
          ackrace_fill(0, r);
          if (tpl == 2) ackrace_fill(1, c.ahead_order);
        end
    ackrace_summary("order");
    check_tcp_registers(0);
    check_tcp_registers(1);
    finish_test(ACKRACE_ALLOW);
  endtask

  // ---- SYN-ACK right after the SYN -------------------------------------------------------

  // Cycles from the open command to the end of the SYN on an idle port
  longint ackrace_syn_latency = -1;

  task automatic ackrace_reset(input int s, input string what);
    /*verilator no_inline_task*/
    logic [31:0] state;
    session_cmd(s, 3);
    gy_env_set_live(s, 0);
    gy_env_recon_disarm(s);
    wait_cycles(RST_SETTLE);
    session_state(s, state);
    if (state[3:0] != 4'(GY_TCP_CLOSED))
      fail($sformatf("%s: state %h after the session reset", what, state));
  endtask

  // Session 0 is reset by SESSION_CMD and opened again. The venue answers the
  // SYN k cycles after its frame ends with SEG.ACK = ISS + 1, which SYN-SENT
  // must take (specification section 4.6), so the engine's ACK of it, with
  // the SYN-ACK's SEQ + 1, reaches the venue at once and no SYN is sent
  // again. With load set, sessions 1 to load get one HEARTBEAT each, sent
  // push cycles after the open command (before it when negative), so that
  // their segment and commit events meet the SYN's commit.
  task automatic ackrace_synack_case(input int k, input bit lane4, input int load,
                                     input int push, output bit bad, output int offset);
    /*verilator no_inline_task*/
    logic [31:0] state;
    bit          ok;
    longint      syns = gy_env_peer_query(0, PEER_SYNS);
    longint      answers = gy_env_peer_query(0, PEER_ANSWERS);
    longint      t_cmd, t_end = -1, sa_start = -1, sa_term = -1, est_at = -1, limit;
    longint      load_start = -1;
    string       what = $sformatf("synack k=%0d lane %0d", k, lane4 ? 4 : 0);

    bad = 1'b0;
    offset = -1;
    if (load > 0) what = $sformatf("%s, HEARTBEAT to sessions 1 to %0d %0d cycles after the open",
                                   what, load, push);
    ackrace_reset(0, what);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, lane4 ? 1000 : 0);
    gy_env_peer(0, PEER_ANSWER_NEXT, k, 0, 0);
    t_cmd = cycle + (load > 0 && push < 0 ? -push : 0);
    limit = cycle + 40000;
    fork
      begin
        wait_until(t_cmd);
        open_session(0, ok);
      end
      begin
        while (cycle < limit && est_at < 0) begin
          if (t_end < 0 && gy_env_peer_query(0, PEER_ANSWERS) != answers)
            t_end = gy_env_peer_query(0, PEER_ANSWER_FROM);
          if (t_end >= 0 && sa_term < 0) begin
            sa_start = gy_env_peer_query(0, PEER_ANSWER_START);
            sa_term = gy_env_peer_query(0, PEER_ANSWER_TERM);
          end
          if (sa_term >= 0 && gy_env_peer_query(0, PEER_TCP_STATE) == ACKRACE_PEER_EST)
            est_at = cycle;
          @(posedge clk);
        end
      end
      if (load > 0) begin
        longint prev = gy_env_peer_query(1, PEER_SEG_START_AT);
        wait_until(t_cmd + push);
        for (int l = 1; l <= load; l++) gy_env_peer(l, PEER_SEND_HEARTBEAT, 0, 0, 0);
        for (int n = 0; n < 100 && load_start < 0; n++) begin
          @(posedge clk);
          if (gy_env_peer_query(1, PEER_SEG_START_AT) != prev)
            load_start = gy_env_peer_query(1, PEER_SEG_START_AT);
        end
      end
    join
    if (!ok) fail($sformatf("%s: session not logged in", what));
    if (sa_term < 0) begin
      bad = 1'b1;
      fail($sformatf("%s: no SYN-ACK answered the SYN", what));
      return;
    end
    if (load == 0 && ackrace_syn_latency < 0) ackrace_syn_latency = t_end - t_cmd;
    offset = int'(sa_start - t_end);
    if (load > 0)
      what = $sformatf("%s (session 1's HEARTBEAT starts at SYN end %s%0d)", what,
                       load_start >= t_end ? "+" : "-",
                       load_start >= t_end ? load_start - t_end : t_end - load_start);
    if (est_at < 0 || est_at > sa_term + ACKRACE_ACK_WAIT ||
        gy_env_peer_query(0, PEER_SYNS) != syns + 1) begin
      bad = 1'b1;
      session_state(0, state);
      fail($sformatf({"%s: SYN ends in cycle %0d, SYN-ACK SEQ %h with SEG.ACK = ISS + 1 starts in ",
                      "cycle %0d (t+%0d) and ends in %0d. Expected it taken and acknowledged with ",
                      "Ack %h by cycle %0d and one SYN, seen %s after %0d SYNs, the engine's last ",
                      "Ack %h and SESSION_STATE %h"}, what, t_end, rx_viss[0], sa_start, offset,
                     sa_term, rx_viss[0] + 32'd1, sa_term + ACKRACE_ACK_WAIT,
                     est_at < 0 ? "no ACK of it at the venue"
                                : $sformatf("the venue's connection established in cycle %0d", est_at),
                     gy_env_peer_query(0, PEER_SYNS) - syns,
                     32'(gy_env_peer_query(0, PEER_ENG_ACK_FIELD)), state[9:0]));
    end
    $display("ACKRACE %s: SYN end %0d, SYN-ACK start %0d (t+%0d) terminate %0d, venue established %0d: %s",
             what, t_end, sa_start, offset, sa_term, est_at, bad ? "FAILED" : "ok");
    // a session left broken is reset by the next case
    if (!bad) quiesce(0);
    for (int l = 1; l <= load; l++) quiesce(l);
  endtask

  // Without load every answer from t + 1 to t + 12 in both lanes. Then
  // answers at t + 1 and t + 2 with the other sessions' HEARTBEATs (session 1
  // on port 0 and, in the large build, session 2 on port 1) starting from
  // 30 to 10 cycles before the SYN's end.
  task automatic t_ack_race_synack();
    /*verilator no_inline_task*/
    int load = PORTS > 1 ? 2 : 1;
    bit bad;
    int offset;
    max_cycles = 4_000_000;
    ackrace_open(load + 1, 2);
    for (int k = 1; k <= ACKRACE_GAP_MAX; k++)
      for (int lane = 0; lane < 2; lane++) begin
        ackrace_synack_case(k, 1'(lane), 0, 0, bad, offset);
        ackrace_note(bad, offset);
      end
    // a HEARTBEAT starts about 17 cycles after it is sent
    for (int k = 1; k <= 2; k++)
      for (int lead = 30; lead >= 10; lead--) begin
        ackrace_synack_case(k, 1'(lead % 2), load, int'(ackrace_syn_latency) - 17 - lead, bad,
                            offset);
        ackrace_note(bad, offset);
      end
    ackrace_summary("synack");
    ackrace_reset(0, "synack end");
    reopen(0);
    for (int s = 0; s <= load; s++) check_tcp_registers(s);
    finish_test({ACKRACE_ALLOW, ",", RST_ALLOW});
  endtask

  // ---- Answer that acknowledges a byte never sent --------------------------------------------

  // The same answers with SEG.ACK one above the end of the engine's last
  // frame must be dropped and acknowledged with the current RCV.NXT,
  // delivering no byte. The venue then sends them again with a good Ack.
  task automatic t_ack_race_above();
    /*verilator no_inline_task*/
    int              gaps[5] = '{1, 2, 3, 5, 8};
    int              waits[4] = '{0, 8, 15, 20};
    longint unsigned live;
    ackrace_cfg_t    c;
    ord_req_t        r;
    bit              bad;
    int              offset;
    max_cycles = 4_000_000;
    ackrace_open(1);
    foreach (gaps[g])
      foreach (waits[w]) begin
        ackrace_live_order(0, live);
        r = new_order(0, ackrace_clid++, 1);
        r.orig = live;
        r.expect_idle = 1'b0;
        c = ackrace_cfg("cancel_above", gaps[g], waits[w]);
        c.hb_lane4 = 1'((g + w) % 2);
        c.ack_off = 1;
        ackrace_case(c, r, bad, offset);
        ackrace_note(bad, offset);
        r = new_order(0, ackrace_clid++);
        r.expect_idle = 1'b0;
        c.label = "order_above";
        c.hb_lane4 = !c.hb_lane4;
        ackrace_case(c, r, bad, offset);
        ackrace_note(bad, offset);
        ackrace_fill(0, r);
      end
    ackrace_summary("above");
    check_tcp_registers(0);
    finish_test(ACKRACE_ALLOW);
  endtask

  // ---- Dispatch ----------------------------------------------------------------------------

  task automatic run_ackrace_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "ack_race_cancel": t_ack_race_cancel();
      "ack_race_order":  t_ack_race_order();
      "ack_race_synack": t_ack_race_synack();
      "ack_race_above":  t_ack_race_above();
      default:           found = 1'b0;
    endcase
  endtask
