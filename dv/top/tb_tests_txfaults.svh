// =============================================================================
// tb_tests_txfaults.svh : Transmit, timer and command edge-case tests
// =============================================================================

  // ---- Transmit segment monitor ----------------------------------------------------------

  localparam int TXF_FIN = 8'h01;
  localparam int TXF_SYN = 8'h02;
  localparam int TXF_RST = 8'h04;
  localparam int TXF_ACK = 8'h10;

  localparam string TXF_ALLOW = {"same ports,ACKed segment,not captured,retransmission,",
                                 "out-of-order,Previous segment,Dup,Zero Window,Zero window,",
                                 "ZeroWindow,window full,completely full,Keep-Alive,keep-alive,",
                                 "Window update,Window Update"};

  typedef struct {
    longint      start;
    int          session;
    int unsigned seq;
    int unsigned ack;
    int          flags;
    int          pay_len;
    int          window;
    bit          killed;
  } txf_seg_t;

  bit           txf_on = 1'b0;
  txf_seg_t     txf_segs[$];
  bit           txf_in_frame[PORTS];
  bit           txf_killed[PORTS];
  int           txf_skip[PORTS];
  longint       txf_start[PORTS];
  byte unsigned txf_bytes[PORTS][$];

  function automatic int txf_word(input int p, input int at);
    return (int'(txf_bytes[p][at]) << 8) | int'(txf_bytes[p][at+1]);
  endfunction

  function automatic int unsigned txf_long(input int p, input int at);
    return (32'(txf_word(p, at)) << 16) | 32'(txf_word(p, at + 2));
  endfunction

  // TCP segments of the sessions, matched by the engine's port
  function automatic void txf_frame_end(input int p);
    txf_seg_t seg;
    int       eth = 14, ip, tcp, total, port;
    if (txf_bytes[p].size() < 54) return;
    if (txf_word(p, 12) == 'h8100) eth = 18;
    if (txf_word(p, eth - 2) != 'h0800) return;
    ip = eth;
    if (txf_bytes[p][ip+9] != 8'd6) return;
    total = txf_word(p, ip + 2);
    tcp = ip + 4 * int'(txf_bytes[p][ip] & 8'h0F);
    port = txf_word(p, tcp) - ENGINE_PORT_BASE;
    if (port < 0 || port >= int'(SESSIONS)) return;
    seg.start   = txf_start[p];
    seg.session = port;
    seg.seq     = txf_long(p, tcp + 4);
    seg.ack     = txf_long(p, tcp + 8);
    seg.flags   = int'(txf_bytes[p][tcp+13]);
    seg.pay_len = total - (tcp - ip) - 4 * int'(txf_bytes[p][tcp+12] >> 4);
    seg.window  = txf_word(p, tcp + 14);
    seg.killed  = txf_killed[p];
    txf_segs.push_back(seg);
  endfunction

  always @(posedge clk) begin : txf_monitor
    logic [7:0] data;
    if (txf_on && rst_n && !finished)
      for (int p = 0; p < PORTS; p++)
        for (int lane = 0; lane < 8; lane++) begin
          data = xgmii_tx_data[p][8*lane+:8];
          if (xgmii_tx_ctrl[p][lane] && data == GY_XGMII_START) begin
            txf_in_frame[p] = 1'b1;
            txf_killed[p] = 1'b0;
            txf_skip[p] = 7;
            txf_start[p] = cycle;
            txf_bytes[p].delete();
          end else if (txf_in_frame[p]) begin
            if (xgmii_tx_ctrl[p][lane]) begin
              if (data == GY_XGMII_ERROR) begin
                txf_killed[p] = 1'b1;
              end else begin
                if (data == GY_XGMII_TERM) txf_frame_end(p);
                txf_in_frame[p] = 1'b0;
              end
            end else if (txf_skip[p] > 0) begin
              txf_skip[p]--;
            end else begin
              txf_bytes[p].push_back(data);
            end
          end
        end
  end

  task automatic txf_watch();
    /*verilator no_inline_task*/
    txf_segs.delete();
    txf_on = 1'b1;
  endtask

  function automatic string txf_text(input txf_seg_t seg);
    return $sformatf("flags %02h SEQ %h ACK %h length %0d in cycle %0d", seg.flags, seg.seq,
                     seg.ack, seg.pay_len, seg.start);
  endfunction

  // ---- Host frame of one transfer -----------------------------------------------------

  // Each short host frame leaves padded to 60 bytes and the 100-byte frame
  // behind it follows. An order and the ACK of venue data come next, so a
  // transmit side that stops after a short frame is seen three ways.
  task automatic t_host_short_frame();
    /*verilator no_inline_task*/
    max_cycles = 600_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    setup_session(0);
    quiesce(0);

    for (int len = 1; len <= 8; len++) begin
      longint t0;
      void'(gy_env_host_send(0, len, 1));
      void'(gy_env_host_send(0, 100, 2));
      t0 = cycle;
      while (gy_env_host_pending() != 0 && cycle - t0 < 2000) @(posedge clk);
      if (gy_env_host_pending() != 0) begin
        fail($sformatf({"host frame of %0d bytes in one transfer, then one of 100 bytes: ",
                        "%0d of the two not sent within 2,000 cycles, the first padded to 60 ",
                        "bytes and the second whole expected"}, len, gy_env_host_pending()));
        finish_test("");
        return;
      end
      one_order(0, 64'd31000 + 64'(len));
      venue_mix(0, 3);
      quiesce(0);
    end
    check_tx_counters(0);
    finish_test("");
  endtask

  // ---- Zero window ------------------------------------------------------------------------

  // Heartbeat interval 1 ms, keepalive at twice that and a 2 ms RTO floor,
  // at 1,024 steps a tick
  task automatic zero_window_setup();
    /*verilator no_inline_task*/
    bit ok;
    max_cycles = 600_000;
    reset_and_wait();
    set_tick_step(1024);
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 1, 16'hFFFF, 0,
                      32'h03E8_03E8, 32'h0, 32'h0008_0002);
    open_session(0, ok);
    if (!ok) begin
      finish_test("");
      return;
    end
    quiesce(0);
  endtask

  // The next heartbeat is acknowledged with a zero window
  task automatic zero_window_close();
    /*verilator no_inline_task*/
    longint beats = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    bit     ok;
    gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
    wait_peer_count(0, PEER_HEARTBEATS_RX, beats, 3 * SES_MS, ok);
    if (!ok) begin
      fail("no heartbeat to acknowledge with the zero window");
      finish_test(TXF_ALLOW);
      return;
    end
    wait_cycles(200);
  endtask

  // The venue's window opens with no update. The engine must probe it, or
  // send a keepalive since nothing is outstanding, and the venue's answer
  // lets the held heartbeat go.
  task automatic t_zero_window_probe();
    /*verilator no_inline_task*/
    longint beats, keepalives, t_open;
    bit     ok;
    zero_window_setup();
    zero_window_close();

    wait_cycles(int'(2 * SES_MS));
    beats = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    keepalives = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
    gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
    t_open = cycle;
    wait_peer_count(0, PEER_HEARTBEATS_RX, beats, 20 * SES_MS, ok);
    $display("MEASURE %s zero_window_probe open_to_heartbeat_cycles=%0d keepalives=%0d", run_name,
             ok ? cycle - t_open : -1, gy_env_peer_query(0, PEER_KEEPALIVES_RX) - keepalives);
    if (!ok) begin
      fail($sformatf({"window opened at the venue without an update: no heartbeat within 20 ms ",
                      "(%0d keepalives, %0d heartbeats since the zero window), a probe or ",
                      "keepalive within a few ms and the held heartbeat after its answer expected"},
                     gy_env_peer_query(0, PEER_KEEPALIVES_RX) - keepalives,
                     gy_env_peer_query(0, PEER_HEARTBEATS_RX) - beats));
      finish_test(TXF_ALLOW);
      return;
    end
    if (cycle - t_open > 8 * SES_MS)
      fail($sformatf("heartbeat %0d cycles after the window opened, within 8 ms expected",
                     cycle - t_open));
    quiesce(0);
    finish_test(TXF_ALLOW);
  endtask

  // A window update reopens the window after 3 ms of zero window. The held
  // heartbeat then leaves, and a keepalive may only follow 1 ms or more
  // after the last segment received (a 2 ms timer counted from it).
  task automatic t_zero_window_keepalive();
    /*verilator no_inline_task*/
    localparam int History = 32;
    localparam int Flight  = 24;
    longint beats, keepalives, t_update, gap, least = -1;
    longint term_at[History];
    bit     ok;
    zero_window_setup();
    zero_window_close();

    wait_cycles(int'(3 * SES_MS));
    beats = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    gy_env_peer(0, PEER_SET_WINDOW, 1 << 20, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    t_update = cycle;
    keepalives = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
    foreach (term_at[k]) term_at[k] = gy_env_model_query(0, MODEL_SEG_TERM_AT);

    // The keepalive is counted from the last segment received well before
    // it reached the venue, because one that arrived while it was on the
    // wire cannot have started it.
    while (cycle - t_update < 6 * SES_MS) begin
      @(posedge clk);
      term_at[cycle % History] = gy_env_model_query(0, MODEL_SEG_TERM_AT);
      if (gy_env_peer_query(0, PEER_KEEPALIVES_RX) != keepalives) begin
        keepalives = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
        gap = gy_env_peer_query(0, PEER_KA_LAST) - term_at[(cycle - Flight) % History];
        if (least < 0 || gap < least) least = gap;
        if (gap < SES_MS - 300)
          fail($sformatf({"keepalive reached the venue in cycle %0d, %0d cycles after the last ",
                          "segment received, at least 1 ms (%0d cycles) expected"},
                         gy_env_peer_query(0, PEER_KA_LAST), gap, SES_MS));
      end
    end
    if (gy_env_peer_query(0, PEER_HEARTBEATS_RX) == beats)
      fail("no heartbeat after the window update");
    $display("MEASURE %s zero_window_keepalive least_gap_cycles=%0d heartbeats=%0d", run_name,
             least, gy_env_peer_query(0, PEER_HEARTBEATS_RX) - beats);
    quiesce(0);
    finish_test(TXF_ALLOW);
  endtask

  // ---- Commands during a reconnect wait with the RST held -------------------------------

  localparam int HELD_LINKS   = 200;
  localparam int HELD_OPEN_AT = 40;
  localparam int HELD_CMD_AT  = 85;
  localparam int HELD_TAIL    = 400;

  bit held_stop;

  // Orders of sessions 1 to 4 on port 0, each armed in cycle F - 2 of the
  // one before, so that the port never frees for a lower-priority frame
  task automatic held_chain(input longint unsigned base, output int links, output int cause);
    /*verilator no_inline_task*/
    ord_req_t req[HELD_LINKS];
    ord_res_t res[HELD_LINKS];
    bit       done[HELD_LINKS];
    links = 0;
    cause = 0;
    for (int i = 0; i < HELD_LINKS && !held_stop; i++) begin
      int s = 1 + i % 4;
      req[i] = new_order(s, base + 64'(i));
      req[i].expect_idle   = 1'b0;
      req[i].expect_status = -1;
      req[i].check_frame   = 1'b0;
      req[i].go_off        = -2;
      done[i]              = 1'b0;
      order_fcs_cycle[s]   = -1;
      fork
        automatic int link = i;
        begin
          do_order(req[link], res[link]);
          done[link] = 1'b1;
        end
      join_none
      links++;
      while (!done[i] && order_fcs_cycle[s] < 0) @(posedge clk);
      if (order_fcs_cycle[s] < 0) begin
        cause = res[i].cause;
        break;
      end
      wait_until(order_fcs_cycle[s] - 2);
    end
    wait fork;
  endtask

  // Session 0 loses an order and reaches its retry limit of 1 while the
  // chain holds port 0, so its RST waits and the reconnect wait shows in
  // cycle c. Open is written in c + 40 and close or reset in c + 85, both
  // before the RST leaves. The later command replaces the held open, so the
  // session must stay CLOSED and disarmed with no SYN.
  task automatic held_open_case(input int cmd, input string kind);
    /*verilator no_inline_task*/
    localparam int F = 2;
    logic [31:0] state;
    longint      due, c = -1, rsts, syns, rst_at, t0;
    int          links, cause;
    bit          ok;

    max_cycles = 2_000_000;
    reset_and_wait();
    set_tick_step(3125);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h03E8_03E8, (32'(F) << 16) | 32'(F), 32'h0001_0001);
    open_session(0, ok);
    if (!ok) begin
      finish_test("");
      return;
    end
    for (int s = 1; s <= 4; s++) begin
      note_session(s, 0, 1'b0);
      setup_session(s, 0, 1'b0, 32'h2000_0000 + 32'(s) * 32'h0100_0000,
                    32'h7100_0000 + 32'(s) * 32'h0100_0000);
    end
    for (int s = 0; s <= 4; s++) quiesce(s);

    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    one_order(0, 64'd33001);
    t0 = cycle;
    while (gy_env_model_query(0, MODEL_TX_TIMEOUTS) < 1 && cycle - t0 < 20 * SES_MS)
      wait_cycles(10);
    due = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
    if (gy_env_model_query(0, MODEL_TX_TIMEOUTS) < 1 || due < 0) begin
      fail("no first timeout of the lost order");
      finish_test(RST_ALLOW);
      return;
    end
    rsts = gy_env_peer_query(0, PEER_RST_RX);
    syns = gy_env_peer_query(0, PEER_SYNS);

    held_stop = 1'b0;
    wait_until(due - 200);
    fork
      held_chain(64'd33100, links, cause);
      begin
        csr_write(R_SESSION_SELECT, 32'd0);
        while (cycle < due + 4 * SES_MS) begin
          csr_read(R_SESSION_STATE, state);
          if (state[3:0] == 4'(GY_TCP_CLOSED) && state[9]) begin
            c = cycle;
            break;
          end
        end
        if (c >= 0) begin
          gy_env_set_live(0, 0);
          wait_until(c + HELD_OPEN_AT);
          session_cmd(0, 1);
          gy_env_recon_open(0);
          wait_until(c + HELD_CMD_AT);
          session_cmd(0, cmd);
          gy_env_recon_disarm(0);
          if (gy_env_peer_query(0, PEER_RST_RX) != rsts)
            fail($sformatf({"%s: the RST of the retry limit left before the %s command, ",
                            "so the case was not reached"}, kind, kind));
          wait_until(c + HELD_CMD_AT + HELD_TAIL);
        end
        held_stop = 1'b1;
      end
    join
    $display("MEASURE %s %s reconnect_wait_at=%0d links=%0d last_cause=%0d", run_name, kind, c,
             links, cause);
    if (c < 0) begin
      fail($sformatf("%s: SESSION_STATE never showed CLOSED with the reconnect wait", kind));
      finish_test(RST_ALLOW);
      return;
    end

    t0 = cycle;
    while (gy_env_peer_query(0, PEER_RST_RX) == rsts && cycle - t0 < 4000) @(posedge clk);
    if (gy_env_peer_query(0, PEER_RST_RX) == rsts)
      fail($sformatf("%s: no RST after the chain", kind));
    rst_at = cycle;
    wait_cycles(int'(longint'(2 * F) * SES_MS + 4 * timer_slack()));
    if (gy_env_peer_query(0, PEER_SYNS) != syns)
      fail($sformatf({"%s after an open held behind the RST: SYN %0d cycles after the RST, ",
                      "none expected because the %s command replaces the held open"},
                     kind, gy_env_peer_query(0, PEER_SYN_AT) - rst_at, kind));
    session_state(0, state);
    if (state[3:0] != 4'(GY_TCP_CLOSED) || state[9] || state[8])
      fail($sformatf("%s: state %h, CLOSED and disarmed with no reconnect wait expected", kind,
                     state));
    for (int s = 1; s <= 4; s++) quiesce(s);
    finish_test(RST_ALLOW);
  endtask

  // ---- Cancel whose new ID is held -----------------------------------------------------------

  // A cancel carries a client order ID of its own, and one that a live order
  // of any session holds is refused DUP_ID ahead of UNKNOWN_ORIG.
  task automatic t_cancel_dup_id();
    /*verilator no_inline_task*/
    localparam longint unsigned Held  = 64'd34001;
    localparam longint unsigned Other = 64'd34002;
    ord_req_t r;
    ord_res_t res;
    max_cycles = 600_000;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    note_session(1, 0, 1'b0);
    setup_session(0);
    setup_session(1, 0, 1'b0, 32'h2000_0000, 32'h7100_0000);
    quiesce(0);
    quiesce(1);
    one_order(0, Held);
    quiesce(0);

    // original unknown
    r = new_order(1, Held, 1);
    r.orig = 64'd34999;
    r.expect_status = -1;
    do_order(r, res);
    if (res.cause != int'(GY_REFUSE_DUP_ID))
      fail($sformatf({"cancel on session 1 with the new ID %0d of a live order of session 0 ",
                      "and an unknown original: cause %0d, DUP_ID (%0d) expected"}, Held,
                     res.cause, int'(GY_REFUSE_DUP_ID)));
    quiesce(1);

    // original found
    one_order(1, Other);
    quiesce(1);
    r = new_order(1, Held, 1);
    r.orig = Other;
    r.expect_status = -1;
    r.check_frame = 1'b0;
    do_order(r, res);
    if (res.cause != int'(GY_REFUSE_DUP_ID))
      fail($sformatf({"cancel on session 1 of its order %0d with the new ID %0d of a live ",
                      "order of session 0: cause %0d status %0d, DUP_ID (%0d) expected"}, Other,
                     Held, res.cause, res.status, int'(GY_REFUSE_DUP_ID)));
    quiesce(0);
    quiesce(1);
    finish_test("");
  endtask

  // ---- SYN-ACK that does not acknowledge the SYN ----------------------------------------

  // RFC 9293, section 3.10.7.3: in SYN-SENT a SYN-ACK with SEG.ACK =< ISS or
  // SEG.ACK > SND.NXT is dropped, and the engine sends no RST either. Both
  // cases are offered, then an RST of the SYN closes the session and it
  // opens as usual.
  task automatic t_synack_bad_ack();
    /*verilator no_inline_task*/
    int          offsets[2] = '{32'h0001_0000, -1};
    logic [31:0] state;
    bit          ok;
    max_cycles = 1_500_000;
    rst_session(32'h03E8_03E8, 32'h0);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 2, 0, 0);
    session_cmd(0, 1);
    gy_env_recon_open(0);
    wait_peer_count(0, PEER_SYNS, 0, 5000, ok);
    if (!ok) fail("no SYN after the open command");
    rst_state(0, int'(GY_TCP_SYN_SENT), "syn_sent");

    foreach (offsets[k]) begin
      int unsigned iss = 32'(gy_env_peer_query(0, PEER_LAST_SYN_SEQ));
      txf_watch();
      gy_env_peer(0, PEER_SEND_SYNACK_AT, longint'(offsets[k]), 0, 0);
      wait_cycles(RST_QUIET);
      foreach (txf_segs[i])
        if (txf_segs[i].session == 0 && !(txf_segs[i].flags & TXF_SYN))
          fail($sformatf({"SYN-ACK in SYN-SENT with ACK ISS + 1 %s %0d (%h): answered by %s, ",
                          "nothing expected"}, offsets[k] < 0 ? "-" : "+",
                         offsets[k] < 0 ? -offsets[k] : offsets[k],
                         iss + 32'd1 + 32'(offsets[k]), txf_text(txf_segs[i])));
      session_state(0, state);
      if (state[3:0] != 4'(GY_TCP_SYN_SENT))
        fail($sformatf("state %h after a SYN-ACK of a wrong ACK, SYN-SENT expected", state));
    end
    txf_on = 1'b0;

    rst_probe(0, "syn_sent_of_the_syn", 12345, RST_ACK | RST_CLOSE, 0, 1'b1);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 0, 0, 0);
    reopen(0);
    one_order(0, 64'd35001);
    quiesce(0);
    check_tcp_registers(0);
    // tshark reads a SYN-ACK whose ACK is not ISS + 1 as one that takes TFO data
    finish_test({RST_ALLOW, ",accepting TFO data"});
  endtask

  // ---- Resend order at a timeout -------------------------------------------------------

  // The venue takes nothing after the close command's LOGOUT and FIN. At
  // every timeout the first segment sent again must start at SND.UNA
  // (RFC 6298, section 5.4), the LOGOUT ahead of the FIN.
  task automatic t_timeout_resend_order();
    /*verilator no_inline_task*/
    logic [31:0] una;
    int unsigned hi;
    longint      rsts, t0, last = -1;
    int          rounds = 0;
    bit          prev_resend = 1'b0, ok;
    max_cycles = 600_000;
    reset_and_wait();
    set_tick_step(1024);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h03E8_03E8, 32'h0, 32'h0002_0001);
    open_session(0, ok);
    if (!ok) begin
      finish_test("");
      return;
    end
    quiesce(0);
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_SND_UNA, una);
    rsts = gy_env_peer_query(0, PEER_RST_RX);

    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    txf_watch();
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    t0 = cycle;
    while (gy_env_peer_query(0, PEER_RST_RX) == rsts && cycle - t0 < 40 * SES_MS) wait_cycles(50);
    if (gy_env_peer_query(0, PEER_RST_RX) == rsts)
      fail("no RST at the retry limit within 40 ms of the close");
    txf_on = 1'b0;

    // A segment below the highest sequence sent is a resend, and the first
    // resend after new data or a pause opens a timeout round.
    hi = una;
    foreach (txf_segs[i]) begin
      txf_seg_t    seg = txf_segs[i];
      int unsigned len;
      bit          resend;
      if (seg.session != 0 || seg.killed || (seg.flags & (TXF_SYN | TXF_RST))) continue;
      len = 32'(seg.pay_len) + ((seg.flags & TXF_FIN) ? 32'd1 : 32'd0);
      if (len == 0) continue;
      resend = int'(seg.seq - hi) < 0;
      if (resend && (!prev_resend || seg.start - last > 200)) begin
        rounds++;
        $display("MEASURE %s timeout_resend_order round %0d first %s", run_name, rounds,
                 txf_text(seg));
        if (seg.seq != una)
          fail($sformatf({"timeout %0d: first segment sent again is %s, SEQ at SND.UNA %h ",
                          "(the LOGOUT) expected"}, rounds, txf_text(seg), una));
      end
      if (int'(seg.seq + len - hi) > 0) hi = seg.seq + len;
      prev_resend = resend;
      last = seg.start;
    end
    if (rounds < 2)
      fail($sformatf("%0d timeout rounds seen before the RST, 2 expected at a retry limit of 2",
                     rounds));
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    wait_cycles(RST_SETTLE);
    finish_test(RST_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_txfault_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "host_short_frame":      t_host_short_frame();
      "zero_window_probe":     t_zero_window_probe();
      "zero_window_keepalive": t_zero_window_keepalive();
      "close_held_open":       held_open_case(2, "close");
      "reset_held_open":       held_open_case(3, "reset");
      "cancel_dup_id":         t_cancel_dup_id();
      "synack_bad_ack":        t_synack_bad_ack();
      "timeout_resend_order":  t_timeout_resend_order();
      default:                 found = 1'b0;
    endcase
  endtask
