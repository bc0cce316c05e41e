// =============================================================================
// tb_tests_command.svh : Held open, framing error and timeout FIN tests
// =============================================================================

  // ---- Segments on the transmit port ------------------------------------------------

  typedef struct {
    longint      cycle;
    logic [31:0] seq;
    int          pay_len;
    logic [7:0]  flags;
  } cmd_seg_t;

  localparam logic [7:0] CMD_FIN = 8'h01;
  localparam logic [7:0] CMD_RST = 8'h04;

  localparam string CMD_ALLOW = {"same ports,ACKed segment,not captured,retransmission,",
                                 "out-of-order,Previous segment,Dup"};

  cmd_seg_t cmd_segs[$];
  bit       cmd_watch;

  // Every TCP frame on a port whose payload, FIN or RST takes sequence space
  // or ends the connection, decoded from the XGMII transmit lanes
  task automatic cmd_watch_port(input int port);
    /*verilator no_inline_task*/
    logic [7:0] bytes[$];
    bit         in_frame = 1'b0;
    forever begin
      @(posedge clk);
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] data = xgmii_tx_data[port][8*lane+:8];
        logic       ctrl = xgmii_tx_ctrl[port][lane];
        if (!in_frame) begin
          if (ctrl && data == GY_XGMII_START) begin
            in_frame = 1'b1;
            bytes.delete();
          end
        end else if (ctrl) begin
          in_frame = 1'b0;
          if (data == GY_XGMII_TERM && cmd_watch) cmd_decode(bytes);
        end else begin
          bytes.push_back(data);
        end
      end
    end
  endtask

  // Preamble and SFD are the 7 bytes after the start character
  task automatic cmd_decode(ref logic [7:0] bytes[$]);
    /*verilator no_inline_task*/
    cmd_seg_t seg;
    int       ip, tcp, ihl, doff, total;
    ip = 7 + 14;
    if (bytes.size() < 7 + 60) return;
    if (bytes[7+12] == 8'h81 && bytes[7+13] == 8'h00) ip += 4;
    if (bytes[ip-2] != 8'h08 || bytes[ip-1] != 8'h00 || bytes[ip+9] != 8'd6) return;
    ihl   = 4 * int'(bytes[ip][3:0]);
    total = int'({bytes[ip+2], bytes[ip+3]});
    tcp   = ip + ihl;
    doff  = 4 * int'(bytes[tcp+12][7:4]);
    seg.cycle   = cycle;
    seg.seq     = {bytes[tcp+4], bytes[tcp+5], bytes[tcp+6], bytes[tcp+7]};
    seg.flags   = bytes[tcp+13];
    seg.pay_len = total - ihl - doff;
    if (seg.pay_len > 0 || (seg.flags & (CMD_FIN | CMD_RST)) != 0) cmd_segs.push_back(seg);
  endtask

  // ---- Close or reset after an open held behind an RST ------------------------------

  // Orders of sessions 1 to 4 are armed each in cycle F - 2 of the one before,
  // so the port stays reserved and a session message of session 0 waits.
  task automatic cmd_chain(ref bit stop, ref longint unsigned clid, ref longint unsigned filled[$],
                           ref int unsigned qty[$], ref int owner[$], output int links,
                           output bit broken);
    /*verilator no_inline_task*/
    ord_req_t req[$];
    ord_res_t res[$];
    bit       done[$];
    longint   fcs_prev;
    int       s;
    links  = 0;
    broken = 1'b0;
    while (!stop) begin
      automatic int link = links;
      s = 1 + links % 4;
      req.push_back(new_order(s, clid++));
      res.push_back('{cause: -1, status: -1, arm_cycle: -1, start_cycle: -1, lane4: 0,
                      fcs_cycle: -1, status_cycle: -1, late_cycle: -1, go_cycle: -1});
      done.push_back(1'b0);
      req[link].expect_idle   = 1'b0;
      req[link].expect_status = -1;
      req[link].go_off        = -2;
      fcs_prev = order_fcs_cycle[s];
      fork
        begin
          do_order(req[link], res[link]);
          done[link] = 1'b1;
        end
      join_none
      links++;
      while (!done[link] && order_fcs_cycle[s] == fcs_prev) @(posedge clk);
      if (order_fcs_cycle[s] == fcs_prev) begin
        broken = 1'b1;
        break;
      end
      wait_until(order_fcs_cycle[s] - 2);
    end
    wait fork;
    foreach (res[i]) begin
      if (res[i].cause != 0 || res[i].status != 0) broken = 1'b1;
      else begin
        filled.push_back(req[i].clid);
        qty.push_back(req[i].qty);
        owner.push_back(req[i].session);
      end
    end
  endtask

  // One pass. Session 0 loses an order and reaches its retry limit while the
  // chain holds the port, so its RST waits and the reconnect wait starts. An
  // open is written 40 cycles after the wait shows, and cmd (close or reset)
  // gap cycles after the open, both before the RST leaves. The command
  // replaces the held open (Interface Specification, section 5.2), so no
  // SYN may follow the RST and the session stays CLOSED and disarmed.
  task automatic cmd_held_open_pass(input int cmd, input int gap, ref longint unsigned clid);
    /*verilator no_inline_task*/
    localparam int OpenAfter = 40;
    localparam int ChainAfter = 400;
    string           kind = $sformatf("%s_gap%0d", cmd == 2 ? "close" : "reset", gap);
    longint unsigned filled[$];
    int unsigned     qty[$];
    int              owner[$];
    logic [31:0]     state;
    longint          timeouts, due, c = -1, t_open = -1, t_cmd = -1, rsts, syns;
    int              links;
    bit              stop = 1'b0, broken, ok, rst_early = 1'b0;

    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    timeouts = gy_env_model_query(0, MODEL_TX_TIMEOUTS);
    one_order(0, clid++);
    due = cycle + 4 * SES_MS;
    while (gy_env_model_query(0, MODEL_TX_TIMEOUTS) == timeouts && cycle < due) wait_cycles(10);
    if (gy_env_model_query(0, MODEL_TX_TIMEOUTS) == timeouts) begin
      fail($sformatf("%s: no first timeout of the lost order in the model", kind));
      finish_test(CMD_ALLOW);
    end
    due = gy_env_model_query(0, MODEL_TX_TIMER_DUE);
    rsts = gy_env_peer_query(0, PEER_RST_RX);
    syns = gy_env_peer_query(0, PEER_SYNS);
    wait_until(due - 100);

    fork
      cmd_chain(stop, clid, filled, qty, owner, links, broken);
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
          void'(gy_env_recon_loss(0));
          wait_until(c + OpenAfter);
          t_open = cycle;
          session_cmd(0, 1);
          gy_env_recon_open(0);
          wait_until(t_open + gap);
          t_cmd = cycle;
          session_cmd(0, cmd);
          gy_env_recon_disarm(0);
          if (gy_env_peer_query(0, PEER_RST_RX) != rsts) rst_early = 1'b1;
          wait_cycles(ChainAfter);
        end
        stop = 1'b1;
      end
    join

    $display("MEASURE %s held_open %s wait_shown=%0d open=%0d command=%0d links=%0d", run_name,
             kind, c, t_open, t_cmd, links);
    if (c < 0) fail($sformatf("%s: no reconnect wait after the retry limit", kind));
    if (broken) fail($sformatf("%s: an order of the chain was refused or not sent", kind));
    if (rst_early) fail($sformatf("%s: the RST left before the command, the chain did not hold it",
                                  kind));
    wait_peer_count(0, PEER_RST_RX, rsts, 2000, ok);
    if (!ok) fail($sformatf("%s: no RST after the chain ended", kind));
    gy_env_peer(0, PEER_SET_DEAF, 0, 0, 0);
    expect_no_reconnect(0, kind, 2);
    if (gy_env_peer_query(0, PEER_SYNS) != syns)
      fail($sformatf("%s: a SYN followed the RST", kind));

    // the chained orders are filled, so the order table does not fill up
    while (filled.size() > 0)
      gy_env_peer(owner.pop_front(), PEER_SEND_FILL_LEAVES, longint'(filled.pop_front()),
                  longint'(qty.pop_front()), 0);
    for (int s = 1; s < 5; s++) quiesce(s);
  endtask

  // Every gap from 45 to 56 cycles for both commands. The held open goes
  // round the session pipeline about every 11 cycles, so the command meets
  // it in every stage and in the flags.
  task automatic t_cmd_held_open();
    /*verilator no_inline_task*/
    longint unsigned clid = 64'd81000;
    bit              ok;
    max_cycles = 4_000_000;
    reset_and_wait();
    set_tick_step(3125);
    for (int s = 0; s < 5; s++) note_session(s, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    // retry limit 1, RTO floor 1 ms, F = M = 2 ms
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h03E8_03E8, (32'd2 << 16) | 32'd2, 32'h0001_0001);
    for (int s = 1; s < 5; s++)
      configure_session(s, 0, 1'b0, 32'h2000_0000 + 32'(s) * 32'h0100_0000,
                        32'h7100_0000 + 32'(s) * 32'h0100_0000);
    for (int s = 0; s < 5; s++) begin
      open_session(s, ok);
      if (!ok) finish_test("");
    end
    for (int s = 0; s < 5; s++) quiesce(s);

    for (int pass = 0; pass < 24; pass++) begin
      if (pass > 0) reopen(0);
      cmd_held_open_pass(pass < 12 ? 2 : 3, 45 + pass % 12, clid);
    end
    finish_test(CMD_ALLOW);
  endtask

  // ---- LOGIN_ACCEPT and a framing error in one segment ------------------------------

  // After a reconnect the venue answers the LOGIN with one segment of a
  // LOGIN_ACCEPT and four LOGOUTs. The fourth LOGOUT is the fifth session
  // message of the connection, a framing error at its last byte. The accept
  // and the first three LOGOUTs end before it and keep their records
  // (Interface Specification, section 4.4), so the accept loads
  // SESSION_OUT_VSEQ and starts the lost-order sweep before the error ends
  // the connection, which is then not reopened.
  task automatic t_login_frame_err();
    /*verilator no_inline_task*/
    localparam int Figure = 1;
    longint      logins, rsts, at, pending_max = 0;
    int          len;
    logic [31:0] state;
    bit          ok;
    max_cycles = 3_000_000;
    reset_and_wait();
    set_tick_step(64);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h0001_0001, (32'd2 << 16) | 32'd1, 32'h0001_0001);
    open_session(0, ok);
    if (!ok) finish_test("");
    venue_mix(0, 6);
    quiesce(0);

    // orders that the venue takes and never answers
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    one_order(0, 64'd82001);
    one_order(0, 64'd82002);
    one_order(0, 64'd82003);
    quiesce(0);

    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    gy_env_peer(0, PEER_SET_ACCEPT_FIGURE, Figure, 0, 0);
    logins = gy_env_peer_query(0, PEER_LOGINS);
    venue_rst(0);
    expect_reconnect(0, "login_frame_err", 0, 1'b0);
    wait_peer_count(0, PEER_LOGINS, logins, 4 * SES_MS, ok);
    if (!ok) begin
      fail("no LOGIN after the reconnect");
      finish_test(CMD_ALLOW);
    end
    for (int i = 0; i < 4; i++) gy_env_peer(0, PEER_SEND_LOGOUT, 0, 0, 0);
    rsts = gy_env_peer_query(0, PEER_RST_RX);
    len = int'(gy_env_peer_query(0, PEER_UNSENT));
    if (len != 11 + 4 * 3) fail($sformatf("venue holds %0d bytes, accept and four LOGOUTs expected", len));
    if (gy_env_peer_segment(0, len, 0) != len) fail("segment not sent whole");

    at = -1;
    csr_write(R_SESSION_SELECT, 32'd0);
    for (int n = 0; n < 400 && at < 0; n++) begin
      if (gy_env_model_query(0, MODEL_LOST_PENDING) > pending_max)
        pending_max = gy_env_model_query(0, MODEL_LOST_PENDING);
      csr_read(R_SESSION_STATE, state);
      if (state[3:0] == 4'(GY_TCP_CLOSED)) at = cycle;
      else wait_cycles(20);
    end
    if (at < 0) fail($sformatf("session not CLOSED after the framing error, state %h", state));
    if (!gy_env_model_query(0, MODEL_FRAME_ERR)) fail("the model saw no framing error");
    wait_peer_count(0, PEER_RST_RX, rsts, 2000, ok);
    if (!ok) fail("no RST after the framing error");
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    wait_cycles(2000);
    csr_expect(R_OUT_VSEQ, 32'(gy_env_model_query(0, MODEL_OUT_VSEQ)));
    if (gy_env_model_query(0, MODEL_LOST_PENDING) != 0)
      fail($sformatf("%0d lost-order events of the sweep never reported",
                     gy_env_model_query(0, MODEL_LOST_PENDING)));
    $display("MEASURE %s login_frame_err out_vseq=%0d lost_pending_max=%0d order_events=%0d",
             run_name, gy_env_model_query(0, MODEL_OUT_VSEQ), pending_max, evt_count);
    expect_no_reconnect(0, "login_frame_err", 2);
    finish_test(CMD_ALLOW);
  endtask

  // ---- FIN sent again after the data below it ---------------------------------------

  // A close sends the LOGOUT at SND.UNA and the FIN above it, and the venue
  // acknowledges neither. At every timeout the session resends from SND.UNA
  // (Interface Specification, section 5.4, and RFC 6298, 5.4), so each round
  // is the LOGOUT and then the FIN, and the retry limit of 2 ends the
  // connection with an RST after the second round sent again.
  task automatic t_fin_after_rtx();
    /*verilator no_inline_task*/
    localparam int Limit = 2;
    logic [31:0] una;
    longint      t_close, timeouts;
    int          rounds = 0, pos;
    bit          ok, rst_seen = 1'b0;
    max_cycles = 1_000_000;
    reset_and_wait();
    set_tick_step(1024);
    note_session(0, 0, 1'b0);
    gy_env_peer(0, PEER_SET_LOGOUT_REPLY, 0, 0, 0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, 16'hFFFF, 16'hFFFF, 0,
                      32'h03E8_03E8, 32'h0, (32'(Limit) << 16) | 32'd1);
    open_session(0, ok);
    if (!ok) finish_test("");
    venue_mix(0, 4);
    one_order(0, 64'd83001);
    quiesce(0);

    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_SND_UNA, una);
    fork
      cmd_watch_port(0);
    join_none
    gy_env_peer(0, PEER_SET_DEAF, 1, 0, 0);
    cmd_watch = 1'b1;
    t_close = cycle;
    session_cmd(0, 2);
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    wait_peer_count(0, PEER_RST_RX, 0, 20 * SES_MS, ok);
    if (!ok) fail("no RST at the retry limit");
    wait_cycles(200);
    cmd_watch = 1'b0;
    timeouts = gy_env_model_query(0, MODEL_TX_TIMEOUTS);

    // LOGOUT then FIN, once sent and once per timeout, then the RST
    foreach (cmd_segs[i])
      $display("MEASURE %s fin_after_rtx segment cycle=%0d seq_offset=%0d len=%0d flags=%h",
               run_name, cmd_segs[i].cycle - t_close, cmd_segs[i].seq - una, cmd_segs[i].pay_len,
               cmd_segs[i].flags);
    pos = 0;
    while (pos < cmd_segs.size()) begin
      cmd_seg_t a = cmd_segs[pos];
      if ((a.flags & CMD_RST) != 0) begin
        rst_seen = 1'b1;
        if (pos + 1 != cmd_segs.size()) fail("segments of the session after its RST");
        break;
      end
      if (a.seq != una || a.pay_len != 3 || (a.flags & CMD_FIN) != 0) begin
        fail($sformatf("round %0d starts at SND.UNA + %0d with %0d bytes, flags %h", rounds,
                       a.seq - una, a.pay_len, a.flags));
        break;
      end
      if (pos + 1 >= cmd_segs.size() || cmd_segs[pos+1].seq != una + 3 ||
          cmd_segs[pos+1].pay_len != 0 || (cmd_segs[pos+1].flags & CMD_FIN) == 0) begin
        fail($sformatf("round %0d: the LOGOUT is not followed by the FIN at SND.UNA + 3", rounds));
        break;
      end
      rounds++;
      pos += 2;
    end
    $display("MEASURE %s fin_after_rtx rounds=%0d model_timeouts=%0d", run_name, rounds, timeouts);
    if (!rst_seen) fail("no RST after rounds of LOGOUT and FIN");
    if (rounds != 1 + Limit)
      fail($sformatf("%0d rounds of LOGOUT and FIN, %0d expected", rounds, 1 + Limit));
    finish_test(CMD_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_command_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "cmd_held_open":   t_cmd_held_open();
      "login_frame_err": t_login_frame_err();
      "fin_after_rtx":   t_fin_after_rtx();
      default:           found = 1'b0;
    endcase
  endtask
