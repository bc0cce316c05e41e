// =============================================================================
// tb_tests_store.svh : Store race and drain progress tests
// =============================================================================

  // ---- Race for the last free block ------------------------------------------------------

  // Bytes held in one window by a segment stored just above a hole, so that
  // a later segment of the session starts inside a window it already has
  localparam int RACE_HEAD = 200;

  // One race. Sessions 2 and 3 hold every block but one, and sessions 0 and
  // 1, one on each port, send a segment each starting in the same cycle on
  // lane 0. With head set, session 0 already holds the window where its
  // segment starts, so it needs its new block RACE_HEAD bytes into its
  // window (7 transfers later) and port 1 takes the block first. Otherwise
  // both need it at their first byte, in one cycle, and port 0 gets it.
  task automatic store_race_case(input int len0, input int len1, input bit head,
                                 input int winner);
    /*verilator no_inline_task*/
    localparam int STORE_BLOCKS = 64;
    int     hole[4], hole_len[4], race[2], held[4], len[2], head_len;
    longint drops[2], stored[2], acks[2], start[2];
    string  what = $sformatf("race of %0d and %0d bytes%s", len0, len1,
                             head ? " with session 0 inside its window" : "");
    len[0] = len0;
    len[1] = len1;
    head_len = head ? RACE_HEAD : 0;

    // every block but one held
    held[2] = STORE_BLOCKS / 2 - 1 - (head ? 1 : 0);
    held[3] = STORE_BLOCKS / 2;
    for (int s = 2; s < 4; s++) rx_hold_blocks(s, held[s], hole[s], hole_len[s]);
    for (int s = 0; s < 2; s++) rx_hole_to_block(s, hole[s], hole_len[s]);
    if (head) rx_new(0, RACE_HEAD);
    if (gy_env_model_query(0, MODEL_RX_BLOCKS) != STORE_BLOCKS - 1)
      fail($sformatf("%s: the model holds %0d blocks before the race, %0d intended", what,
                     gy_env_model_query(0, MODEL_RX_BLOCKS), STORE_BLOCKS - 1));

    // both segments start together on lane 0
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 12, 12, 0);
    wait_cycles(100);
    for (int s = 0; s < 2; s++) begin
      race[s] = rx_next_off(s);
      drops[s] = gy_env_model_query(s, MODEL_RX_DROPS);
      stored[s] = gy_env_model_query(s, MODEL_RX_STORED);
      acks[s] = gy_env_peer_query(s, PEER_ENG_ACKS);
    end
    for (int s = 0; s < 2; s++)
      if (gy_env_peer_segment(s, len[s], SEG_GOOD) != len[s])
        fail($sformatf("%s: session %0d could not send its segment", what, s));
    wait_cycles(RX_SETTLE);
    for (int s = 0; s < 2; s++) start[s] = gy_env_peer_query(s, PEER_SEG_START_AT);
    $display("MEASURE %s race len0=%0d len1=%0d head=%0d start0=%0d start1=%0d", run_name, len0,
             len1, head, start[0], start[1]);
    if (start[0] != start[1]) fail($sformatf("%s: the segments did not start together", what));

    // outcome: the model against the intended winner, the design by its
    // drop counters, and an immediate ACK of the old RCV.NXT for both
    for (int s = 0; s < 2; s++) begin
      longint want_stored = s == winner ? 1 : 0;
      if (gy_env_model_query(s, MODEL_RX_STORED) - stored[s] != want_stored ||
          gy_env_model_query(s, MODEL_RX_DROPS) - drops[s] != 1 - want_stored)
        fail($sformatf("%s: the model does not %s session %0d's segment", what,
                       want_stored ? "store" : "drop", s));
      rx_expect_dup_ack(s, acks[s], what);
      if (32'(gy_env_peer_query(s, PEER_SND_UNA)) !=
          rx_viss[s] + 32'd1 + 32'(gy_env_model_query(s, MODEL_COMMITTED)))
        fail($sformatf("%s: session %0d acknowledged %h, RCV.NXT %h", what, s,
                       32'(gy_env_peer_query(s, PEER_SND_UNA)),
                       rx_viss[s] + 32'd1 + 32'(gy_env_model_query(s, MODEL_COMMITTED))));
      rx_check_counters(s, what);
    end
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 16, 500);

    // the fillers drain and the loser's retransmission is held
    for (int s = 2; s < 4; s++) rx_fill(s, hole[s], hole_len[s], 256 * held[s], 5 * RX_SETTLE);
    rx_again_dup(1 - winner, race[1 - winner], len[1 - winner]);
    rx_check_counters(1 - winner, {what, ", retransmission"});
    for (int s = 0; s < 2; s++) rx_fill(s, hole[s], hole_len[s], len[s] + (s == 0 ? head_len : 0));
    for (int s = 0; s < 4; s++) rx_check_counters(s, {what, ", after the drains"});
  endtask

  // Races with frames of unequal length, each port with the longer one, and
  // a race that port 1 wins because port 0 needs its block later. Each
  // segment needs exactly one new block.
  task automatic t_store_race();
    /*verilator no_inline_task*/
    if (PORTS < 2) begin
      fail("the store race needs two ports");
      finish_test("");
    end
    max_cycles = 4_000_000;
    reset_and_wait();
    for (int s = 0; s < 4; s++) rx_open(s, s % 2, 32'h7000_00FF + 32'(s) * 32'h0100_0000);
    for (int s = 0; s < 4; s++) rx_manual(s, s < 2 ? 8 : 60);
    store_race_case(200, 40, 1'b0, 0);
    store_race_case(40, 200, 1'b0, 0);
    store_race_case(300, 60, 1'b1, 1);
    for (int s = 0; s < 4; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int s = 0; s < 4; s++) rx_finish(s);
    finish_test(RX_ALLOW);
  endtask

  // ---- Two ports taking the last block in one cycle ---------------------------------------

  // Start cycle and lane of the next frame on each receive port
  longint tie_start_at[2];
  int     tie_start_lane[2];

  task automatic tie_watch_starts();
    /*verilator no_inline_task*/
    for (int p = 0; p < 2; p++) tie_start_at[p] = -1;
    while (tie_start_at[0] < 0 || tie_start_at[1] < 0) begin
      @(posedge clk);
      for (int p = 0; p < 2; p++)
        for (int lane = 0; lane < 8; lane++)
          if (tie_start_at[p] < 0 && xgmii_rx_ctrl[p][lane] &&
              xgmii_rx_data[p][8*lane+:8] == 8'hFB) begin
            tie_start_at[p] = cycle;
            tie_start_lane[p] = lane;
          end
    end
  endtask

  // Sessions 2 and 3 hold every block but one, and sessions 0 and 1 each
  // hold the window where their segment starts, 2 and 1 bytes before the
  // window ends. Both untagged segments start in cycle s on lane 0, so session 1 on
  // port 1 reaches its next window with payload byte 1 in lane 7 of s + 7,
  // and session 0 on port 0 with payload byte 2 in lane 0 of s + 8. Both
  // store words end in s + 11 and take their block in s + 14, where port 0
  // gets it (Interface Specification, section 4.9.1).
  task automatic t_store_tie();
    /*verilator no_inline_task*/
    localparam int STORE_BLOCKS = 64;
    localparam int TIE_LEN = 100;
    int     hole[4], hole_len[4], race[2], held[4], lead[2];
    longint drops[2], stored[2], acks[2];
    if (PORTS < 2) begin
      fail("the store tie needs two ports");
      finish_test("");
    end
    max_cycles = 4_000_000;
    // the environment's in-order check is set by test name, and this test drains
    gy_env_no_drain(0);
    reset_and_wait();
    for (int s = 0; s < 4; s++) rx_open(s, s % 2, 32'h7000_00FF + 32'(s) * 32'h0100_0000);
    for (int s = 0; s < 4; s++) rx_manual(s, s < 2 ? 8 : 60);

    // every block but one held
    lead[0] = 2;
    lead[1] = 1;
    held[2] = STORE_BLOCKS / 2 - 3;
    held[3] = STORE_BLOCKS / 2;
    for (int s = 2; s < 4; s++) rx_hold_blocks(s, held[s], hole[s], hole_len[s]);
    for (int s = 0; s < 2; s++) begin
      rx_hole_to_block(s, hole[s], hole_len[s]);
      rx_new(s, 256 - lead[s]);
    end
    if (gy_env_model_query(0, MODEL_RX_BLOCKS) != STORE_BLOCKS - 1)
      fail($sformatf("the model holds %0d blocks before the tie, %0d intended",
                     gy_env_model_query(0, MODEL_RX_BLOCKS), STORE_BLOCKS - 1));
    for (int s = 0; s < 4; s++) rx_check_counters(s, "with the store filled");

    // both segments start together on lane 0
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 12, 12, 0);
    wait_cycles(100);
    for (int s = 0; s < 2; s++) begin
      race[s] = rx_next_off(s);
      drops[s] = gy_env_model_query(s, MODEL_RX_DROPS);
      stored[s] = gy_env_model_query(s, MODEL_RX_STORED);
      acks[s] = gy_env_peer_query(s, PEER_ENG_ACKS);
    end
    fork
      tie_watch_starts();
    join_none
    for (int s = 0; s < 2; s++)
      if (gy_env_peer_segment(s, TIE_LEN, SEG_GOOD) != TIE_LEN)
        fail($sformatf("session %0d: the venue could not send the tie segment", s));
    wait_cycles(RX_SETTLE);
    $display("MEASURE %s tie start0=%0d lane0=%0d start1=%0d lane1=%0d", run_name,
             tie_start_at[0], tie_start_lane[0], tie_start_at[1], tie_start_lane[1]);
    if (tie_start_at[0] != tie_start_at[1] || tie_start_lane[0] != 0 || tie_start_lane[1] != 0)
      fail("the tie segments did not start in one cycle on lane 0");
    for (int s = 0; s < 2; s++)
      if (gy_env_peer_query(s, PEER_SEG_START_AT) != tie_start_at[s])
        fail($sformatf("session %0d: its tie segment is not the first frame on port %0d", s, s));

    // port 0's segment held and port 1's dropped and counted, both
    // acknowledged at once with the old RCV.NXT
    if (gy_env_model_query(0, MODEL_RX_STORED) != stored[0] + 1 ||
        gy_env_model_query(1, MODEL_RX_DROPS) != drops[1] + 1)
      fail("the model does not hold port 0's tie segment and drop port 1's");
    for (int s = 0; s < 2; s++) begin
      rx_expect_dup_ack(s, acks[s], "the tie segment");
      rx_check_counters(s, "after the tie");
    end
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 16, 500);

    // the fillers drain, port 1's retransmission is held, and both sessions
    // drain their held window and the tie segment
    for (int s = 2; s < 4; s++) rx_fill(s, hole[s], hole_len[s], 256 * held[s], 5 * RX_SETTLE);
    rx_again_dup(1, race[1], TIE_LEN);
    if (gy_env_model_query(1, MODEL_RX_STORED) != stored[1] + 1)
      fail("the model drops the retransmission after the store emptied");
    rx_check_counters(1, "after the retransmission");
    for (int s = 0; s < 2; s++) rx_fill(s, hole[s], hole_len[s], 256 - lead[s] + TIE_LEN);

    for (int s = 0; s < 4; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int s = 0; s < 4; s++) rx_finish(s);
    finish_test(RX_ALLOW);
  endtask

  // ---- Drain under minimum-size frames -------------------------------------------------------

  // Figures of the Interface Specification, section 4.9.2, table Drain
  // progress under minimum-size frames
  localparam int DRAIN_RATE_TRANSFERS = 5;
  localparam int DRAIN_FIRST_WAIT     = 25;
  localparam int DRAIN_RUN_AHEAD      = 397;
  localparam int DRAIN_LONGEST_WAIT   = PORTS == 1 ? 2804 : 25036;

  // Two heartbeats fill a 64-byte frame (6 payload bytes)
  localparam int LOAD_PAYLOAD = 6;

  // Back-to-back 64-byte frames of one session at the 5-byte gap, started
  // on lane 0. Each frame is handed to the port only when at most one other
  // waits, so that frames of other sessions are not queued behind the load.
  int     drain_load_left[2];
  longint drain_load_end[2];

  task automatic drain_load(input int s, input int frames);
    /*verilator no_inline_task*/
    int p = session_port[s];
    gy_env_peer(p, PEER_SET_RX_GAP, 5, 5, 0);
    for (int i = 0; i < frames * LOAD_PAYLOAD / 3; i++)
      gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
    drain_load_left[p] = frames;
    while (drain_load_left[p] > 0) begin
      @(posedge clk);
      if (gy_env_peer_query(s, PEER_QUEUED) < 2) begin
        if (gy_env_peer_segment(s, LOAD_PAYLOAD, SEG_GOOD) != LOAD_PAYLOAD)
          fail($sformatf("session %0d: the venue could not send a minimum frame", s));
        drain_load_left[p]--;
      end
    end
    drain_load_end[p] = cycle;
  endtask

  // A held run of a session above a lost hole, the hole's length returned
  task automatic drain_hold_run(input int s, input int run_len, output int hole,
                                output int hole_len);
    /*verilator no_inline_task*/
    hole = rx_next_off(s);
    hole_len = 64;
    rx_new(s, hole_len, SEG_BAD_FCS, 1'b0);
    rx_new(s, run_len);
  endtask

  // Drained transfers of port 0 per session: first and last transfer and
  // the count, and the order in which the runs began
  longint drain_first[64], drain_last[64], drain_count[64];
  int     drain_order[$];
  bit     drain_watch;

  task automatic drain_monitor();
    /*verilator no_inline_task*/
    for (int s = 0; s < 64; s++) begin
      drain_first[s] = -1;
      drain_last[s] = -1;
      drain_count[s] = 0;
    end
    drain_order.delete();
    while (drain_watch) begin
      @(posedge clk);
      if (dec_tvalid[0] && dec_tuser[0].drained && dec_tkeep[0] != 8'h00) begin
        int s = int'(dec_tuser[0].session);
        if (drain_first[s] < 0) begin
          drain_first[s] = cycle;
          drain_order.push_back(s);
        end
        drain_last[s] = cycle;
        drain_count[s]++;
      end
    end
  endtask

  // Least count of a session's drained transfers in any 10 cycles between
  // its first transfer and its last one while the load lasts. The last
  // transfer of a run waits for a quiet cycle and can leave the 2 free cycles
  // before it unused, so windows that reach those cycles are left out. Zero
  // when no such 10 cycles exist.
  longint drain_at[$];

  task automatic drain_rate_monitor(input int s);
    /*verilator no_inline_task*/
    drain_at.delete();
    while (drain_watch) begin
      @(posedge clk);
      if (dec_tvalid[0] && dec_tuser[0].drained && dec_tkeep[0] != 8'h00 &&
          int'(dec_tuser[0].session) == s)
        drain_at.push_back(cycle);
    end
  endtask

  function automatic int drain_least_rate(input longint limit);
    int     least = 1 << 30;
    longint last;
    if (drain_at.size() < 2) return 0;
    last = drain_at[drain_at.size() - 1] - 2;
    if (limit < last) last = limit;
    for (longint c = drain_at[0]; c + 9 < last; c++) begin
      int n = 0;
      foreach (drain_at[k]) if (drain_at[k] >= c && drain_at[k] <= c + 9) n++;
      if (n < least) least = n;
    end
    return least == (1 << 30) ? 0 : least;
  endfunction

  // A ready run of one session under back-to-back minimum frames of
  // another session on every port: the wait from ready to the first drained
  // transfer and the least drain rate
  task automatic t_drain_line_rate();
    /*verilator no_inline_task*/
    localparam int DRAIN_S = 0;
    localparam int RUN_LEN = 1200;
    localparam int LOAD_FRAMES = 800;
    int     hole, hole_len, least;
    longint ready, wait_cycles_seen, acks;
    max_cycles = 4_000_000;
    reset_and_wait();
    rx_open(DRAIN_S, 0);
    for (int p = 0; p < PORTS; p++) rx_open(1 + p, p, 32'h7100_0000 + 32'(p) * 32'h0100_0000);
    rx_manual(DRAIN_S, 4);
    for (int p = 0; p < PORTS; p++) rx_manual(1 + p, 0);
    drain_hold_run(DRAIN_S, RUN_LEN, hole, hole_len);

    drain_watch = 1'b1;
    fork
      drain_monitor();
      drain_rate_monitor(DRAIN_S);
    join_none
    for (int p = 0; p < PORTS; p++) begin
      automatic int load_s = 1 + p;
      fork
        drain_load(load_s, LOAD_FRAMES);
      join_none
    end
    wait_cycles(200);
    acks = gy_env_peer_query(DRAIN_S, PEER_ENG_ACKS);
    if (gy_env_peer_range(DRAIN_S, hole, hole_len, SEG_GOOD) != hole_len)
      fail("the venue could not send the hole");
    while (drain_first[DRAIN_S] < 0 && drain_load_left[0] > 0) @(posedge clk);
    if (drain_first[DRAIN_S] < 0) begin
      for (int n = 0; n < 20000 && drain_first[DRAIN_S] < 0; n++) @(posedge clk);
      fail($sformatf("no drained transfer under the minimum frames, first one %0d cycles after",
                     cycle - gy_env_model_query(1, MODEL_SEG_TERM_AT)));
    end
    wait_cycles(RX_SETTLE + 2 * RUN_LEN);
    drain_watch = 1'b0;
    wait_cycles(2);

    ready = gy_env_model_query(DRAIN_S, MODEL_SEG_TERM_AT) + 3;
    wait_cycles_seen = drain_first[DRAIN_S] - ready;
    // the last minimum frame reaches the stream 13 cycles after its start
    least = drain_least_rate(gy_env_model_query(1, MODEL_SEG_TERM_AT) + 5);
    $write("MEASURE %s first_wait_cycles=%0d bound=%0d ", run_name, wait_cycles_seen,
           DRAIN_FIRST_WAIT);
    $display("least_transfers_per_10_cycles=%0d bound=%0d transfers=%0d run_cycles=%0d",
             least, DRAIN_RATE_TRANSFERS, drain_count[DRAIN_S],
             drain_last[DRAIN_S] - drain_first[DRAIN_S] + 1);
    if (drain_first[DRAIN_S] >= 0 && wait_cycles_seen > DRAIN_FIRST_WAIT)
      fail($sformatf("first drained transfer %0d cycles after ready, specification %0d",
                     wait_cycles_seen, DRAIN_FIRST_WAIT));
    if (least < DRAIN_RATE_TRANSFERS)
      fail($sformatf("%0d drained transfers in some 10 cycles of the run under the load, %s %0d",
                     least, "specification", DRAIN_RATE_TRANSFERS));
    rx_expect_dup_ack(DRAIN_S, acks, "the drained run");
    // the load sends its own minimum frames to the end
    for (int p = 0; p < PORTS; p++) while (drain_load_left[p] > 0) @(posedge clk);
    for (int s = 0; s <= PORTS; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int s = 1; s <= PORTS; s++) quiesce(s, 400000);
    rx_finish(DRAIN_S);
    finish_test(RX_ALLOW);
  endtask

  // A run of the middle session drains alone on an idle port, then ready
  // runs of the other sessions of port 0 come under the load. No session
  // waits longer than the first wait plus one run ahead for every run under
  // way at its ready cycle or begun before its first transfer, nor longer
  // than the longest wait, and the runs follow the session order from the
  // last one served.
  task automatic t_drain_many();
    /*verilator no_inline_task*/
    localparam int LOAD_FRAMES = 2000;
    // runs of one or two blocks in the small build, up to four in the large
    int     run_len = PORTS == 1 ? 200 : 600;
    int     drains = PORTS == 1 ? 6 : 10;
    int     first = drains / 2;
    int     load[2], hole[64], hole_len[64];
    longint ready[64], longest = 0;
    max_cycles = 8_000_000;
    reset_and_wait();
    load[0] = drains;
    load[1] = drains + 1;
    for (int s = 0; s < drains; s++) rx_open(s, 0, 32'h7000_0000 + 32'(s) * 32'h0100_0000);
    for (int p = 0; p < PORTS; p++) rx_open(load[p], p, 32'h6000_0000 + 32'(p) * 32'h0100_0000);
    for (int s = 0; s < drains; s++) rx_manual(s, 2);
    for (int p = 0; p < PORTS; p++) rx_manual(load[p], 0);
    for (int s = 0; s < drains; s++) drain_hold_run(s, run_len, hole[s], hole_len[s]);

    // a first run of a middle session, alone on an idle port, sets the
    // point from which the rotation continues
    drain_watch = 1'b1;
    fork
      drain_monitor();
    join_none
    rx_fill(first, hole[first], hole_len[first], run_len);
    if (drain_order.size() != 1 || drain_order[0] != first)
      fail($sformatf("session %0d did not drain alone first", first));
    for (int p = 0; p < PORTS; p++) begin
      automatic int load_s = load[p];
      fork
        drain_load(load_s, LOAD_FRAMES);
      join_none
    end
    wait_cycles(200);
    // the holes of every other session back to back, in reverse session order
    for (int s = drains - 1; s >= 0; s--)
      if (s != first && gy_env_peer_range(s, hole[s], hole_len[s], SEG_GOOD) != hole_len[s])
        fail($sformatf("session %0d: the venue could not send the hole", s));
    while (drain_order.size() < drains && drain_load_left[0] > 0) @(posedge clk);
    if (drain_order.size() < drains)
      fail($sformatf("%0d of %0d runs drained while the minimum frames arrived",
                     drain_order.size(), drains));
    for (int n = 0; n < 400000 && drain_order.size() < drains; n++) @(posedge clk);
    wait_cycles(RX_SETTLE);
    drain_watch = 1'b0;
    wait_cycles(2);

    for (int s = 0; s < drains; s++) ready[s] = gy_env_model_query(s, MODEL_SEG_TERM_AT) + 3;
    foreach (drain_order[k]) begin
      int     s = drain_order[k];
      int     ahead = 0;
      longint w = drain_first[s] - ready[s];
      for (int q = 0; q < drains; q++)
        if (q != s && drain_first[q] >= 0 && drain_first[q] < drain_first[s] &&
            drain_last[q] >= ready[s])
          ahead++;
      if (w > longest) longest = w;
      $write("MEASURE %s session%0d ready=%0d first=%0d ", run_name, s, ready[s],
             drain_first[s]);
      $display("wait_cycles=%0d runs_ahead=%0d bound=%0d", w, ahead,
               DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead);
      if (w > DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead)
        fail($sformatf("session %0d waited %0d cycles with %0d runs ahead, specification %0d", s,
                       w, ahead, DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead));
      // rotation: no session between the last served one and this one was
      // a candidate when this run started
      if (k > 0) begin
        int p = drain_order[k - 1];
        for (int q = (p + 1) % drains; q != s; q = (q + 1) % drains)
          if (ready[q] + 4 < drain_first[s] - 12 && drain_first[q] > drain_first[s])
            fail($sformatf("session %0d served after %0d while %0d, which follows it, waited",
                           s, p, q));
      end
    end
    $display("MEASURE %s longest_wait_cycles=%0d bound=%0d order=%p", run_name, longest,
             DRAIN_LONGEST_WAIT, drain_order);
    if (longest > DRAIN_LONGEST_WAIT)
      fail($sformatf("longest wait %0d cycles, specification %0d", longest, DRAIN_LONGEST_WAIT));
    for (int p = 0; p < PORTS; p++) while (drain_load_left[p] > 0) @(posedge clk);
    for (int p = 0; p < PORTS; p++) gy_env_peer(load[p], PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int s = 0; s < drains; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int p = 0; p < PORTS; p++) quiesce(load[p], 400000);
    for (int s = 0; s < drains; s++) rx_finish(s);
    finish_test(RX_ALLOW);
  endtask

  // ---- Rotation of ready sessions --------------------------------------------------------

  // Drained transfers with bytes, grouped per port into blocks of one
  // session in the order of their first byte on the stream
  typedef struct {
    int     port;
    int     session;
    longint first;
    longint last;
  } rotation_block_t;

  rotation_block_t rotation_blocks[$];
  longint          rotation_live_term[64];

  // The terminate of a session's live segment is read at its commit mark.
  // Frames of a port end at least 10 cycles apart and the mark follows the
  // terminate within 8, so no later frame of the session has ended by then.
  task automatic rotation_monitor();
    /*verilator no_inline_task*/
    int tail[2];
    rotation_blocks.delete();
    for (int s = 0; s < 64; s++) rotation_live_term[s] = -1;
    tail[0] = -1;
    tail[1] = -1;
    while (drain_watch) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        int s;
        if (!dec_tvalid[p]) continue;
        s = int'(dec_tuser[p].session);
        if (!dec_tuser[p].drained && dec_tlast[p] && dec_tuser[p].commit)
          rotation_live_term[s] = gy_env_model_query(s, MODEL_SEG_TERM_AT);
        if (!dec_tuser[p].drained || dec_tkeep[p] == 8'h00) continue;
        if (tail[p] < 0 || rotation_blocks[tail[p]].session != s) begin
          rotation_block_t b;
          b.port = p;
          b.session = s;
          b.first = cycle;
          b.last = cycle;
          rotation_blocks.push_back(b);
          tail[p] = rotation_blocks.size() - 1;
        end else begin
          rotation_blocks[tail[p]].last = cycle;
        end
      end
    end
  endtask

  // Runs that deliver len held bytes from sequence number seq. A run ends
  // with the transfer that brings it to 1,460 bytes or more, and each
  // transfer holds one 8-byte group of sequence space.
  function automatic int rotation_runs(input int unsigned seq, input int len);
    int runs = 0;
    while (len > 0) begin
      int run = 0;
      while (len > 0 && run < 1460) begin
        int n = 8 - int'(seq % 8);
        if (n > len) n = len;
        run += n;
        len -= n;
        seq += 32'(n);
      end
      runs++;
    end
    return runs;
  endfunction

  // Session of the next run on a port: the first with a run left, searching
  // up from the session after the one whose run ended last and on from
  // SESSIONS - 1 to 0. A search that always starts at session 0 is the
  // lowest-first pick the test must tell apart.
  function automatic int rotation_next(input int last, input int left[64]);
    for (int i = 1; i <= SESSIONS; i++) begin
      int q = (last + i) % SESSIONS;
      if (left[q] > 0) return q;
    end
    return -1;
  endfunction

  // Order of the runs of a port once the first run of the long session
  // ends, with every session of the port holding a ready run by then
  task automatic rotation_expect(input int long_s, input int left_in[64], input bit lowest,
                                 output int order[$]);
    /*verilator no_inline_task*/
    int left[64] = left_in;
    int last = long_s;
    order.delete();
    order.push_back(long_s);
    while (1) begin
      int q = rotation_next(lowest ? SESSIONS - 1 : last, left);
      if (q < 0) break;
      order.push_back(q);
      left[q]--;
      last = q;
    end
  endtask

  function automatic string rotation_text(input int order[$]);
    string text = "";
    foreach (order[k]) text = {text, k == 0 ? "" : ",", $sformatf("%0d", order[k])};
    return text;
  endfunction

  // One long held run per port, more than 1,460 bytes so that it drains as
  // two runs, starts alone. While its first run drains, the holes of the
  // port's other sessions are filled in an order that is neither the
  // rotation nor by session number, so every session holds a ready run when
  // that first run ends. The rotation then serves the sessions above the
  // long one, wraps to session 0 and serves the long session's second run
  // last. A lowest-first pick, a pick in the order of readiness or a search
  // that starts at the session last served each give another order. Every
  // wait is checked against the first wait plus one run ahead for each run
  // that the rotation puts ahead of it, and against the longest wait.
  task automatic t_drain_rotation();
    /*verilator no_inline_task*/
    localparam int LONG_LEN  = 1800;
    localparam int SHORT_LEN = 100;
    int     long_s[2], others[2][$], hole[64], hole_len[64], runs[64];
    int     want[$], lowest[$], seen[$];
    longint ready, wait_seen, longest = 0;
    bit     drained;

    if (PORTS == 1) begin
      long_s[0] = 5;
      others[0] = '{7, 2, 6, 0};
    end else begin
      long_s[0] = 61;
      others[0] = '{40, 0, 63, 2, 62};
      long_s[1] = 10;
      others[1] = '{33, 5, 20};
    end
    reset_and_wait();
    for (int p = 0; p < PORTS; p++) begin
      rx_open(long_s[p], p, 32'h7000_0000 + 32'(long_s[p]) * 32'h0100_0000);
      rx_manual(long_s[p], 4);
      foreach (others[p][i]) begin
        rx_open(others[p][i], p, 32'h7000_0000 + 32'(others[p][i]) * 32'h0100_0000);
        rx_manual(others[p][i], 1);
      end
    end
    for (int s = 0; s < 64; s++) runs[s] = 0;
    for (int p = 0; p < PORTS; p++) begin
      // one run of two segments, the first of the MSS
      drain_hold_run(long_s[p], 1460, hole[long_s[p]], hole_len[long_s[p]]);
      rx_new(long_s[p], LONG_LEN - 1460);
      runs[long_s[p]] = rotation_runs(rx_viss[long_s[p]] + 32'd1 + 32'(hole_len[long_s[p]]),
                                      LONG_LEN);
      foreach (others[p][i]) begin
        int q = others[p][i];
        drain_hold_run(q, SHORT_LEN, hole[q], hole_len[q]);
        runs[q] = rotation_runs(rx_viss[q] + 32'd1 + 32'(hole_len[q]), SHORT_LEN);
      end
    end

    // the long runs start alone, the search from session 0 after the
    // hardware reset finding only them
    drain_watch = 1'b1;
    fork
      rotation_monitor();
    join_none
    for (int p = 0; p < PORTS; p++)
      if (gy_env_peer_range(long_s[p], hole[long_s[p]], hole_len[long_s[p]], SEG_GOOD) !=
          hole_len[long_s[p]])
        fail($sformatf("session %0d: the venue could not send the hole", long_s[p]));
    for (int p = 0; p < PORTS; p++) begin
      rx_wait_drain(long_s[p], p, drained);
      if (!drained) fail($sformatf("session %0d: its long run did not drain", long_s[p]));
    end
    for (int p = 0; p < PORTS; p++)
      foreach (others[p][i]) begin
        int q = others[p][i];
        if (gy_env_peer_range(q, hole[q], hole_len[q], SEG_GOOD) != hole_len[q])
          fail($sformatf("session %0d: the venue could not send the hole", q));
      end
    for (int n = 0; n < 40000; n += 50) begin
      bit done = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (gy_env_model_query(long_s[p], MODEL_COMMITTED) != rx_next_off(long_s[p]))
          done = 1'b0;
        foreach (others[p][i])
          if (gy_env_model_query(others[p][i], MODEL_COMMITTED) != rx_next_off(others[p][i]))
            done = 1'b0;
      end
      if (done) break;
      wait_cycles(50);
    end
    wait_cycles(RX_SETTLE);
    drain_watch = 1'b0;
    wait_cycles(2);

    for (int p = 0; p < PORTS; p++) begin
      int     left[64];
      int     first_block = -1, base;
      longint long_end = -1, prev_end;
      for (int s = 0; s < 64; s++) left[s] = 0;
      left[long_s[p]] = runs[long_s[p]] - 1;
      foreach (others[p][i]) left[others[p][i]] = runs[others[p][i]];
      rotation_expect(long_s[p], left, 1'b0, want);
      rotation_expect(long_s[p], left, 1'b1, lowest);
      seen.delete();
      foreach (rotation_blocks[k])
        if (rotation_blocks[k].port == p) begin
          if (first_block < 0) first_block = k;
          seen.push_back(rotation_blocks[k].session);
        end
      $display("MEASURE %s port%0d order=%s rotation=%s lowest_first=%s", run_name, p,
               rotation_text(seen), rotation_text(want), rotation_text(lowest));
      if (want == lowest) fail($sformatf("port %0d: the stimulus gives the lowest-first order", p));
      if (seen != want)
        fail($sformatf("port %0d: runs drained in the order %s, rotation %s", p,
                       rotation_text(seen), rotation_text(want)));
      if (first_block < 0 || rotation_blocks[first_block].session != long_s[p]) begin
        fail($sformatf("port %0d: session %0d did not drain first", p, long_s[p]));
        continue;
      end

      // every other session held a ready run when the long first run ended
      long_end = rotation_blocks[first_block].last;
      foreach (others[p][i]) begin
        int q = others[p][i];
        ready = rotation_live_term[q] + 3;
        $display("MEASURE %s session%0d ready=%0d long_run_last_transfer=%0d", run_name, q,
                 ready, long_end);
        if (rotation_live_term[q] < 0 || ready >= long_end)
          fail($sformatf("session %0d was not ready before the first run of session %0d ended",
                         q, long_s[p]));
      end

      // waits: the long first run alone from its hole's verdict, the filled
      // sessions from their verdicts while that run was under way, and a
      // later run of the long session from the last transfer of its run
      // before, where RCV.NXT reads as moved
      if (seen != want) continue;
      base = 1;
      prev_end = long_end;
      for (int j = 0; j < want.size(); j++) begin
        int     s = want[j];
        int     k = -1, n = 0, ahead;
        foreach (rotation_blocks[b])
          if (rotation_blocks[b].port == p) begin
            if (n == j) k = b;
            n++;
          end
        if (j == 0) begin
          ready = rotation_live_term[s] + 3;
          ahead = 0;
        end else if (s == long_s[p]) begin
          ready = prev_end;
          ahead = j - base;
          base = j + 1;
          prev_end = rotation_blocks[k].last;
        end else begin
          ready = rotation_live_term[s] + 3;
          ahead = j;
        end
        wait_seen = rotation_blocks[k].first - ready;
        if (wait_seen > longest) longest = wait_seen;
        $write("MEASURE %s session%0d run%0d ready=%0d first=%0d ", run_name, s, j, ready,
               rotation_blocks[k].first);
        $display("wait_cycles=%0d runs_ahead=%0d bound=%0d", wait_seen, ahead,
                 DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead);
        if (wait_seen > DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead)
          fail($sformatf("session %0d waited %0d cycles with %0d runs ahead, specification %0d",
                         s, wait_seen, ahead, DRAIN_FIRST_WAIT + DRAIN_RUN_AHEAD * ahead));
      end
    end
    $display("MEASURE %s longest_wait_cycles=%0d bound=%0d", run_name, longest,
             DRAIN_LONGEST_WAIT);
    if (longest > DRAIN_LONGEST_WAIT)
      fail($sformatf("longest wait %0d cycles, specification %0d", longest, DRAIN_LONGEST_WAIT));

    // every byte delivered once, the ends of the runs acknowledged
    for (int p = 0; p < PORTS; p++) begin
      int all[$] = others[p];
      all.push_back(long_s[p]);
      foreach (all[i]) begin
        int s = all[i];
        if (gy_env_model_query(s, MODEL_COMMITTED) != rx_next_off(s) ||
            gy_env_model_query(s, MODEL_RX_HELD) != 0)
          fail($sformatf("session %0d: %0d of %0d bytes delivered, model holds %0d", s,
                         gy_env_model_query(s, MODEL_COMMITTED), rx_next_off(s),
                         gy_env_model_query(s, MODEL_RX_HELD)));
        if (32'(gy_env_peer_query(s, PEER_SND_UNA)) !=
            rx_viss[s] + 32'd1 + 32'(gy_env_model_query(s, MODEL_COMMITTED)))
          fail($sformatf("session %0d: venue SND.UNA %h after the drains, committed to %h", s,
                         32'(gy_env_peer_query(s, PEER_SND_UNA)),
                         rx_viss[s] + 32'd1 + 32'(gy_env_model_query(s, MODEL_COMMITTED))));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      gy_env_peer(long_s[p], PEER_SET_SEGMENTATION, 1, 1, 1460);
      foreach (others[p][i]) gy_env_peer(others[p][i], PEER_SET_SEGMENTATION, 1, 1, 1460);
    end
    for (int p = 0; p < PORTS; p++) begin
      rx_finish(long_s[p]);
      foreach (others[p][i]) rx_finish(others[p][i]);
    end
    finish_test(RX_ALLOW);
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------

  task automatic run_store_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "store_race":      t_store_race();
      "store_tie":       t_store_tie();
      "drain_line_rate": t_drain_line_rate();
      "drain_many":      t_drain_many();
      "drain_rotation":  t_drain_rotation();
      default:           found = 1'b0;
    endcase
  endtask
