// =============================================================================
// tb_tests_persist.svh : Zero-window probe and keepalive tests
// =============================================================================

  // ---- Venue frames toward the engine -------------------------------------------------

  // Cycle of the last terminate character received by the engine on port 0
  longint persist_rx_end = -1;

  always @(posedge clk) begin : persist_rx_watch
    if (rst_n && !finished)
      for (int lane = 0; lane < 8; lane++)
        if (xgmii_rx_ctrl[0][lane] && xgmii_rx_data[0][8*lane+:8] == GY_XGMII_TERM)
          persist_rx_end = cycle;
  end

  // ---- Helpers ----------------------------------------------------------------------------

  localparam int    PERSIST_HB_MS = 1;
  // SHADOW_KEEPALIVE 0 gives twice the heartbeat interval
  localparam int    PERSIST_KA_MS = 2 * PERSIST_HB_MS;
  localparam int    PERSIST_RTO_MS = 2;
  localparam int    PERSIST_OPEN = 1 << 20;
  localparam string PERSIST_ALLOW =
      "Zero Window,Zero window,ZeroWindow,Keep-Alive,window full,completely full";

  // Waits until the venue has taken one more of the engine's heartbeats and
  // returns that cycle, or -1 after the limit
  task automatic persist_next_heartbeat(input longint limit, output longint at);
    /*verilator no_inline_task*/
    longint count = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    longint t0 = cycle;
    at = -1;
    while (cycle - t0 < limit) begin
      @(posedge clk);
      if (gy_env_peer_query(0, PEER_HEARTBEATS_RX) > count) begin
        at = cycle;
        return;
      end
    end
  endtask

  // Waits until the venue has taken one more keepalive or probe (both lie one
  // below its RCV.NXT while nothing is outstanding) and returns that cycle,
  // or -1 at the deadline
  task automatic persist_next_keepalive(input longint deadline, output longint at);
    /*verilator no_inline_task*/
    longint count = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
    at = -1;
    while (cycle < deadline) begin
      @(posedge clk);
      if (gy_env_peer_query(0, PEER_KEEPALIVES_RX) > count) begin
        at = cycle;
        return;
      end
    end
  endtask

  // ---- Heartbeat held by a zero window ---------------------------------------------------

  // The venue acknowledges a heartbeat with a zero window and opens it 2 ms
  // later without an update. A heartbeat falls due while the window is zero
  // and must wait, and the persist timer's probe or the keepalive must still
  // go out, so that its answer shows the open window and the heartbeat
  // follows. Nothing is outstanding, so a keepalive is due KA ms after the
  // last received segment.
  //
  // A window update then reopens a window that closed the same way. A
  // keepalive or probe that fell due while the window was zero is stale once
  // the heartbeat is out and the update has restarted the keepalive time, so
  // none may leave within KA - 1 ms of the last venue segment.
  task automatic t_persist_probe();
    /*verilator no_inline_task*/
    let MS = ms_cycles();
    bit     ok;
    longint t_close, t_open, t_update, t_first, t_beat, t_end, at;
    longint beats, probes, ka_count, ka_update, gap, gap_min;
    longint due;

    reset_and_wait();
    set_tick_step(1024);
    due = longint'(PERSIST_KA_MS) * MS + 2 * timer_slack();
    note_session(0, 0, 1'b0);
    configure_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000, 0, 0, PERSIST_HB_MS, 16'hFFFF, 0,
                      32'h03E8_03E8, 32'h0, 32'h0008_0000 | 32'(PERSIST_RTO_MS));
    open_session(0, ok);
    if (!ok) finish_test("");
    quiesce(0);

    // window closed by the ACK of the next heartbeat, opened 2 ms later
    gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
    persist_next_heartbeat(4 * MS, t_close);
    if (t_close < 0) begin
      fail("no heartbeat before the window closed");
      finish_test(PERSIST_ALLOW);
    end
    t_open  = t_close + 2 * MS;
    t_end   = t_open + due + 500;
    beats   = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    probes  = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
    t_first = -1;
    t_beat  = -1;
    while (cycle < t_end && t_beat < 0) begin
      @(posedge clk);
      if (cycle == t_open) gy_env_peer(0, PEER_SET_WINDOW, PERSIST_OPEN, 0, 0);
      if (t_first < 0 && gy_env_peer_query(0, PEER_KEEPALIVES_RX) > probes) t_first = cycle;
      if (gy_env_peer_query(0, PEER_HEARTBEATS_RX) > beats) t_beat = cycle;
    end
    $display("MEASURE %s ms_cycles=%0d close_to_first_probe_cycles=%0d open_to_heartbeat_cycles=%0d probes=%0d",
             run_name, MS, t_first < 0 ? -1 : t_first - t_close, t_beat < 0 ? -1 : t_beat - t_open,
             gy_env_peer_query(0, PEER_KEEPALIVES_RX) - probes);
    if (t_first < 0 || t_first - t_close > due)
      fail($sformatf("no probe or keepalive within %0d cycles of the zero window", due));
    if (t_beat >= 0 && t_beat < t_open) fail("heartbeat sent into the zero window");
    if (t_beat < 0)
      fail($sformatf("no heartbeat within %0d cycles of the window opening", t_end - t_open));

    // The engine learns the open window from a venue segment in any case
    gy_env_peer(0, PEER_SET_WINDOW, PERSIST_OPEN, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    quiesce(0);

    // window closed again, then reopened by an update while the keepalive
    // is quiet: after the first probe and its answer, and 300 cycles after
    // the next keepalive's answer
    gy_env_peer(0, PEER_SET_WINDOW, 0, 0, 0);
    persist_next_heartbeat(4 * MS, t_close);
    if (t_close < 0) begin
      fail("no heartbeat before the window closed again");
      finish_test(PERSIST_ALLOW);
    end
    wait_until(t_close + longint'(PERSIST_RTO_MS) * MS + 2 * timer_slack());
    persist_next_keepalive(t_close + longint'(PERSIST_KA_MS + 2) * MS, at);
    wait_cycles(300);
    beats = gy_env_peer_query(0, PEER_HEARTBEATS_RX);
    ka_count = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
    ka_update = ka_count;
    gy_env_peer(0, PEER_SET_WINDOW, PERSIST_OPEN, 0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    t_update = cycle;
    t_beat = -1;
    gap_min = -1;
    t_end = t_update + longint'(PERSIST_KA_MS + 1) * MS;
    while (cycle < t_end) begin
      @(posedge clk);
      if (t_beat < 0 && gy_env_peer_query(0, PEER_HEARTBEATS_RX) > beats) t_beat = cycle;
      if (gy_env_peer_query(0, PEER_KEEPALIVES_RX) > ka_count) begin
        ka_count = gy_env_peer_query(0, PEER_KEEPALIVES_RX);
        gap = gy_env_peer_query(0, PEER_KA_LAST) - persist_rx_end;
        if (gap_min < 0 || gap < gap_min) gap_min = gap;
        if (gap < longint'(PERSIST_KA_MS - 1) * MS - 300)
          fail($sformatf("keepalive or probe %0d cycles after a venue segment, %0d cycles after the window update",
                         gap, cycle - t_update));
      end
    end
    $display("MEASURE %s update_to_heartbeat_cycles=%0d keepalives_after_update=%0d least_gap_cycles=%0d",
             run_name, t_beat < 0 ? -1 : t_beat - t_update,
             ka_count - ka_update, gap_min);
    if (t_beat < 0) fail("no heartbeat after the window update");

    quiesce(0);
    check_tcp_registers(0);
    finish_test(PERSIST_ALLOW);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------

  task automatic run_persist_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "persist_probe": t_persist_probe();
      default:         found = 1'b0;
    endcase
  endtask
