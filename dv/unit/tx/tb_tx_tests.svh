// =============================================================================
// tb_tx_tests.svh : Directed tests of the transmit path
// =============================================================================

// ---- Helpers --------------------------------------------------------------------------

// A host frame that the wire checker skips, of n bytes ahead the FCS
function automatic bytes_t host_frame(input int n, input int salt);
  bytes_t data;
  data = {};
  for (int i = 0; i < n; i++) begin
    data.push_back(8'(salt + i * 13));
  end
  data[12] = 8'h88;
  data[13] = 8'hB5;
  return data;
endfunction

// Queues a host frame and arms the order in the cycle after its grant, so
// that the order waits behind a frame of the given size.
task automatic arm_behind_host(input order_t o, input int host_len, output longint at);
  int p;
  int seen;
  p    = port_of(o.session);
  seen = grant_at[p].size();
  queue_host(p, host_frame(host_len, host_len));
  for (int i = 0; i < 100 && grant_at[p].size() == seen; i++) begin
    @(negedge clk);
  end
  if (grant_at[p].size() == seen) begin
    fail("host frame not granted");
  end
  arm_order(o, at);
endtask

// ---- Order on an idle port --------------------------------------------------------------

task automatic test_order_idle();
  int sessions[3] = '{0, 4, 1};
  foreach (sessions[i]) begin
    order_t o;
    longint a;
    longint s_at;
    bit     lane4;
    int     mark;
    o    = new_order(sessions[i], 0, 64'h1111_0000 + 64'(i));
    mark = start_count[port_of(o.session)];
    arm(o.session, o.tpl, o.clid, o.orig, a);
    late(o.session, o.price, o.qty);
    wait_start(port_of(o.session), mark, 20, s_at, lane4);
    if (s_at != a + 4 || lane4) begin
      fail($sformatf(
           "session %0d arm %0d start %0d lane4 %0d, expected %0d lane 0",
           o.session,
           a,
           s_at,
           lane4,
           a + 4
           ));
    end
    if (!took(a + 2) || find_refusal(a + 3) >= 0) begin
      fail("idle-port arm not accepted in cycle 2");
    end
    wait_cycle(s_at + 2);
    go(o.session, 1'b0);
    check_order(o, s_at, lane4, GY_OSTAT_SENT);
    foreach (start_at[k]) begin
      if (start_at[k] == s_at + 1) begin
        if (int'(start_log[k].session) != o.session || int'(start_log[k].port) != port_of(
                o.session
            )) begin
          fail("ord_start names the wrong session or port");
        end
      end
    end
    if (start_at.size() == 0 || start_at[start_at.size()-1] != s_at + 1) begin
      fail($sformatf("ord_start not in cycle s+1 = %0d", s_at + 1));
    end
    idle(20);
  end
endtask

// ---- DR-01: ACK and retransmission requests during the arm check ----------------------

task automatic test_order_idle_ack();
  for (int when = 0; when < 3; when++) begin
    order_t o;
    longint a;
    longint s_at;
    bit     lane4;
    int     mark;
    o = new_order(2, 0, 64'h2222_0000 + 64'(when));
    mark = start_count[0];
    hot[6].snd_nxt    = hot[6].snd_una + 32'd400;
    hot[6].send_limit = hot[6].snd_una + 32'd4064;
    for (int k = 0; k < 5; k++) begin
      stage_buf[0][k] = '0;
    end
    if (when == 0) begin
      tcprx_txsched_ack_req[0] = 1'b1;
      stage[0] = '{1'b1, gy_sess_t'(6), hot[6].snd_una, gy_len_t'(40), 16'h0};
    end
    arm(o.session, o.tpl, o.clid, o.orig, a);
    if (when > 0) begin
      wait_cycle(a + when);
      tcprx_txsched_ack_req[0] = 1'b1;
      stage[0] = '{1'b1, gy_sess_t'(6), hot[6].snd_una, gy_len_t'(40), 16'h0};
    end
    wait_start(0, mark, 20, s_at, lane4);
    if (s_at != a + 4) begin
      fail($sformatf("request in cycle %0d: order start %0d, expected %0d", when, s_at, a + 4));
    end
    late_and_go(o.session, o.price, o.qty);
    check_order(o, s_at, lane4, GY_OSTAT_SENT);
    idle(60);
    stage[0].valid = 1'b0;
    hot[6].snd_nxt = hot[6].snd_una;
  end
  order_when_port_turns_idle();
endtask

// A host frame already waits when the port turns idle in the cycle of the
// arm. The host frame is sized so that the port is idle for a lane-0 start
// in its first ready cycle.
task automatic order_when_port_turns_idle();
  bit done;
  done = 1'b0;
  for (int len = 60; len < 80 && !done; len++) begin
    int     mark;
    order_t o;
    longint a;
    longint s_at;
    bit     lane4;
    mark = start_count[0];
    queue_host(0, host_frame(len, len));
    queue_host(0, host_frame(90, 1));
    wait_start(0, mark, 30, s_at, lane4);
    @(negedge clk);
    while (!txspec_txsched_ready[0]) begin
      @(negedge clk);
    end
    if (!mac_txspec_lane4[0]) begin
      o = new_order(2, 0, 64'h2222_1000 + 64'(len));
      arm(o.session, o.tpl, o.clid, o.orig, a);
      late_and_go(o.session, o.price, o.qty);
      wait_start(0, mark + 1, 20, s_at, lane4);
      if (s_at != a + 4 || lane4) begin
        fail($sformatf(
             "arm as the port turns idle: start %0d lane4 %0d, expected %0d", s_at, lane4, a + 4));
      end
      check_order(o, s_at, lane4, GY_OSTAT_SENT);
      done = 1'b1;
    end
    idle(80);
  end
  if (!done) begin
    fail("no host frame length makes the port idle for lane 0 in its first ready cycle");
  end
endtask

// ---- Busy port ----------------------------------------------------------------------------

task automatic test_order_busy();
  order_t a_order;
  order_t b_order;
  longint a;
  longint b;
  longint s_at;
  bit     lane4;
  int     cause;
  int     mark;

  // Behind a 256-byte host frame granted in the cycle ahead the arm
  a_order = new_order(0, 0, 64'h3333_0001);
  mark    = start_count[0];
  arm_behind_host(a_order, 252, a);
  late_and_go(a_order.session, a_order.price, a_order.qty);
  wait_start(0, mark + 1, 60, s_at, lane4);
  if (s_at - a > 40) begin
    fail($sformatf("order behind a 256-byte frame started %0d cycles after its arm", s_at - a));
  end
  $display("INFO: %s: behind a 256-byte frame, arm to wire %0d cycles", test_name, s_at - a);
  check_order(a_order, s_at, lane4, GY_OSTAT_SENT);
  idle(30);

  // Behind a 292-byte order granted in cycle 0 of the arm
  a_order = new_order(4, 3, 64'h3333_0002);
  b_order = new_order(6, 0, 64'h3333_0003);
  mark    = start_count[0];
  arm(a_order.session, a_order.tpl, a_order.clid, a_order.orig, a);
  late_and_go(a_order.session, a_order.price, a_order.qty);
  wait_cycle(a + 3);
  arm(b_order.session, b_order.tpl, b_order.clid, b_order.orig, b);
  late_and_go(b_order.session, b_order.price, b_order.qty);
  wait_start(0, mark, 20, s_at, lane4);
  if (s_at != a + 4) begin
    fail("first order not started in cycle 4");
  end
  check_order(a_order, s_at, lane4, GY_OSTAT_SENT);
  if (find_refusal(b + 3) >= 0) begin
    fail($sformatf("second order refused with cause %0d", find_refusal(b + 3)));
  end
  wait_start(0, mark + 1, 60, s_at, lane4);
  if (s_at - b > 40 || s_at <= b + 4) begin
    fail($sformatf("order behind a 292-byte order started %0d cycles after its arm", s_at - b));
  end
  $display("INFO: %s: behind a 292-byte order, arm to wire %0d cycles", test_name, s_at - b);
  check_order(b_order, s_at, lane4, GY_OSTAT_SENT);
  idle(30);

  // A second arm on the port while the first is still waiting is refused
  for (int gap = 1; gap < 3; gap++) begin
    a_order = new_order(0, 0, 64'h3333_0010 + 64'(gap));
    b_order = new_order(2, 0, 64'h3333_0020 + 64'(gap));
    mark    = start_count[0];
    arm(a_order.session, a_order.tpl, a_order.clid, a_order.orig, a);
    wait_cycle(a + gap);
    arm(b_order.session, b_order.tpl, b_order.clid, b_order.orig, b);
    late_and_go(a_order.session, a_order.price, a_order.qty);
    idle(3);
    cause = find_refusal(b + 3);
    if (cause != int'(GY_REFUSE_PORT_BUSY)) begin
      fail($sformatf("arm %0d cycles after the first: cause %0d, expected PORT_BUSY", gap, cause));
    end
    wait_start(0, mark, 20, s_at, lane4);
    check_order(a_order, s_at, lane4, GY_OSTAT_SENT);
    idle(20);
  end
endtask

// ---- Late-field and go deadlines -------------------------------------------------------------
// One order per case, on an idle port for lane 0 and behind a host frame
// sized so that gy_mac starts it in lane 4.

int lane4_host_len[2];

task automatic find_lane4_len(input int s);
  int t;
  t = tagged_of(s);
  if (lane4_host_len[t] != 0) begin
    return;
  end
  for (int len = 60; len < 76 && lane4_host_len[t] == 0; len++) begin
    order_t o;
    longint a;
    longint s_at;
    bit     lane4;
    int     mark;
    o    = new_order(s, 1, 64'h4444_0000 + 64'(len));
    mark = start_count[port_of(s)];
    arm_behind_host(o, len, a);
    go(o.session, 1'b0);
    wait_start(port_of(s), mark + 1, 60, s_at, lane4);
    check_order(o, s_at, lane4, GY_OSTAT_SENT);
    if (lane4) begin
      lane4_host_len[t] = len;
    end
    idle(30);
  end
  if (lane4_host_len[t] == 0) begin
    fail("no host frame length starts the next frame in lane 4");
  end
endtask

task automatic start_case(input order_t o, input bit want_lane4, output longint s_at,
                          output bit lane4);
  longint a;
  int     mark;
  mark = start_count[port_of(o.session)];
  if (want_lane4) begin
    arm_behind_host(o, lane4_host_len[tagged_of(o.session)], a);
    wait_start(port_of(o.session), mark + 1, 60, s_at, lane4);
  end else begin
    arm(o.session, o.tpl, o.clid, o.orig, a);
    wait_start(port_of(o.session), mark, 20, s_at, lane4);
  end
  if (lane4 != want_lane4) begin
    fail($sformatf("session %0d started in lane %0d", o.session, lane4 ? 4 : 0));
  end
endtask

task automatic test_late_deadline();
  int sessions[2] = '{0, 4};
  foreach (sessions[i]) begin
    find_lane4_len(sessions[i]);
  end
  foreach (sessions[i]) begin
    for (int want_lane4 = 0; want_lane4 < 2; want_lane4++) begin
      for (int offset = 3; offset <= 4; offset++) begin
        order_t o;
        longint s_at;
        bit     lane4;
        o = new_order(sessions[i], (offset == 3) ? 2 : 0, 64'h5555_0000 + 64'(offset * 16 + i));
        start_case(o, want_lane4, s_at, lane4);
        wait_cycle(s_at + 1);
        go(o.session, 1'b0);
        wait_cycle(s_at + offset);
        late(o.session, o.price, o.qty);
        check_order(o, s_at, lane4, (offset == 3) ? GY_OSTAT_SENT : GY_OSTAT_ABORT_LATE);
        idle(30);
      end
    end
  end
endtask

task automatic go_deadline(input bit want_lane4);
  int sessions [2] = '{0, 4};
  int templates[3] = '{0, 1, 2};
  foreach (sessions[i]) begin
    if (want_lane4) begin
      find_lane4_len(sessions[i]);
    end
  end
  foreach (sessions[i]) begin
    foreach (templates[j]) begin
      for (int ahead = 2; ahead >= 1; ahead--) begin
        order_t o;
        longint s_at;
        bit     lane4;
        longint f_cycle;
        int     n;
        o = new_order(sessions[i], templates[j], 64'h6666_0000 + 64'(ahead * 256 + j * 16 + i));
        n = frame_len(o.session, tpl_bytes[o.tpl].size());
        start_case(o, want_lane4, s_at, lane4);
        wait_cycle(s_at + 1);
        late(o.session, o.price, o.qty);
        f_cycle = fcs_cycle(s_at, n, lane4);
        wait_cycle(f_cycle - ahead);
        go(o.session, 1'b0);
        $display("INFO: %s: session %0d N %0d lane %0d go at F-%0d", test_name, o.session, n,
                 lane4 ? 4 : 0, ahead);
        check_order(o, s_at, lane4, (ahead == 2) ? GY_OSTAT_SENT : GY_OSTAT_ABORT_GO);
        idle(30);
      end
    end
  end
endtask

task automatic test_go_deadline_lane0();
  go_deadline(1'b0);
endtask

task automatic test_go_deadline_lane4();
  go_deadline(1'b1);
endtask

// ---- DR-04: refusal releases every reservation ---------------------------------------------

task automatic test_refuse_release();
  order_t o;
  longint a;
  longint s_at;
  bit     lane4;
  int     grants;

  write_cfg(0, 1, 100000);
  idle(5);

  // Refused by the order table: no take, port free in cycle 3, throttle slot kept
  o = new_order(0, 0, 64'h7777_0001);
  ot_refuse_map[o.clid] = GY_REFUSE_DUP_ID;
  arm(o.session, o.tpl, o.clid, o.orig, a);
  tcprx_txsched_ack_req[2] = 1'b1;
  grants = grant_at[0].size();
  idle(4);
  if (find_refusal(a + 3) != int'(GY_REFUSE_DUP_ID) || took(a + 2)) begin
    fail($sformatf("order-table refusal: cause %0d take %0d", find_refusal(a + 3), took(a + 2)));
  end
  if (grant_at[0].size() == grants || grant_at[0][grants] != a + 3) begin
    fail("ACK not granted in the refusal cycle");
  end
  idle(30);
  o = new_order(0, 0, 64'h7777_0002);
  grants = start_count[0];
  arm_order(o, a);
  late_and_go(o.session, o.price, o.qty);
  wait_start(0, grants, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);

  // Refused by the throttle: the order table is not taken
  o = new_order(0, 0, 64'h7777_0003);
  arm(o.session, o.tpl, o.clid, o.orig, a);
  idle(4);
  if (find_refusal(a + 3) != int'(GY_REFUSE_THROTTLE) || took(a + 2)) begin
    fail($sformatf("throttle refusal: cause %0d take %0d", find_refusal(a + 3), took(a + 2)));
  end
  write_cfg(0, 0, 0);
  idle(10);
endtask

// ---- DR-02: send limit at the go deadline --------------------------------------------------

task automatic test_send_limit_go();
  for (int when = 2; when >= 0; when--) begin
    order_t        o;
    longint        s_at;
    bit            lane4;
    longint        f_cycle;
    bit     [31:0] limit_before;
    o = new_order(1, 0, 64'h8888_0000 + 64'(when));
    start_case(o, 1'b0, s_at, lane4);
    late_and_go(o.session, o.price, o.qty);
    f_cycle = fcs_cycle(s_at, frame_len(1, 41), lane4);
    // The limit drops to 10 bytes above SND.NXT in cycle F-2-when+1
    limit_before = hot[1].send_limit;
    wait_cycle(f_cycle - 1 - when);
    hot[1].send_limit = hot[1].snd_nxt + 32'd10;
    check_order(o, s_at, lane4, (when >= 1) ? GY_OSTAT_ABORT_SEND_LIMIT : GY_OSTAT_SENT);
    hot[1].send_limit = hot[1].snd_nxt + 32'd4064;
    idle(20);
  end

  // Session logged out at the go deadline
  begin
    order_t o;
    longint s_at;
    bit     lane4;
    o = new_order(3, 0, 64'h8888_0100);
    start_case(o, 1'b0, s_at, lane4);
    late_and_go(o.session, o.price, o.qty);
    hot[3].ven_state = GY_VEN_LOGOUT_SENT;
    check_order(o, s_at, lane4, GY_OSTAT_ABORT_SESSION);
    hot[3].ven_state = GY_VEN_LIVE;
  end
endtask

// ---- DR-03: session messages checked per kind --------------------------------------------------

task automatic request_msg(input int s, input gy_txk_e kind);
  session_txsched_req_kind[s]  = kind;
  session_txsched_req_valid[s] = 1'b1;
endtask

task automatic expect_msg(input int s, input gy_txk_e kind, input int limit, output frame_t f);
  int     p;
  longint s_at;
  bit     lane4;
  wire_t  w;
  int     mark;
  p    = port_of(s);
  mark = start_count[p];
  wait_start(p, mark, limit, s_at, lane4);
  if (s_at < 0) begin
    f.ok = 1'b0;
    return;
  end
  wait_wire(p, s_at, w);
  f = parse_frame(w.data);
  idle(SessionLatency + 5);
  if (session_txsched_req_valid[s]) begin
    fail($sformatf("session %0d kind %0d request still pending", s, kind));
  end
  // The request stays up until the session has seen the commit, which must
  // not send the frame again
  if (start_count[p] != mark + 1) begin
    fail($sformatf("session %0d kind %0d sent %0d times", s, kind, start_count[p] - mark));
  end
endtask

task automatic test_exempt();
  frame_t        f;
  int            s;
  bit     [31:0] nxt;
  bit     [31:0] una;
  s                 = 2;
  // No room in the send limit
  hot[s].snd_nxt    = hot[s].snd_una + 32'd100;
  hot[s].send_limit = hot[s].snd_nxt;
  una               = hot[s].snd_una;
  nxt               = hot[s].snd_nxt;

  request_msg(s, GY_TXK_SYN);
  expect_msg(s, GY_TXK_SYN, 30, f);
  if (!f.ok || f.flags != 8'h02 || f.seq != una || f.ack != 0 || f.mss != 16'd1458
      || f.wscale != 8'd7 || f.payload.size() != 0) begin
    fail($sformatf("SYN flags %02h seq %08h mss %0d wscale %0d", f.flags, f.seq, f.mss, f.wscale));
  end
  idle(10);

  request_msg(s, GY_TXK_FIN);
  expect_msg(s, GY_TXK_FIN, 30, f);
  if (!f.ok || f.flags != 8'h11 || f.seq != nxt || f.ack != rcv_nxt[s]) begin
    fail($sformatf("FIN flags %02h seq %08h", f.flags, f.seq));
  end
  idle(10);
  nxt = hot[s].snd_nxt;
  if (nxt != hot[s].snd_una + 32'd101) begin
    fail("FIN did not take one sequence number");
  end
  hot[s].tcp_state = GY_TCP_FIN_WAIT_1;
  request_msg(s, GY_TXK_FIN);
  expect_msg(s, GY_TXK_FIN, 30, f);
  if (!f.ok || f.seq != nxt - 32'd1) begin
    fail($sformatf("FIN retransmission seq %08h, expected %08h", f.seq, nxt - 32'd1));
  end
  hot[s].tcp_state = GY_TCP_ESTABLISHED;
  idle(10);

  // A keepalive also needs nothing outstanding
  hot[s].snd_una = nxt;
  request_msg(s, GY_TXK_KEEPALIVE);
  expect_msg(s, GY_TXK_KEEPALIVE, 30, f);
  if (!f.ok || f.flags != 8'h10 || f.seq != nxt - 32'd1 || f.payload.size() != 0) begin
    fail($sformatf("keepalive flags %02h seq %08h", f.flags, f.seq));
  end
  idle(10);
  hot[s].snd_una = una;
  request_msg(s, GY_TXK_ZWP);
  expect_msg(s, GY_TXK_ZWP, 30, f);
  if (!f.ok || f.flags != 8'h10 || f.seq != una - 32'd1) begin
    fail($sformatf("probe flags %02h seq %08h", f.flags, f.seq));
  end
  idle(10);
  request_msg(s, GY_TXK_RST);
  expect_msg(s, GY_TXK_RST, 30, f);
  if (!f.ok || f.flags != 8'h04 || f.seq != nxt) begin
    fail($sformatf("RST flags %02h seq %08h", f.flags, f.seq));
  end
  idle(10);

  // New data waits for room
  begin
    int frames;
    frames = start_count[0];
    request_msg(s, GY_TXK_HEARTBEAT);
    idle(100);
    if (start_count[0] != frames) begin
      fail("heartbeat sent beyond the send limit");
    end
    hot[s].send_limit = hot[s].snd_nxt + 32'd3;
    expect_msg(s, GY_TXK_HEARTBEAT, 30, f);
    if (!f.ok || f.flags != 8'h18 || f.seq != nxt || f.payload != '{8'h00, 8'h01, 8'h48}) begin
      fail($sformatf("heartbeat flags %02h payload %s", f.flags, bytes_str(f.payload)));
    end
    idle(10);
    if (find_append(0, s, 0) < 0 || appends[0][find_append(0, s, 0)].data != f.payload) begin
      fail("heartbeat not appended");
    end
  end

  hot[s].send_limit = hot[s].snd_nxt + 32'd100;
  nxt               = hot[s].snd_nxt;
  request_msg(s, GY_TXK_LOGIN);
  expect_msg(s, GY_TXK_LOGIN, 30, f);
  begin
    bytes_t login;
    bit [31:0] next_in;
    next_in = hot[s].in_vseq + 1;
    login = '{
        8'h00,
        8'h0D,
        8'h4C,
        8'h55,
        8'h53,
        8'h45,
        8'h52,
        8'h30,
        8'h30,
        8'h30,
        8'(8'h30 + s),
        next_in[31:24],
        next_in[23:16],
        next_in[15:8],
        next_in[7:0]
    };
    if (!f.ok || f.payload != login || f.seq != nxt) begin
      fail($sformatf("login payload %s seq %08h", bytes_str(f.payload), f.seq));
    end
  end
  idle(10);
  nxt = hot[s].snd_nxt;
  request_msg(s, GY_TXK_LOGOUT);
  expect_msg(s, GY_TXK_LOGOUT, 30, f);
  if (!f.ok || f.payload != '{8'h00, 8'h01, 8'h4F} || f.seq != nxt) begin
    fail($sformatf("logout payload %s", bytes_str(f.payload)));
  end
  idle(10);
endtask

// ---- Checksums over every kind, tag and sequence wrap ----------------------------------------

task automatic test_checksums();
  int kinds_done;
  kinds_done = 0;
  for (int s = 0; s < SESSIONS; s++) begin
    hot[s].snd_una    = 32'hFFFF_FFF0 - 32'(s * 3);
    hot[s].snd_nxt    = hot[s].snd_una;
    hot[s].send_limit = hot[s].snd_una + 32'd4064;
    rcv_nxt[s]        = 32'hFFFF_FFFE + 32'(s);
  end
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < SESSIONS; s++) begin
      int     templates[5] = '{0, 1, 2, 6, 7};
      order_t o;
      longint s_at;
      bit     lane4;
      o       = new_order(s, templates[(s+round)%5], 64'hFEDC_BA98_7654_0000 + 64'(round * 16 + s));
      o.price = {$urandom, $urandom};
      o.qty   = $urandom;
      start_case(o, 1'b0, s_at, lane4);
      late_and_go(o.session, o.price, o.qty);
      check_order(o, s_at, lane4, GY_OSTAT_SENT);
      kinds_done++;
      request_msg(s, GY_TXK_HEARTBEAT);
      tcprx_txsched_ack_req[s] = 1'b1;
      idle(60);
    end
  end
  // Retransmissions of every length parity from both tags
  for (int s = 0; s < SESSIONS; s++) begin
    int            p;
    int            len;
    frame_t        f;
    bytes_t        data;
    bit     [31:0] sum;
    p   = port_of(s);
    len = 20 + s * 23;
    hot[s].snd_nxt    = hot[s].snd_una + 32'd400;
    hot[s].send_limit = hot[s].snd_una + 32'd4064;
    data = {};
    for (int i = 0; i < len; i++) begin
      data.push_back(8'($urandom));
    end
    for (int k = 0; k < 32; k++) begin
      stage_buf[p][k] = {$urandom, $urandom};
      for (int i = 0; i < 8; i++) begin
        if (8 * k + i < len) begin
          stage_buf[p][k][8*i+:8] = data[8*k+i];
        end
      end
    end
    sum = sum_bytes(data, 0, len);
    stage[p] = '{1'b1, gy_sess_t'(s), hot[s].snd_una + 32'd7, gy_len_t'(len), fold(sum)};
    expect_msg(s, GY_TXK_RTX, 30, f);
    if (!f.ok || f.payload != data || f.seq != hot[s].snd_una + 32'd7) begin
      fail($sformatf("session %0d retransmission payload or seq wrong", s));
    end
    idle(20);
  end
  $display("INFO: %s: %0d orders checked", test_name, kinds_done);
endtask

// ---- Throttle ----------------------------------------------------------------------------------

task automatic test_throttle();
  longint first;
  longint a;
  longint b;
  longint s_at;
  bit     lane4;
  order_t o;
  int     window;
  int     mark;
  window = 700;
  write_cfg(1, 2, window);
  idle(5);
  o = new_order(1, 1, 64'h9999_0001);
  mark = start_count[1];
  arm_order(o, first);
  go(o.session, 1'b0);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);
  o = new_order(1, 1, 64'h9999_0002);
  mark = start_count[1];
  arm_order(o, a);
  go(o.session, 1'b0);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);
  // W-1 cycles after the first admission is refused, W cycles after passes
  o = new_order(1, 1, 64'h9999_0003);
  wait_cycle(first + window - 1);
  arm(o.session, o.tpl, o.clid, o.orig, a);
  o = new_order(1, 1, 64'h9999_0004);
  mark = start_count[1];
  arm_order(o, b);
  if (find_refusal(a + 3) != int'(GY_REFUSE_THROTTLE)) begin
    fail($sformatf("third arm at W-1: cause %0d, expected THROTTLE", find_refusal(a + 3)));
  end
  go(o.session, 1'b0);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);

  // An aborted order gives its slot back
  write_cfg(3, 1, 100000);
  idle(5);
  o = new_order(3, 1, 64'h9999_0010);
  mark = start_count[1];
  arm_order(o, a);
  go(o.session, 1'b1);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_ABORT_STRATEGY);
  o = new_order(3, 1, 64'h9999_0011);
  mark = start_count[1];
  arm_order(o, a);
  go(o.session, 1'b0);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);
  o = new_order(3, 1, 64'h9999_0012);
  arm(o.session, o.tpl, o.clid, o.orig, a);
  idle(4);
  if (find_refusal(a + 3) != int'(GY_REFUSE_THROTTLE)) begin
    fail($sformatf("N=1 second order: cause %0d, expected THROTTLE", find_refusal(a + 3)));
  end
  write_cfg(1, 0, 0);
  write_cfg(3, 0, 0);
endtask

// ---- Retransmission range check -----------------------------------------------------------------

task automatic test_rtx();
  frame_t f;
  int     s;
  int     discards;
  int     frames;
  s = 3;
  hot[s].snd_nxt = hot[s].snd_una + 32'd300;
  for (int k = 0; k < 32; k++) begin
    stage_buf[1][k] = {$urandom, $urandom};
  end
  // Partly acknowledged: discarded, nothing sent
  discards = rtx_discards[1];
  frames   = start_count[1];
  stage[1] = '{1'b1, gy_sess_t'(s), hot[s].snd_una - 32'd50, gy_len_t'(100), 16'h1234};
  idle(20);
  if (rtx_discards[1] != discards + 1 || start_count[1] != frames) begin
    fail("stale staged segment not discarded");
  end
  // Past SND.NXT: discarded
  stage[1] = '{1'b1, gy_sess_t'(s), hot[s].snd_una + 32'd250, gy_len_t'(100), 16'h1234};
  idle(20);
  if (rtx_discards[1] != discards + 2 || start_count[1] != frames) begin
    fail("segment past SND.NXT not discarded");
  end
  // In range when staged, window closed before the grant: discarded
  stage[1] = '0;
  idle(2);
  stage[1] = '{1'b1, gy_sess_t'(s), hot[s].snd_una + 32'd100, gy_len_t'(100), 16'h1234};
  idle(1);
  begin
    gy_seq_t limit_before;
    limit_before      = hot[s].send_limit;
    hot[s].send_limit = hot[s].snd_una + 32'd150;
    idle(20);
    if (rtx_discards[1] != discards + 3 || start_count[1] != frames || rtx_grants[1] != 0) begin
      fail("segment past the send limit not discarded");
    end
    hot[s].send_limit = limit_before;
  end
  stage[1] = '0;
  idle(2);
  // In range: sent, committed and never appended
  begin
    bytes_t data;
    data = {};
    for (int i = 0; i < 100; i++) begin
      data.push_back(stage_buf[1][i/8][8*(i%8)+:8]);
    end
    stage[1] = '{
        1'b1,
        gy_sess_t'(s),
        hot[s].snd_una + 32'd200,
        gy_len_t'(100),
        fold(sum_bytes(data, 0, 100))
    };
    expect_msg(s, GY_TXK_RTX, 30, f);
    if (!f.ok || f.payload != data || f.flags != 8'h18) begin
      fail("retransmission frame wrong");
    end
    idle(10);
    if (find_append(1, s, 0) >= 0) begin
      fail("retransmission appended");
    end
    if (rtx_grants[1] != 1) begin
      fail($sformatf("%0d retransmission grants", rtx_grants[1]));
    end
  end
endtask

// ---- Arm refusal causes -----------------------------------------------------------------------------

task automatic expect_refusal(input int s, input int tpl, input bit [63:0] clid,
                              input gy_refuse_e cause);
  longint a;
  arm(s, tpl, clid, 64'h0, a);
  idle(4);
  if (find_refusal(a + 3) != int'(cause) || took(a + 2)) begin
    fail($sformatf(
         "session %0d template %0d: cause %0d take %0d, expected %0d",
         s,
         tpl,
         find_refusal(
             a + 3
         ),
         took(
             a + 2
         ),
         cause
         ));
  end
endtask

task automatic test_arm_checks();
  order_t o;
  longint a;
  longint s_at;
  bit     lane4;
  int     mark;
  hot[5].arm_ok = 1'b0;
  expect_refusal(5, 0, 64'hA1, GY_REFUSE_SESSION);
  hot[5].arm_ok = 1'b1;
  expect_refusal(9, 0, 64'hA2, GY_REFUSE_SESSION);
  expect_refusal(5, 4, 64'hA3, GY_REFUSE_TEMPLATE);
  expect_refusal(5, 5, 64'hA4, GY_REFUSE_TEMPLATE);
  expect_refusal(5, 9, 64'hA5, GY_REFUSE_TEMPLATE);
  hot[5].send_limit = hot[5].snd_nxt + 32'd40;
  expect_refusal(5, 0, 64'hA6, GY_REFUSE_SEND_LIMIT);
  hot[5].send_limit = hot[5].snd_nxt + 32'd41;
  o = new_order(5, 0, 64'hA7);
  mark = start_count[1];
  arm_order(o, a);
  late_and_go(o.session, o.price, o.qty);
  // Same session while undecided
  expect_refusal(5, 1, 64'hA8, GY_REFUSE_UNDECIDED);
  wait_start(1, mark, 10, s_at, lane4);
  check_order(o, s_at, lane4, GY_OSTAT_SENT);
  hot[5].send_limit = hot[5].snd_nxt + 32'd4064;
  ot_refuse_map[64'hA9] = GY_REFUSE_SET_FULL;
  expect_refusal(5, 0, 64'hA9, GY_REFUSE_SET_FULL);
endtask

// ---- Host frames -------------------------------------------------------------------------------------

task automatic test_host();
  bytes_t data;
  longint s_at;
  bit     lane4;
  wire_t  w;
  data = host_frame(100, 3);
  queue_host(1, data);
  wait_start(1, start_count[1], 20, s_at, lane4);
  wait_wire(1, s_at, w);
  w.data = w.data[0:w.data.size()-5];
  if (w.data != data || w.killed) begin
    fail($sformatf("host frame %s", bytes_str(w.data)));
  end
  idle(5);
  if (find_commit(
          1, 0, s_at - 2
      ) < 0 || commits[1][find_commit(
          1, 0, s_at-2
      )].commit.kind != GY_TXK_HOST) begin
    fail("host frame not committed");
  end
endtask

// ---- Host frames of one transfer -------------------------------------------------------------
// A host frame of 1 to 8 bytes is popped in its grant cycle. It must leave
// padded to 60 bytes, commit as a host frame, and let the host frame and the
// order behind it leave as usual.

task automatic test_host_short();
  for (int n = 1; n <= 8; n++) begin
    bytes_t short_data;
    bytes_t long_data;
    bytes_t padded;
    order_t o;
    longint a;
    longint s_at;
    bit     lane4;
    wire_t  w;
    int     mark;
    int     host_commits;
    int     first_commit;

    // Short frame, then a 100-byte frame
    short_data = {};
    for (int i = 0; i < n; i++) begin
      short_data.push_back(8'(8'h40 + n * 16 + i));
    end
    long_data    = host_frame(100, n);
    mark         = start_count[0];
    first_commit = commits[0].size();
    queue_host(0, short_data);
    queue_host(0, long_data);

    wait_start(0, mark, 40, s_at, lane4);
    if (s_at < 0) begin
      return;
    end
    wait_wire(0, s_at, w);
    padded = short_data;
    while (padded.size() < 60) begin
      padded.push_back(8'h00);
    end
    if (w.killed || w.data.size() != 64 || w.data[0:59] != padded) begin
      fail($sformatf("%0d-byte host frame sent as %s", n, bytes_str(w.data)));
    end else if ({w.data[63], w.data[62], w.data[61], w.data[60]} != crc32(w.data, 60)) begin
      fail($sformatf("%0d-byte host frame with a bad FCS", n));
    end

    wait_start(0, mark + 1, 60, s_at, lane4);
    if (s_at < 0) begin
      return;
    end
    wait_wire(0, s_at, w);
    if (w.killed || w.data.size() != 104 || w.data[0:99] != long_data) begin
      fail($sformatf("100-byte host frame after %0d bytes sent as %s", n, bytes_str(w.data)));
    end

    // Both commits are host commits
    idle(5);
    host_commits = 0;
    for (int k = first_commit; k < commits[0].size(); k++) begin
      if (commits[0][k].commit.kind == GY_TXK_HOST) begin
        host_commits++;
      end else begin
        fail($sformatf("commit of kind %0d at %0d among host frames", commits[0][k].commit.kind,
                       commits[0][k].at));
      end
    end
    if (host_commits != 2) begin
      fail($sformatf("%0d host commits for two host frames", host_commits));
    end

    // Order behind them
    o    = new_order(0, 0, 64'h5150_0000 + 64'(n));
    mark = start_count[0];
    arm(o.session, o.tpl, o.clid, o.orig, a);
    late(o.session, o.price, o.qty);
    wait_start(0, mark, 20, s_at, lane4);
    if (s_at < 0) begin
      return;
    end
    wait_cycle(s_at + 2);
    go(o.session, 1'b0);
    check_order(o, s_at, lane4, GY_OSTAT_SENT);
    idle(20);
  end
endtask

// ---- Append timing after a long order --------------------------------------------------------
// A 230-byte order appends for 29 cycles. The next order of the port commits
// about 14 cycles after it, so its append must start right after the first
// one ends rather than in the cycle after its own commit.

task automatic test_append_timing();
  order_t a_order;
  order_t b_order;
  longint a;
  longint b;
  longint s_at;
  bit     lane4;
  int     mark;
  int     ci;
  int     ai;
  a_order = new_order(4, 3, 64'hB0B0_0001);
  b_order = new_order(6, 0, 64'hB0B0_0002);
  mark    = start_count[0];
  arm(a_order.session, a_order.tpl, a_order.clid, a_order.orig, a);
  late_and_go(a_order.session, a_order.price, a_order.qty);
  wait_cycle(a + 3);
  arm(b_order.session, b_order.tpl, b_order.clid, b_order.orig, b);
  late_and_go(b_order.session, b_order.price, b_order.qty);
  wait_start(0, mark + 1, 60, s_at, lane4);
  idle(80);
  ci = find_commit(0, b_order.session, b);
  ai = find_append(0, b_order.session, b);
  if (ci < 0 || ai < 0) begin
    fail("second order not committed or not appended");
  end else if (appends[0][ai].first != append_due(0, ai, commits[0][ci].at)) begin
    fail($sformatf(
         "second order commits in %0d and appends from %0d, due in %0d",
         commits[0][ci].at,
         appends[0][ai].first,
         append_due(
             0, ai, commits[0][ci].at
         )
         ));
  end
endtask

// ---- Start report fields ----------------------------------------------------------------------
// ord_start carries the start lane and the VLAN tag of the order frame

task automatic test_ord_start_fields();
  int sessions[2] = '{0, 4};
  foreach (sessions[i]) begin
    find_lane4_len(sessions[i]);
  end
  foreach (sessions[i]) begin
    for (int want_lane4 = 0; want_lane4 < 2; want_lane4++) begin
      order_t o;
      longint s_at;
      bit     lane4;
      bit     seen;
      o = new_order(sessions[i], 0, 64'hC0C0_0000 + 64'(want_lane4 * 16 + i));
      start_case(o, want_lane4, s_at, lane4);
      late_and_go(o.session, o.price, o.qty);
      check_order(o, s_at, lane4, GY_OSTAT_SENT);
      seen = 1'b0;
      foreach (start_at[k]) begin
        if (start_at[k] == s_at + 1) begin
          seen = 1'b1;
          if (start_log[k].lane4 != lane4 || start_log[k].vlan != tagged_of(o.session)) begin
            fail($sformatf(
                 "ord_start lane4 %0d vlan %0d, frame lane4 %0d tagged %0d",
                 start_log[k].lane4,
                 start_log[k].vlan,
                 lane4,
                 tagged_of(
                     o.session
                 )
                 ));
          end
        end
      end
      if (!seen) begin
        fail("no ord_start");
      end
      idle(30);
    end
  end
endtask

// ---- Frames of one session back to back ----------------------------------------------------
// The next frame of a session reads SND.NXT and the venue sequence before
// session_hot shows the commit of the frame ahead of it.

task automatic test_back_to_back();
  order_t         first;
  order_t         second;
  longint         a;
  longint         s_at;
  bit             lane4;
  int             mark;
  longint         st_at;
  gy_ord_status_t st;
  frame_t         f;
  first = new_order(0, 0, 64'hD0D0_0001);
  mark  = start_count[0];
  arm(first.session, first.tpl, first.clid, first.orig, a);
  late_and_go(first.session, first.price, first.qty);
  wait_start(0, mark, 20, s_at, lane4);
  wait_status(first.session, s_at, st_at, st);
  // Armed in the cycle after the status, while session_hot is still stale
  second      = new_order(0, 1, 64'hD0D0_0002);
  second.seq  = first.seq + 32'(tpl_bytes[first.tpl].size());
  second.vseq = first.vseq + 1;
  arm(second.session, second.tpl, second.clid, second.orig, a);
  go(second.session, 1'b0);
  wait_start(0, mark + 1, 40, s_at, lane4);
  check_order(second, s_at, lane4, GY_OSTAT_SENT);
  idle(40);

  // An ACK and a heartbeat right after an order of the session. RCV.NXT
  // moves after the order, so the ACK is still due.
  first = new_order(2, 0, 64'hD0D0_0003);
  mark  = start_count[0];
  arm(first.session, first.tpl, first.clid, first.orig, a);
  late_and_go(first.session, first.price, first.qty);
  wait_start(0, mark, 20, s_at, lane4);
  wait_status(first.session, s_at, st_at, st);
  rcv_nxt[2]               = rcv_nxt[2] + 32'd100;
  tcprx_txsched_ack_req[2] = 1'b1;
  request_msg(2, GY_TXK_HEARTBEAT);
  check_order(first, s_at, lane4, GY_OSTAT_SENT);
  for (int k = 1; k <= 2; k++) begin
    wire_t w;
    wait_start(0, mark + k, 60, s_at, lane4);
    wait_wire(0, s_at, w);
    f = parse_frame(w.data);
    if (!f.ok || f.seq != first.seq + 32'(tpl_bytes[first.tpl].size())) begin
      fail($sformatf(
           "frame %0d after the order has seq %08h, expected %08h",
           k,
           f.seq,
           first.seq + 32'(tpl_bytes[first.tpl].size())
           ));
    end
  end
  idle(60);
  if (start_count[0] != mark + 3) begin
    fail($sformatf(
         "%0d frames after the order, expected ACK and heartbeat only", start_count[0] - mark - 1));
  end
endtask

// ---- Reset under traffic ------------------------------------------------------------------
// Reset falls in the middle of an order frame with other traffic queued on
// both ports, and an arm comes in the first cycle after the ports open.

task automatic test_reset_traffic();
  order_t o;
  longint a;
  longint s_at;
  bit     lane4;
  int     mark;
  o = new_order(0, 3, 64'hE0E0_0001);
  arm(o.session, o.tpl, o.clid, o.orig, a);
  late_and_go(o.session, o.price, o.qty);
  tcprx_txsched_ack_req[1] = 1'b1;
  request_msg(3, GY_TXK_HEARTBEAT);
  queue_host(1, host_frame(200, 7));
  wait_cycle(a + 12);
  setup_reset();
  o    = new_order(0, 0, 64'hE0E0_0002);
  mark = start_count[0];
  arm(o.session, o.tpl, o.clid, o.orig, a);
  late_and_go(o.session, o.price, o.qty);
  wait_start(0, mark, 20, s_at, lane4);
  if (s_at != a + 4 || lane4) begin
    fail($sformatf("arm in the first ready cycle started at %0d, expected %0d", s_at, a + 4));
  end
  check_order(o, s_at, lane4, GY_OSTAT_SENT);
  // Traffic of both ports after the reset
  request_msg(3, GY_TXK_HEARTBEAT);
  tcprx_txsched_ack_req[1] = 1'b1;
  queue_host(1, host_frame(120, 9));
  idle(150);
  if (session_txsched_req_valid[3] || tcprx_txsched_ack_req[1] || host_frames[1] != 0) begin
    fail("port 1 requests not served after the reset");
  end
endtask

// ---- Send limit at arm with the session's own frames --------------------------------------
// Each second order B is armed so that its cycle 2 falls d cycles after the
// decision of order A on the same session, while session_hot still lags
// the commit. The send limit leaves room for A plus 40 bytes, so B (41
// bytes) must be refused SEND_LIMIT exactly when A committed, and accepted
// and sent when A aborted or when the limit leaves room for both.

// Arms order A, aborted or not, and returns its arm and decision cycles
task automatic arm_first(input order_t o, input bit abort, output longint a, output longint at);
  int ci;
  arm(o.session, o.tpl, o.clid, o.orig, a);
  if (abort) begin
    go(o.session, 1'b1);
  end else begin
    late_and_go(o.session, o.price, o.qty);
  end
  at = -1;
  for (int i = 0; i < 60 && at < 0; i++) begin
    ci = find_commit(port_of(o.session), o.session, a);
    if (ci >= 0) begin
      at = commits[port_of(o.session)][ci].at;
    end else begin
      @(negedge clk);
    end
  end
  if (at < 0) begin
    fail($sformatf("order armed at %0d never decided", a));
  end
endtask

// Waits until the stand-in session shows every commit and the port is idle
task automatic settle_session(input int s);
  idle(SessionLatency + 30);
endtask

task automatic second_arm(input int d, input bit abort, input int room, input int expect_cause);
  order_t         first;
  order_t         second;
  longint         a;
  longint         decided;
  longint         offset;
  longint         b;
  longint         s_at;
  bit             lane4;
  int             mark;
  int             cause;
  settle_session(0);
  hot[0].send_limit = hot[0].snd_nxt + 32'(room);
  first = new_order(0, 0, 64'hF1F1_0000 + 64'(d + 16) + (abort ? 64'h100 : 64'h0)
                    + 64'(room << 12));
  // Calibration: the decision of an order on an idle port falls a fixed
  // number of cycles after its arm
  arm_first(first, abort, a, decided);
  offset = decided - a;
  settle_session(0);
  hot[0].send_limit = hot[0].snd_nxt + 32'(room);
  first      = new_order(0, 0, first.clid + 64'h1_0000_0000);
  second     = new_order(0, 0, first.clid + 64'h2_0000_0000);
  second.seq = abort ? first.seq : first.seq + 32'd41;
  second.vseq = abort ? first.vseq : first.vseq + 1;
  mark       = start_count[0];
  arm(first.session, first.tpl, first.clid, first.orig, a);
  if (abort) begin
    go(first.session, 1'b1);
  end else begin
    late_and_go(first.session, first.price, first.qty);
  end
  wait_cycle(a + offset + d - 2);
  arm(second.session, second.tpl, second.clid, second.orig, b);
  idle(3);
  cause = took(b + 2) ? 0 : find_refusal(b + 3);
  if (cyc <= a + offset) begin
    wait_cycle(a + offset + 1);
  end
  if (find_commit(0, 0, a) < 0 || commits[0][find_commit(0, 0, a)].at != a + offset) begin
    fail($sformatf("d %0d: first order not decided in cycle %0d", d, a + offset));
  end
  if (cause != expect_cause) begin
    fail($sformatf(
         "d %0d abort %0d room %0d: second arm cause %0d, expected %0d",
         d,
         abort,
         room,
         cause,
         expect_cause
         ));
  end
  if (cause == 0) begin
    late_and_go(second.session, second.price, second.qty);
    wait_start(0, mark + 1, 60, s_at, lane4);
    check_order(second, s_at, lane4, GY_OSTAT_SENT);
  end
endtask

task automatic test_arm_send_limit();
  // Committed first order: refused at arm from the decision cycle on
  for (int d = -2; d <= 14; d++) begin
    second_arm(d, 1'b0, 81, (d < 0) ? int'(GY_REFUSE_UNDECIDED) : int'(GY_REFUSE_SEND_LIMIT));
  end
  // Aborted first order: nothing committed, the second one fits
  for (int d = 0; d <= 3; d++) begin
    second_arm(d, 1'b1, 81, 0);
  end
  // Room for both
  for (int d = 0; d <= 3; d++) begin
    second_arm(d, 1'b0, 82, 0);
  end

  // A heartbeat in flight at arm commits 3 bytes before the order can
  for (int j = 0; j <= 9; j++) begin
    for (int room = 43; room <= 44; room++) begin
      order_t o;
      longint g;
      longint b;
      int     seen;
      int     cause;
      longint s_at;
      bit     lane4;
      int     mark;
      settle_session(0);
      hot[0].send_limit = hot[0].snd_nxt + 32'(room);
      o      = new_order(0, 0, 64'hF2F2_0000 + 64'(j * 2 + room));
      o.seq  = o.seq + 32'd3;
      seen   = grant_at[0].size();
      mark   = start_count[0];
      request_msg(0, GY_TXK_HEARTBEAT);
      for (int i = 0; i < 40 && grant_at[0].size() == seen; i++) begin
        @(negedge clk);
      end
      if (grant_at[0].size() == seen || grant_log[0][seen].kind != GY_TXK_HEARTBEAT) begin
        fail("heartbeat not granted");
        return;
      end
      g = grant_at[0][seen];
      wait_cycle(g + 1 + j);
      arm(o.session, o.tpl, o.clid, o.orig, b);
      idle(3);
      cause = took(b + 2) ? 0 : find_refusal(b + 3);
      if (cause != ((room == 43) ? int'(GY_REFUSE_SEND_LIMIT) : 0)) begin
        fail($sformatf("heartbeat granted %0d, arm %0d room %0d: cause %0d", g, b, room, cause));
      end
      if (cause == 0) begin
        late_and_go(o.session, o.price, o.qty);
        wait_start(0, mark + 1, 60, s_at, lane4);
        check_order(o, s_at, lane4, GY_OSTAT_SENT);
      end
    end
  end
  settle_session(0);
  hot[0].send_limit = hot[0].snd_nxt + 32'd4064;
endtask

// ---- Retransmission behind an unseen order ------------------------------------------------------
// The session stand-in runs 30 cycles late. Order A commits, a retransmission
// of the session follows it on the wire, and order B is armed while the
// retransmission is out. The retransmission commits and B reads SND.NXT
// before session_hot shows A, and B must still start at the end of A.

task automatic test_recent_rtx();
  order_t first;
  order_t second;
  longint a;
  longint b;
  longint s_at;
  longint s_second;
  bit     lane4;
  bytes_t data;
  int     s;
  int     p;
  int     mark;
  longint rtx_grant;
  int     first_ci;
  int     rtx_ci;
  s               = 3;
  p               = port_of(s);
  session_latency = 30;
  hot[s].snd_nxt  = hot[s].snd_una + 32'd100;
  for (int k = 0; k < 32; k++) begin
    stage_buf[p][k] = {$urandom, $urandom};
  end
  data = {};
  for (int i = 0; i < 60; i++) begin
    data.push_back(stage_buf[p][i/8][8*(i%8)+:8]);
  end

  // Order A with a retransmission staged behind it
  first = new_order(s, 0, 64'h7777_0001);
  mark  = start_count[p];
  arm(first.session, first.tpl, first.clid, first.orig, a);
  stage[p] = '{1'b1, gy_sess_t'(s), hot[s].snd_una, gy_len_t'(60), fold(sum_bytes(data, 0, 60))};
  late(first.session, first.price, first.qty);
  wait_start(p, mark, 20, s_at, lane4);
  wait_cycle(s_at + 2);
  go(first.session, 1'b0);

  // Order B armed once the retransmission is granted
  rtx_grant = -1;
  for (int i = 0; i < 200 && rtx_grant < 0; i++) begin
    foreach (grant_log[p][k]) begin
      if (grant_at[p][k] > a && grant_log[p][k].kind == GY_TXK_RTX) begin
        rtx_grant = grant_at[p][k];
      end
    end
    if (rtx_grant < 0) begin
      next_cycle();
    end
  end
  if (rtx_grant < 0) begin
    fail("retransmission never granted");
    session_latency = SessionLatency;
    return;
  end
  second      = new_order(s, 0, 64'h7777_0002);
  second.seq  = first.seq + 32'd41;
  second.vseq = first.vseq + 32'd1;
  arm(second.session, second.tpl, second.clid, second.orig, b);
  late(second.session, second.price, second.qty);
  wait_start(p, mark + 2, 60, s_second, lane4);
  wait_cycle(s_second + 2);
  go(second.session, 1'b0);
  check_order(second, s_second, lane4, GY_OSTAT_SENT);
  idle(40);

  // The race was reached
  first_ci = find_commit(p, s, a);
  rtx_ci   = -1;
  foreach (commits[p][k]) begin
    if (rtx_ci < 0 && commits[p][k].at > a && commits[p][k].commit.kind == GY_TXK_RTX) begin
      rtx_ci = k;
    end
  end
  if (first_ci < 0 || rtx_ci < 0 || commits[p][first_ci].commit.kind != GY_TXK_ORDER
      || !commits[p][first_ci].commit.commit) begin
    fail("order A or the retransmission did not commit");
  end else if (commits[p][rtx_ci].at - commits[p][first_ci].at >= longint'(session_latency)
               || s_second + 2 - commits[p][first_ci].at >= longint'(session_latency)) begin
    fail($sformatf("order A at %0d, retransmission at %0d, order B reads at %0d",
                   commits[p][first_ci].at, commits[p][rtx_ci].at, s_second + 2));
  end
  session_latency = SessionLatency;
endtask

// ---- Retransmission cut before a tag is switched on ----------------------------------------------
// A 198-byte segment is cut untagged and the tag is switched on some cycles
// later, before, in or after the cycle of its grant. The segment must leave
// untagged in 256 bytes or be discarded.

task automatic test_rtx_tag_cut();
  int     s;
  int     p;
  bytes_t data;
  wire_t  w;
  frame_t f;
  int     discards;
  int     frames;
  int     sent;
  int     dropped;
  s              = 1;
  p              = port_of(s);
  sent           = 0;
  dropped        = 0;
  hot[s].snd_nxt = hot[s].snd_una + 32'd400;
  for (int k = 0; k < 32; k++) begin
    stage_buf[p][k] = {$urandom, $urandom};
  end
  data = {};
  for (int i = 0; i < 198; i++) begin
    data.push_back(stage_buf[p][i/8][8*(i%8)+:8]);
  end

  for (int delay = 0; delay < 8; delay++) begin
    write_tpl(s, 3, {1'b0, 15'd0, 16'h2000 + 16'(s)});
    stage[p] = '0;
    idle(4);
    discards = rtx_discards[p];
    frames   = wire_count[p];
    stage[p] = '{
        1'b1,
        gy_sess_t'(s),
        hot[s].snd_una,
        gy_len_t'(198),
        fold(sum_bytes(data, 0, 198))
    };
    idle(delay);
    // A header write in the cycle that reads the same template row trips the
    // RAM collision check, so the write steps over that one cycle.
    if (grant_at[p].size() > 0 && grant_at[p][grant_at[p].size()-1] == cyc - 1) begin
      next_cycle();
    end
    write_tpl(s, 3, {1'b1, 15'd0, 16'h2000 + 16'(s)});
    idle(60);
    if (rtx_discards[p] == discards + 1 && wire_count[p] == frames) begin
      dropped++;
    end else if (rtx_discards[p] == discards && wire_count[p] == frames + 1) begin
      sent++;
      w = wires[p][wires[p].size()-1];
      f = parse_frame(w.data);
      if (w.data.size() > 256 || !f.ok || f.vlan || f.payload != data) begin
        fail($sformatf("tag on %0d cycles after staging: %0d-byte frame, vlan %0d, %s", delay,
                       w.data.size(), f.vlan, f.error));
      end
    end else begin
      fail($sformatf("tag on %0d cycles after staging: %0d discards, %0d frames", delay,
                     rtx_discards[p] - discards, wire_count[p] - frames));
    end
  end
  if (sent == 0 || dropped == 0) begin
    fail($sformatf("%0d segments sent and %0d discarded, both outcomes expected", sent, dropped));
  end
  stage[p] = '0;
  write_tpl(s, 3, {tagged_of(s), 15'd0, 16'h2000 + 16'(s)});
endtask

// ---- Dispatch ----------------------------------------------------------------------------------------

// ---- Header template written while its frame is built -----------------------------------------

// Row r of the header template is read in cycle g + r of a frame granted in
// cycle g. A word written in or before the cycle its row is read must be on
// the wire, a later one must not, and the checksums must match the frame.
task automatic test_tpl_write_live();
  int words[5] = '{0, 2, 4, 5, 6};
  int sessions[2] = '{0, 4};
  int checked;
  int same_cycle;
  checked    = 0;
  same_cycle = 0;
  foreach (sessions[si]) begin
    foreach (words[wi]) begin
      for (int offset = -1; offset <= 5; offset++) begin
        int        s;
        int        word;
        bit [31:0] old_word;
        bit [31:0] new_word;
        bit [31:0] seen;
        bit        want_new;
        order_t    o;
        longint    a;
        longint    s_at;
        longint    st_at;
        bit        lane4;
        int        mark;
        wire_t     w;
        frame_t    f;
        gy_ord_status_t st;
        s        = sessions[si];
        word     = words[wi];
        case (word)
          0:       old_word = peer_mac(s) >> 16;
          2:       old_word = local_mac(s) & 48'hFFFF_FFFF;
          4:       old_word = local_ip(s);
          5:       old_word = peer_ip(s);
          default: old_word = {local_port(s), peer_port(s)};
        endcase
        new_word = old_word ^ 32'h0102_0408;
        want_new = (offset <= word / 2);
        if (offset == word / 2) same_cycle++;
        o    = new_order(s, 0, 64'h7E00_0000 + 64'(checked));
        mark = start_count[port_of(s)];
        arm(s, o.tpl, o.clid, o.orig, a);
        late_and_go(s, o.price, o.qty);
        wait_cycle(a + 3 + offset);
        write_tpl(s, word, new_word);
        wait_start(port_of(s), mark, 20, s_at, lane4);
        if (s_at != a + 4) begin
          fail($sformatf("session %0d arm %0d started in %0d", s, a, s_at));
        end
        wait_wire(port_of(s), s_at, w);
        wait_status(s, s_at, st_at, st);
        f = parse_frame(w.data);
        case (word)
          0:       seen = f.dst_mac[47:16];
          2:       seen = f.src_mac[31:0];
          4:       seen = f.src_ip;
          5:       seen = f.dst_ip;
          default: seen = {f.src_port, f.dst_port};
        endcase
        if (!f.ok) begin
          fail($sformatf("session %0d word %0d offset %0d: %s", s, word, offset, f.error));
        end else if (seen != (want_new ? new_word : old_word)) begin
          fail($sformatf("session %0d word %0d written in g%0d: %h on the wire, expected the %s word",
                         s, word, offset, seen, want_new ? "new" : "old"));
        end
        if (st.status != GY_OSTAT_SENT) begin
          fail($sformatf("session %0d word %0d offset %0d: status %0d", s, word, offset,
                         st.status));
        end
        write_tpl(s, word, old_word);
        idle(SessionLatency + 20);
        checked++;
      end
    end
  end
  $display("INFO: %s: %0d frames, %0d with the write in the cycle of the row read", test_name,
           checked, same_cycle);
endtask

// ---- Message template written during an order --------------------------------------------

// Rewrites template 0 with other symbol bytes from cycle a + offset while
// an order that uses it is undecided. A rewrite that ends before the arm
// gives the new words, one that starts by the last go cycle aborts the
// order, and a later one leaves it with the old words.
task automatic mtpl_case(input string name, input int offset, input bit behind_host,
                         input int other_tpl);
  bytes_t         old_msg;
  bytes_t         new_msg;
  order_t         o;
  longint         a;
  longint         b;
  longint         s_at;
  longint         f_cycle;
  longint         st_at;
  bit             lane4;
  int             mark;
  int             written;
  gy_ostat_e      want;
  wire_t          w;
  frame_t         f;
  gy_ord_status_t st;
  old_msg = order_template(TypeNew, 41);
  new_msg = old_msg;
  for (int i = 11; i < 19; i++) new_msg[i] = new_msg[i] ^ 8'h55;
  written = (other_tpl >= 0) ? other_tpl : 0;
  o       = new_order(0, 0, 64'h7F00_0000 + 64'(offset + 64) + (behind_host ? 64'h100 : 64'h0));
  mark    = start_count[port_of(0)];
  b       = -1;
  if (offset < 0) begin
    write_mtpl(0, new_msg);
    b = cyc - 1;
    idle(-offset - 1);
  end
  if (behind_host) begin
    arm_behind_host(o, 200, a);
    mark = start_count[port_of(0)];
  end else begin
    a = cyc;
    fork
      begin
        arm(o.session, o.tpl, o.clid, o.orig, a);
        late_and_go(o.session, o.price, o.qty);
      end
      begin
        if (offset >= 0) begin
          wait_cycle(a + offset);
          b = cyc;
          write_mtpl(written, (other_tpl >= 0) ? tpl_bytes[other_tpl] : new_msg);
        end
      end
    join
  end
  if (behind_host) begin
    late_and_go(o.session, o.price, o.qty);
    b = cyc;
    write_mtpl(0, new_msg);
  end
  wait_start(port_of(0), mark, 60, s_at, lane4);
  wait_wire(port_of(0), s_at, w);
  wait_status(0, s_at, st_at, st);
  f_cycle = fcs_cycle(s_at, frame_len(0, 41), lane4);
  if (offset < 0 || other_tpl >= 0 || b > f_cycle - 2) begin
    want = GY_OSTAT_SENT;
  end else begin
    want = GY_OSTAT_ABORT_TEMPLATE;
  end
  $display("INFO: %s: %s arm %0d write %0d start %0d F %0d status %0d", test_name, name, a, b,
           s_at, f_cycle, st.status);
  if (st.status != want) begin
    fail($sformatf("%s: write in %0d, F %0d: status %0d, expected %0d", name, b, f_cycle,
                   st.status, want));
  end else if (want == GY_OSTAT_SENT) begin
    f = parse_frame(w.data);
    if (w.killed || !f.ok) begin
      fail($sformatf("%s: sent frame killed %0d or bad: %s", name, w.killed, f.error));
    end else begin
      for (int i = 11; i < 19; i++) begin
        if (f.payload[i] != ((offset < 0) ? new_msg[i] : old_msg[i])) begin
          fail($sformatf("%s: message byte %0d is %h, expected the %s word", name, i,
                         f.payload[i], (offset < 0) ? "new" : "old"));
          break;
        end
      end
    end
  end else if (!w.killed) begin
    fail($sformatf("%s: aborted frame ended with a terminate", name));
  end
  idle(20);
  write_mtpl(0, old_msg);
  idle(SessionLatency + 20);
endtask

task automatic test_mtpl_write_undecided();
  mtpl_case("before the arm", -1, 1'b0, -1);
  mtpl_case("two cycles before the arm", -2, 1'b0, -1);
  for (int offset = 0; offset <= 16; offset++) begin
    mtpl_case($sformatf("cycle %0d", offset), offset, 1'b0, -1);
  end
  mtpl_case("other template", 1, 1'b0, 6);
  mtpl_case("waiting behind a host frame", 0, 1'b1, -1);
endtask

// ---- NR-21: close of a session with a frame of it granted -------------------------------------
// The session closes d cycles after the grant of one of its frames, which is
// d - 1 cycles after its start character. The stand-in applies the close as
// gy_session and gy_tcprx do: state CLOSED, requests dropped and the ring
// freed in the cycle of the pulse, RCV.NXT and the ACK request cleared in the
// cycle after. A frame that meets the close up to its commit step (d <= 7,
// the start character plus 6) is killed and commits nothing, a frame that
// meets it later leaves whole with the fields read before the close, and an
// RST is never dropped. A session message cannot be granted in the cycle of
// the close, because its request is already down.

localparam int CloseCommitStep = 7;

bit [15:0] close_rtx_sum;

task automatic close_request(input int s, input gy_txk_e kind);
  case (kind)
    GY_TXK_ACK: tcprx_txsched_ack_req[s] = 1'b1;
    GY_TXK_RTX: begin
      stage[port_of(s)] = '{1'b1, gy_sess_t'(s), hot[s].snd_una, gy_len_t'(40), close_rtx_sum};
    end
    GY_TXK_KEEPALIVE: begin
      // A keepalive needs nothing outstanding
      hot[s].snd_una = hot[s].snd_nxt;
      request_msg(s, kind);
    end
    default: request_msg(s, kind);
  endcase
endtask

task automatic close_now(input int s);
  session_txspec_close_valid   = 1'b1;
  session_txspec_close_session = gy_sess_t'(s);
  hot[s].tcp_state             = GY_TCP_CLOSED;
  hot[s].ven_state             = GY_VEN_IDLE;
  hot[s].arm_ok                = 1'b0;
  hot[s].snd_una               = hot[s].snd_nxt;
  session_txsched_req_valid[s] = 1'b0;
  @(negedge clk);
  session_txspec_close_valid = 1'b0;
  rcv_nxt[s]                 = '0;
  tcprx_txsched_ack_req[s]   = 1'b0;
endtask

task automatic close_reopen(input int s);
  hot[s].tcp_state  = GY_TCP_ESTABLISHED;
  hot[s].ven_state  = GY_VEN_LIVE;
  hot[s].arm_ok     = 1'b1;
  hot[s].snd_una    = hot[s].snd_nxt - 32'd400;
  hot[s].send_limit = hot[s].snd_una + 32'd4064;
  rcv_nxt[s]        = 32'h7000_0000 + 32'(s * 32'h0101);
endtask

// One case: the frame of kind is requested on session s, and session closing
// closes d cycles after the grant, which comes latency cycles after the
// request. A negative d closes nothing and returns the latency.
task automatic close_case(input int s, input gy_txk_e kind, input int d, input int closing,
                          input int latency, output int measured);
  int        p;
  int        seen;
  int        mark;
  int        ci;
  longint    r;
  longint    g;
  longint    s_at;
  bit        lane4;
  bit        drop;
  bit        silent;
  bit [31:0] ack_before;
  wire_t     w;
  frame_t    f;
  string     name;
  p          = port_of(s);
  seen       = grant_at[p].size();
  mark       = start_count[p];
  ack_before = rcv_nxt[s];
  drop       = (d >= 0) && (closing == s) && (d <= CloseCommitStep) && (kind != GY_TXK_RST);
  silent     = (d == 0) && (closing == s) && (kind != GY_TXK_ACK) && (kind != GY_TXK_RTX);
  name       = $sformatf("session %0d kind %0d close of %0d at grant + %0d", s, kind, closing, d);
  measured   = -1;
  r          = cyc;
  close_request(s, kind);
  if (d >= 0) begin
    wait_cycle(r + latency + d);
    close_now(closing);
  end
  for (int i = 0; i < 60 && grant_at[p].size() == seen; i++) begin
    @(negedge clk);
  end
  if (silent) begin
    if (grant_at[p].size() != seen) begin
      fail($sformatf("%s: granted in %0d after its request was dropped", name, grant_at[p][seen]));
    end
    idle(SessionLatency + 20);
    close_reopen(closing);
    return;
  end
  if (grant_at[p].size() == seen) begin
    fail($sformatf("%s: never granted", name));
    return;
  end
  g        = grant_at[p][seen];
  measured = int'(g - r);
  if (d >= 0 && g != r + latency) begin
    fail($sformatf("%s: granted in %0d, expected %0d", name, g, r + latency));
  end
  wait_start(p, mark, 40, s_at, lane4);
  // The specification states the window from the start character, one
  // cycle after the grant
  if (s_at != g + 1) begin
    fail($sformatf("%s: start character in %0d, grant in %0d", name, s_at, g));
  end
  wait_wire(p, s_at, w);
  idle(5);
  ci = find_commit(p, s, g - 1);
  if (ci < 0) begin
    fail($sformatf("%s: no commit", name));
  end else if (commits[p][ci].commit.kind != kind) begin
    fail($sformatf("%s: commit of kind %0d", name, commits[p][ci].commit.kind));
  end else if (drop) begin
    if (!w.killed || commits[p][ci].commit.commit) begin
      fail($sformatf("%s: killed %0d committed %0d, expected a kill", name, w.killed,
                     commits[p][ci].commit.commit));
    end
    if (find_append(p, s, g) >= 0) begin
      fail($sformatf("%s: dropped frame appended", name));
    end
  end else begin
    f = parse_frame(w.data);
    if (w.killed || !f.ok || !commits[p][ci].commit.commit) begin
      fail($sformatf("%s: killed %0d parsed %0d committed %0d, expected a good frame", name,
                     w.killed, f.ok, commits[p][ci].commit.commit));
    end else if (kind != GY_TXK_SYN && kind != GY_TXK_RST && f.ack != ack_before) begin
      fail($sformatf("%s: ACK %08h, expected %08h", name, f.ack, ack_before));
    end
  end
  idle(SessionLatency + 20);
  if (start_count[p] != mark + 1) begin
    fail($sformatf("%s: %0d frames sent", name, start_count[p] - mark));
  end
  if (d >= 0) begin
    close_reopen(closing);
  end
endtask

task automatic test_close_pending();
  gy_txk_e kinds[10] = '{GY_TXK_ACK, GY_TXK_RTX, GY_TXK_KEEPALIVE, GY_TXK_ZWP, GY_TXK_FIN,
                         GY_TXK_HEARTBEAT, GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_SYN, GY_TXK_RST};
  int      sessions[2] = '{2, 5};
  foreach (sessions[i]) begin
    int     s;
    int     other;
    bytes_t data;
    s     = sessions[i];
    other = s + 2;
    for (int k = 0; k < 32; k++) begin
      stage_buf[port_of(s)][k] = {$urandom, $urandom};
    end
    data = {};
    for (int b = 0; b < 40; b++) begin
      data.push_back(stage_buf[port_of(s)][b/8][8*(b%8)+:8]);
    end
    close_rtx_sum = fold(sum_bytes(data, 0, 40));
    close_reopen(s);
    close_reopen(other);
    foreach (kinds[k]) begin
      int latency;
      int unused;
      close_case(s, kinds[k], -1, s, 0, latency);
      $display("INFO: %s: session %0d kind %0d granted %0d cycles after its request", test_name, s,
               kinds[k], latency);
      if (latency < 0) begin
        continue;
      end
      for (int d = 0; d <= CloseCommitStep + 2; d++) begin
        close_case(s, kinds[k], d, s, latency, unused);
      end
      close_case(s, kinds[k], 2, other, latency, unused);
    end
  end
endtask

task automatic run_test(input string name);
  case (name)
    "tx_order_idle":        test_order_idle();
    "tx_order_idle_ack":    test_order_idle_ack();
    "tx_order_busy":        test_order_busy();
    "tx_late_deadline":     test_late_deadline();
    "tx_go_deadline_lane0": test_go_deadline_lane0();
    "tx_go_deadline_lane4": test_go_deadline_lane4();
    "tx_refuse_release":    test_refuse_release();
    "tx_send_limit_go":     test_send_limit_go();
    "tx_exempt":            test_exempt();
    "tx_checksums":         test_checksums();
    "tx_throttle":          test_throttle();
    "tx_rtx":               test_rtx();
    "tx_arm_checks":        test_arm_checks();
    "tx_host":              test_host();
    "tx_host_short":        test_host_short();
    "tx_append_timing":     test_append_timing();
    "tx_ord_start_fields":  test_ord_start_fields();
    "tx_back_to_back":      test_back_to_back();
    "tx_reset_traffic":     test_reset_traffic();
    "tx_arm_send_limit":    test_arm_send_limit();
    "tx_recent_rtx":        test_recent_rtx();
    "tx_rtx_tag_cut":       test_rtx_tag_cut();
    "tx_tpl_write_live":    test_tpl_write_live();
    "tx_mtpl_write_undecided": test_mtpl_write_undecided();
    "tx_close_pending":     test_close_pending();
    default:                fail("unknown test");
  endcase
endtask
