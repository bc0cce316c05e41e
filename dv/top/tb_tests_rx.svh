// =============================================================================
// tb_tests_rx.svh : Receive path and out-of-order store tests
// =============================================================================

  // ---- Helpers -------------------------------------------------------------------------

  // Long enough for a full frame, a 1,460-byte drained run, the freeing of
  // its blocks and the engine's immediate ACK back at the venue
  localparam int RX_SETTLE = 800;

  int unsigned rx_viss[64];

  task automatic rx_open(input int s, input int port = 0,
                         input int unsigned viss = 32'h7000_0000);
    /*verilator no_inline_task*/
    note_session(s, port, 1'b0);
    rx_viss[s] = viss;
    setup_session(s, port, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000, viss);
    quiesce(s);
  endtask

  // Segments are sent only by the test, and the venue retransmits nothing
  // by itself within the watchdog.
  task automatic rx_manual(input int s, input int bulletins);
    /*verilator no_inline_task*/
    gy_env_peer(s, PEER_SET_RTO, 10_000_000, 0, 0);
    gy_env_peer(s, PEER_SET_FAST_RTX, 0, 0, 0);
    gy_env_peer(s, PEER_SET_SEGMENTATION, 0, 1, 1460);
    for (int i = 0; i < bulletins; i++) gy_env_peer(s, PEER_SEND_BULLETIN, 16 * s + i, 0, 0);
  endtask

  function automatic int rx_next_off(input int s);
    return int'(gy_env_peer_query(s, PEER_OUT_LEN) - gy_env_peer_query(s, PEER_UNSENT));
  endfunction

  // Stream offset of a sequence number of the venue
  function automatic int rx_off_of(input int s, input int unsigned seq);
    return int'(seq - rx_viss[s] - 32'd1);
  endfunction

  // A stored or dropped segment is acknowledged at once, so the venue sees
  // an ACK before the settle time ends.
  task automatic rx_expect_dup_ack(input int s, input longint earlier, input string what);
    /*verilator no_inline_task*/
    if (gy_env_peer_query(s, PEER_ENG_ACKS) <= earlier)
      fail($sformatf("session %0d: no immediate ACK after %s", s, what));
  endtask

  // New bytes at the venue's send point
  task automatic rx_new(input int s, input int len, input int flags = SEG_GOOD,
                        input bit above = 1'b1);
    /*verilator no_inline_task*/
    longint dups = gy_env_peer_query(s, PEER_ENG_ACKS);
    int     off = rx_next_off(s);
    if (gy_env_peer_segment(s, len, flags) != len)
      fail($sformatf("session %0d: venue could not send %0d bytes at offset %0d", s, len, off));
    wait_cycles(RX_SETTLE);
    if (above && flags == SEG_GOOD)
      rx_expect_dup_ack(s, dups, $sformatf("a segment at offset %0d", off));
  endtask

  // Bytes the venue already sent once
  task automatic rx_again(input int s, input int off, input int len, input int flags = SEG_GOOD,
                          input int settle = RX_SETTLE);
    /*verilator no_inline_task*/
    if (gy_env_peer_range(s, off, len, flags) != len)
      fail($sformatf("session %0d: venue could not send offsets %0d to %0d", s, off, off + len));
    wait_cycles(settle);
  endtask

  task automatic rx_again_dup(input int s, input int off, input int len);
    /*verilator no_inline_task*/
    longint dups = gy_env_peer_query(s, PEER_ENG_ACKS);
    rx_again(s, off, len);
    rx_expect_dup_ack(s, dups, $sformatf("offsets %0d to %0d", off, off + len));
  endtask

  // Fills a hole and expects the drain: the drained byte count of the model
  // on the stream, and the end of the run acknowledged at once. The count
  // the test works out by hand checks the model.
  task automatic rx_fill(input int s, input int off, input int len, input int drained,
                         input int settle = RX_SETTLE);
    /*verilator no_inline_task*/
    longint earlier = gy_env_model_query(s, MODEL_DRAINED_BYTES);
    longint want = gy_env_model_query(s, MODEL_RX_DRAIN_DUE);
    longint una;
    rx_again(s, off, len, SEG_GOOD, settle);
    want = gy_env_model_query(s, MODEL_RX_DRAIN_DUE) - want;
    if (want != drained)
      fail($sformatf("session %0d: model drains %0d bytes after offsets %0d to %0d, %0d intended",
                     s, want, off, off + len, drained));
    if (gy_env_model_query(s, MODEL_DRAINED_BYTES) - earlier != want)
      fail($sformatf("session %0d: %0d bytes drained after offsets %0d to %0d, model %0d", s,
                     gy_env_model_query(s, MODEL_DRAINED_BYTES) - earlier, off, off + len,
                     want));
    if (drained > 0) begin
      una = rx_viss[s] + 1 + gy_env_model_query(s, MODEL_COMMITTED);
      if (32'(gy_env_peer_query(s, PEER_SND_UNA)) != 32'(una))
        fail($sformatf("session %0d: venue SND.UNA %h after a drained run, committed to %h", s,
                       32'(gy_env_peer_query(s, PEER_SND_UNA)), 32'(una)));
    end
  endtask

  // Drops are compared only where segments arrive one at a time, because
  // the store's outcome depends on the drain and block timing otherwise.
  task automatic rx_check_counters(input int s, input string where, input bit exact = 1'b1);
    /*verilator no_inline_task*/
    logic [31:0] drops, csum;
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_CNT_DROP, drops);
    csr_read(R_CNT_CSUM_ERR, csum);
    if (exact && drops != 32'(gy_env_model_query(s, MODEL_RX_DROPS)))
      fail($sformatf("session %0d %s: CNT_DROP %0d, model %0d", s, where, drops,
                     gy_env_model_query(s, MODEL_RX_DROPS)));
    if (csum != 32'(gy_env_model_query(s, MODEL_CSUM_ERR)))
      fail($sformatf("session %0d %s: CNT_CSUM_ERR %0d, model %0d", s, where, csum,
                     gy_env_model_query(s, MODEL_CSUM_ERR)));
  endtask

  // A one-byte duplicate draws an immediate ACK, whose window field must
  // match the model whatever the session holds in the store.
  task automatic rx_check_window(input int s, input string where, input bit exact = 1'b1);
    /*verilator no_inline_task*/
    longint acks = gy_env_peer_query(s, PEER_ENG_ACKS);
    void'(gy_env_peer_range(s, 0, 1, SEG_GOOD));
    wait_cycles(RX_SETTLE);
    if (gy_env_peer_query(s, PEER_ENG_ACKS) == acks)
      fail($sformatf("session %0d %s: no immediate ACK for a duplicate byte", s, where));
    if (gy_env_peer_query(s, PEER_ENG_WINDOW) != gy_env_model_query(s, MODEL_RX_WINDOW))
      fail($sformatf("session %0d %s: window field %0d with %0d bytes held, model %0d", s, where,
                     gy_env_peer_query(s, PEER_ENG_WINDOW), gy_env_model_query(s, MODEL_RX_HELD),
                     gy_env_model_query(s, MODEL_RX_WINDOW)));
    rx_check_counters(s, where, exact);
  endtask

  task automatic rx_finish(input int s, input bit exact = 1'b1);
    /*verilator no_inline_task*/
    quiesce(s, 200000, 1'b1);
    if (gy_env_model_query(s, MODEL_RX_HELD) != 0)
      fail($sformatf("session %0d: model still holds %0d bytes", s,
                     gy_env_model_query(s, MODEL_RX_HELD)));
    rx_check_window(s, "at the end", exact);
    // the venue checks the right edge of every engine ACK, and it must have
    // seen some
    if (gy_env_peer_query(s, PEER_ADV_CHECKED) == 0)
      fail($sformatf("session %0d: no engine ACK had its right edge checked", s));
    $display("MEASURE %s session%0d right_edge_checked=%0d moved_left=%0d", run_name, s,
             gy_env_peer_query(s, PEER_ADV_CHECKED), gy_env_peer_query(s, PEER_ADV_SHRINKS));
    $display("MEASURE %s session%0d drained_bytes=%0d drained_runs=%0d drops=%0d stored=%0d",
             run_name, s, gy_env_model_query(s, MODEL_DRAINED_BYTES),
             gy_env_model_query(s, MODEL_DRAINED_RUNS), gy_env_model_query(s, MODEL_RX_DROPS),
             gy_env_model_query(s, MODEL_RX_STORED));
  endtask

  localparam string RX_ALLOW =
    "retransmission,not captured,out-of-order,duplicate ack,ACKed segment,spurious";

  // Waits for the first drained transfer of a session on its port
  task automatic rx_wait_drain(input int s, input int port, output bit seen);
    /*verilator no_inline_task*/
    seen = 1'b0;
    for (int n = 0; n < 4000; n++) begin
      @(posedge clk);
      if (dec_tvalid[port] && dec_tuser[port].drained && dec_tuser[port].session == 6'(s)) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  // ---- Four runs and the fifth ----------------------------------------------------------

  // A fifth run is dropped and counted, the four held drain once the gaps
  // are filled, and the window field stays whole while bytes are held.
  task automatic t_rx_ooo_fifth();
    /*verilator no_inline_task*/
    int hole, gap[5], seg[5];
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 8);
    hole = rx_next_off(0);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    for (int k = 0; k < 5; k++) begin
      seg[k] = rx_next_off(0);
      rx_new(0, 100 + 10 * k);
      gap[k] = rx_next_off(0);
      rx_new(0, 50, SEG_BAD_FCS, 1'b0);
      rx_check_counters(0, $sformatf("after run %0d", k + 1));
    end
    if (gy_env_model_query(0, MODEL_RX_RUNS) != 4 || gy_env_model_query(0, MODEL_RX_DROPS) != 1)
      fail("the model does not hold four runs with the fifth dropped");
    rx_check_window(0, "with four runs");

    // fill the hole and each gap in turn, the fifth segment last
    rx_fill(0, hole, 100, 100);
    rx_check_window(0, "with three runs");
    for (int k = 0; k < 3; k++) rx_fill(0, gap[k], 50, 100 + 10 * (k + 1));
    rx_fill(0, gap[3], 50, 0);
    rx_fill(0, seg[4], 140, 0);
    rx_fill(0, gap[4], 50, 0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Overlap with held bytes -------------------------------------------------------------

  // Overlapping and duplicate segments above a hole merge into one run,
  // which drains exactly once. A segment of the draining session that
  // arrives during its drain is stored and drained by a later run.
  task automatic t_rx_ooo_overlap_held();
    /*verilator no_inline_task*/
    int  h, n, earlier;
    bit  seen;
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 12);
    h = rx_next_off(0);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    rx_new(0, 200);                                   // [h+100, h+300)
    rx_new(0, 200, SEG_BAD_FCS, 1'b0);                // sent, lost
    rx_again_dup(0, h + 200, 200);                    // overlaps the run
    rx_again_dup(0, h + 150, 100);                    // inside it, dropped
    rx_check_counters(0, "after a duplicate of held bytes");
    rx_again_dup(0, h + 400, 100);                    // touches its end
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);                // [h+500, h+600) lost
    rx_new(0, 100);                                   // second run
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);                // [h+700, h+800) lost
    rx_new(0, 100);                                   // third run
    if (gy_env_model_query(0, MODEL_RX_RUNS) != 3) fail("the model does not hold three runs");
    rx_check_window(0, "with three runs");
    rx_again_dup(0, h + 450, 400);                    // bridges all three
    if (gy_env_model_query(0, MODEL_RX_RUNS) != 1) fail("the model does not hold one run");
    rx_again_dup(0, h + 100, 800);                    // the whole run again
    rx_check_window(0, "with one merged run");
    rx_fill(0, h, 100, 800);

    // a long run, and new bytes of the same session sent while it drains
    for (int round = 0; round < 3; round++) begin
      h = rx_next_off(0);
      rx_new(0, 60, SEG_BAD_FCS, 1'b0);
      rx_new(0, 1460);
      earlier = int'(gy_env_model_query(0, MODEL_DRAINED_RUNS));
      void'(gy_env_peer_range(0, h, 60, SEG_GOOD));
      rx_wait_drain(0, 0, seen);
      if (!seen) fail("no drain after the hole was filled");
      wait_cycles(20 * round);
      n = gy_env_peer_segment(0, 300, SEG_GOOD);
      wait_cycles(4 * RX_SETTLE);
      if (gy_env_model_query(0, MODEL_COMMITTED) != rx_next_off(0))
        fail($sformatf("round %0d: %0d of %0d bytes delivered with the venue silent", round,
                       gy_env_model_query(0, MODEL_COMMITTED), rx_next_off(0)));
      $display("MEASURE %s round%0d drained_runs=%0d", run_name, round,
               gy_env_model_query(0, MODEL_DRAINED_RUNS) - earlier);
    end
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Overlap with delivered bytes --------------------------------------------------------

  // Retransmissions that overlap bytes already delivered: trimmed when they
  // reach past RCV.NXT, dropped when they do not, and held runs drain only
  // their bytes above RCV.NXT.
  task automatic t_rx_ooo_overlap_delivered();
    /*verilator no_inline_task*/
    int h;
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 8);
    h = rx_next_off(0);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    rx_new(0, 200);                                   // [h+100, h+300) held
    rx_fill(0, h, 200, 100);                          // live to h+200, drain 100
    rx_again_dup(0, h + 50, 200);                     // below RCV.NXT
    rx_again_dup(0, h, 1);
    rx_check_counters(0, "after duplicates of delivered bytes");

    rx_new(0, 100, SEG_BAD_FCS, 1'b0);                // [h+300, h+400) lost
    rx_new(0, 100);                                   // [h+400, h+500) held
    rx_fill(0, h + 250, 200, 50);                     // trims 50, drains 50

    rx_new(0, 100, SEG_BAD_FCS, 1'b0);                // [h+500, h+600) lost
    rx_new(0, 100);                                   // [h+600, h+700) held
    rx_check_window(0, "with one run");
    rx_fill(0, h + 450, 250, 0);                      // covers the run
    rx_check_window(0, "with the run covered by live bytes");
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Store full ---------------------------------------------------------------------------

  // Two sessions share the store. Segments that need a block when none is
  // free are dropped, and are stored once a drain has freed blocks.
  task automatic t_rx_ooo_full();
    /*verilator no_inline_task*/
    int h0, h1, lost[$], off, drops;
    reset_and_wait();
    rx_open(0);
    rx_open(1, 0, 32'h7100_0000);
    rx_manual(0, 24);
    rx_manual(1, 8);
    h1 = rx_next_off(1);
    rx_new(1, 40, SEG_BAD_FCS, 1'b0);
    rx_new(1, 1000);
    h0 = rx_next_off(0);
    rx_new(0, 40, SEG_BAD_FCS, 1'b0);
    for (int k = 0; k < 6; k++) begin
      off = rx_next_off(0);
      drops = int'(gy_env_model_query(0, MODEL_RX_DROPS));
      rx_new(0, 700);
      if (gy_env_model_query(0, MODEL_RX_DROPS) != drops) lost.push_back(off);
      rx_check_counters(0, $sformatf("after segment %0d", k));
    end
    $display("MEASURE %s blocks_used=%0d dropped_segments=%0d", run_name,
             gy_env_model_query(0, MODEL_RX_BLOCKS), lost.size());
    if (lost.size() == 0) fail("the store never filled");
    rx_check_window(0, "with the store full");
    rx_check_window(1, "with the store full");

    // session 1 drains and frees its blocks, so one retransmission fits
    rx_fill(1, h1, 40, 1000);
    drops = int'(gy_env_model_query(0, MODEL_RX_DROPS));
    rx_again_dup(0, lost[0], 700);
    if (gy_env_model_query(0, MODEL_RX_DROPS) != drops)
      fail("the model drops the segment after blocks were freed");
    rx_check_counters(0, "after the store had room again");
    rx_fill(0, h0, 40, lost[0] + 700 - h0 - 40);
    foreach (lost[k]) if (k > 0) rx_again(0, lost[k], 700);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    rx_finish(1);
    finish_test(RX_ALLOW);
  endtask

  // ---- Sequence wraparound ------------------------------------------------------------------

  // Runs, blocks and the drain straddle the wrap of the venue's sequence.
  task automatic t_rx_ooo_wrap();
    /*verilator no_inline_task*/
    int unsigned viss = 32'hFFFF_F400;
    int to_wrap, h;
    reset_and_wait();
    rx_open(0, 0, viss);
    rx_manual(0, 10);
    to_wrap = rx_off_of(0, 32'h0) - rx_next_off(0);
    // in order to 300 bytes short of the wrap
    while (to_wrap > 300 + 1000) begin
      rx_new(0, 1000, SEG_GOOD, 1'b0);
      to_wrap -= 1000;
    end
    rx_new(0, to_wrap - 300, SEG_GOOD, 1'b0);
    h = rx_next_off(0);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);               // hole below the wrap
    rx_new(0, 400);                                  // run across the wrap
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    rx_new(0, 200);                                  // second run above it
    rx_again_dup(0, h + 250, 100);                   // held bytes at the wrap
    rx_again_dup(0, h + 450, 200);                   // bridges the two runs
    rx_check_window(0, "across the wrap");
    rx_fill(0, h, 100, 700);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    rx_new(0, 300);
    rx_fill(0, h + 800, 100, 300);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Killed frames carrying out-of-order segments ------------------------------------------

  // A killed frame over held bytes, with wrong payload, leaves them and
  // holds nothing. A killed frame is neither stored nor counted as a drop.
  task automatic t_rx_ooo_kill();
    /*verilator no_inline_task*/
    int h;
    logic [31:0] fcs_count;
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 8);
    h = rx_next_off(0);
    rx_new(0, 100, SEG_BAD_FCS, 1'b0);
    rx_new(0, 200);                                  // [h+100, h+300) held
    rx_new(0, 200, SEG_ERROR_CHAR, 1'b0);            // [h+300, h+500) killed
    gy_env_peer(0, PEER_CORRUPT_NEXT, 0, 0, 0);
    rx_again(0, h + 150, 350);                       // wrong bytes, bad checksum
    rx_again(0, h + 120, 300, SEG_BAD_FCS);
    rx_check_counters(0, "after killed frames");
    rx_check_window(0, "after killed frames");
    rx_again_dup(0, h + 300, 200);                   // now good, merges
    gy_env_peer(0, PEER_CORRUPT_NEXT, 0, 0, 0);
    rx_again(0, h, 100);                             // killed hole fill
    if (gy_env_model_query(0, MODEL_DRAINED_BYTES) != 0)
      fail("the model drained after a killed hole fill");
    rx_fill(0, h, 100, 400);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    csr_read(R_PORT_BASE + 16'h0C, fcs_count);
    if (fcs_count != 32'(gy_env_model_query(0, MODEL_RX_FCS_SENT_0)))
      fail($sformatf("RX_FCS %0d, %0d sent", fcs_count,
                     gy_env_model_query(0, MODEL_RX_FCS_SENT_0)));
    csr_expect(R_PORT_BASE + 16'h10, 32'(gy_env_model_query(0, MODEL_RX_ERR_SENT_0)));
    finish_test(RX_ALLOW);
  endtask

  // ---- Reset in mid-drain -----------------------------------------------------------------

  task automatic rx_long_run(input int s, output int hole);
    /*verilator no_inline_task*/
    hole = rx_next_off(s);
    rx_new(s, 60, SEG_BAD_FCS, 1'b0);
    rx_new(s, 1460);
    void'(gy_env_peer_range(s, hole, 60, SEG_GOOD));
  endtask

  // A session reset that reaches a drained run kills it, an access follows
  // in the next cycle, and the reopened session delivers afresh. A full
  // reset in mid-drain leaves nothing of the store behind.
  task automatic t_rx_ooo_reset_drain();
    /*verilator no_inline_task*/
    int          h;
    bit          seen, killed, closed;
    logic [31:0] state;
    logic [1:0]  resp;
    bit          ok;
    reset_and_wait();
    rx_open(0);
    rx_open(1, 0, 32'h7100_0000);
    rx_manual(0, 8);
    rx_manual(1, 8);

    // session reset in the drain
    rx_long_run(0, h);
    rx_wait_drain(0, 0, seen);
    if (!seen) fail("no drain after the hole was filled");
    killed = 1'b0;
    closed = 1'b0;
    fork
      begin
        for (int n = 0; n < 600 && !closed; n++) begin
          @(posedge clk);
          if (dec_tvalid[0] && dec_tlast[0] && dec_tuser[0].drained &&
              dec_tuser[0].session == 6'd0) begin
            killed = dec_tuser[0].kill;
            closed = 1'b1;
          end
        end
      end
      begin
        // the read goes out in the cycle after the write response
        csr_write(R_SESSION_CMD, 32'd0 | (32'd3 << 8));
        csr_read_resp(R_SESSION_STATE, state, resp);
        if (resp !== RESP_OKAY) fail("read after the session reset answered an error");
      end
    join
    if (!closed || !killed)
      fail($sformatf("drained run after a session reset: closed %b killed %b", closed, killed));
    gy_env_set_live(0, 0);
    wait_cycles(200);
    if (gy_env_peer_query(0, PEER_RST_RX) == 0) fail("no RST after the session reset");

    // the other session is unaffected and the reset session opens again
    rx_long_run(1, h);
    wait_cycles(RX_SETTLE);
    gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(1);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    open_session(0, ok);
    if (!ok) finish_test("");
    rx_manual(0, 4);
    rx_long_run(0, h);
    wait_cycles(RX_SETTLE);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);

    // full reset in the drain, with every port accessed in the first cycle
    rx_manual(0, 4);
    rx_long_run(0, h);
    rx_wait_drain(0, 0, seen);
    if (!seen) fail("no drain before the full reset");
    reset_with_access(1'b0);
    mtpl_loaded = 1'b0;
    rx_open(0);
    rx_check_window(0, "after the full reset");
    rx_manual(0, 4);
    rx_long_run(0, h);
    wait_cycles(RX_SETTLE);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test({RX_ALLOW, ",same ports,reset"});
  endtask

  // ---- Drain after a killed live frame --------------------------------------------------------

  // Session 0's hole fill is followed at the shortest gap by a frame of
  // session 1 with a bad FCS, so the drain of session 0, which carries
  // fills, is due while that frame is open. Its records must survive the
  // kill.
  task automatic t_rx_ooo_drain_kill();
    /*verilator no_inline_task*/
    int h, b;
    reset_and_wait();
    rx_open(0);
    rx_open(1, 0, 32'h7100_0000);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, 500);
    rx_manual(0, 0);
    rx_manual(1, 40);
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 8; i++)
        gy_env_peer(0, PEER_SEND_FILL, 64'h7300_0000 + 16 * round + i, 3, 4321);
      h = rx_next_off(0);
      rx_new(0, 30 + round, SEG_BAD_FCS, 1'b0);
      rx_new(0, 8 * 35 - 30 - round);
      b = rx_next_off(1);
      void'(gy_env_peer_range(0, h, 30 + round, SEG_GOOD));
      void'(gy_env_peer_segment(1, 40 + 97 * round, SEG_BAD_FCS));
      wait_cycles(RX_SETTLE);
      rx_again(1, b, 40 + 97 * round);
      if (gy_env_model_query(0, MODEL_COMMITTED) != rx_next_off(0))
        fail($sformatf("round %0d: %0d of %0d bytes of session 0 delivered", round,
                       gy_env_model_query(0, MODEL_COMMITTED), rx_next_off(0)));
    end
    gy_env_peer(1, PEER_SET_RTO, 20000, 0, 0);
    gy_env_peer(1, PEER_SET_SEGMENTATION, 1, 1, 1460);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    quiesce(1, 400000);
    if (gy_env_model_query(0, MODEL_DRAINED_RUNS) < 12)
      fail($sformatf("only %0d drained runs", gy_env_model_query(0, MODEL_DRAINED_RUNS)));
    finish_test(RX_ALLOW);
  endtask

  // ---- Random loss, reordering and duplication -------------------------------------------------

  // Every venue byte must reach the stream once and in order, which the
  // model checks, and some must come through the store.
  task automatic t_rx_ooo_random();
    /*verilator no_inline_task*/
    int sessions = PORTS == 1 ? 3 : 4;
    max_cycles = 8_000_000;
    reset_and_wait();
    for (int s = 0; s < sessions; s++)
      rx_open(s, s % PORTS, s == 1 ? 32'hFFFF_E000 : 32'h7000_0000 + 32'(s) * 32'h0100_0000);
    gy_env_peer(0, PEER_SET_RTO, 50000, 0, 0);
    for (int round = 0; round < 2; round++) begin
      gy_env_peer(0, PEER_SET_REORDER_DEPTH, round == 0 ? 4 : 2, 0, 0);
      gy_env_peer(0, PEER_SET_IMPAIR, 30, 30, round == 0 ? 150 : 80);
      for (int s = 0; s < sessions; s++) begin
        gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, round == 0 ? 1460 : 120);
        venue_mix(s, round == 0 ? 120 : 80, round == 0);
      end
      for (int s = 0; s < sessions; s++) quiesce(s, 1500000);
    end
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    for (int s = 0; s < sessions; s++) begin
      rx_finish(s, 1'b0);
      check_tcp_registers(s);
    end
    $display("MEASURE %s drained_bytes=%0d drained_runs=%0d", run_name,
             gy_env_model_query(0, MODEL_DRAINED_BYTES), gy_env_model_query(0, MODEL_DRAINED_RUNS));
    if (gy_env_model_query(0, MODEL_DRAINED_BYTES) == 0)
      fail("no byte came from the out-of-order store");
    // The venue cuts its retransmissions afresh, so an ACK of RCV.NXT can end
    // inside a segment it first sent longer, which tshark calls partial.
    finish_test({RX_ALLOW, ",partial acknowledgement"});
  endtask

  // ---- Last free block taken by both ports ---------------------------------------------------

  // Loses bytes up to the next block boundary, so that the next new byte of
  // the session needs a block of its own
  task automatic rx_hole_to_block(input int s, output int hole, output int hole_len);
    /*verilator no_inline_task*/
    hole = rx_next_off(s);
    hole_len = 256 - int'((rx_viss[s] + 32'd1 + 32'(hole)) % 256);
    rx_new(s, hole_len, SEG_BAD_FCS, 1'b0);
  endtask

  // A run of exactly the given number of blocks above a lost segment
  task automatic rx_hold_blocks(input int s, input int blocks, output int hole,
                                output int hole_len);
    /*verilator no_inline_task*/
    int left = blocks;
    rx_hole_to_block(s, hole, hole_len);
    while (left > 0) begin
      int n = left < 5 ? left : 5;
      rx_new(s, 256 * n);
      left -= n;
    end
  endtask

  // Sessions 2 and 3 hold all blocks but one. Sessions 0 and 1, one on each
  // port, then send a segment that needs a new block, starting in the same
  // cycle on lane 0 with equal lengths, so both ports ask for the last block
  // together. Port 0 must get it and port 1's segment is dropped, which the
  // model decides because it takes blocks in the cycle of each byte, port 0
  // first within a cycle.
  task automatic t_rx_ooo_last_block();
    /*verilator no_inline_task*/
    localparam int STORE_BLOCKS = 64;
    localparam int RACE_LEN = 100;
    int     hole[4], hole_len[4], race[2], held[4];
    longint drops[2], stored[2], acks[2];
    longint start[2];
    if (PORTS < 2) begin
      fail("the store race needs two ports");
      finish_test("");
    end
    reset_and_wait();
    for (int s = 0; s < 4; s++) rx_open(s, s % 2, 32'h7000_00FF + 32'(s) * 32'h0100_0000);
    for (int s = 0; s < 4; s++) rx_manual(s, s < 2 ? 4 : 20);

    // fill all blocks but one
    held[2] = STORE_BLOCKS / 2 - 1;
    held[3] = STORE_BLOCKS / 2;
    for (int s = 2; s < 4; s++) rx_hold_blocks(s, held[s], hole[s], hole_len[s]);
    for (int s = 0; s < 2; s++) rx_hole_to_block(s, hole[s], hole_len[s]);
    if (gy_env_model_query(0, MODEL_RX_BLOCKS) != STORE_BLOCKS - 1)
      fail($sformatf("the model holds %0d blocks before the race, %0d intended",
                     gy_env_model_query(0, MODEL_RX_BLOCKS), STORE_BLOCKS - 1));
    for (int s = 2; s < 4; s++) rx_check_counters(s, "with the store filled");

    // both ports race for the last block
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 12, 12, 0);
    wait_cycles(100);
    for (int s = 0; s < 2; s++) begin
      race[s] = rx_next_off(s);
      drops[s] = gy_env_model_query(s, MODEL_RX_DROPS);
      stored[s] = gy_env_model_query(s, MODEL_RX_STORED);
      acks[s] = gy_env_peer_query(s, PEER_ENG_ACKS);
    end
    for (int s = 0; s < 2; s++)
      if (gy_env_peer_segment(s, RACE_LEN, SEG_GOOD) != RACE_LEN)
        fail($sformatf("session %0d: venue could not send the race segment", s));
    wait_cycles(RX_SETTLE);
    for (int s = 0; s < 2; s++) start[s] = gy_env_peer_query(s, PEER_SEG_START_AT);
    $display("MEASURE %s race_start_cycles port0=%0d port1=%0d", run_name, start[0], start[1]);
    if (start[0] != start[1]) fail("the two race segments did not start in the same cycle");
    if (gy_env_model_query(0, MODEL_RX_STORED) != stored[0] + 1 ||
        gy_env_model_query(1, MODEL_RX_DROPS) != drops[1] + 1)
      fail("the model does not hold port 0's race segment and drop port 1's");
    for (int s = 0; s < 2; s++) begin
      rx_expect_dup_ack(s, acks[s], "the race segment");
      rx_check_counters(s, "after the race");
    end
    for (int p = 0; p < 2; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 16, 500);

    // still no block for the dropped segment
    rx_again_dup(1, race[1], RACE_LEN);
    if (gy_env_model_query(1, MODEL_RX_DROPS) != drops[1] + 2)
      fail("the model stores the retransmission with the store full");
    rx_check_counters(1, "with the store full");

    // the fillers drain, then the venue's retransmission is held
    for (int s = 2; s < 4; s++) rx_fill(s, hole[s], hole_len[s], 256 * held[s], 5 * RX_SETTLE);
    rx_again_dup(1, race[1], RACE_LEN);
    if (gy_env_model_query(1, MODEL_RX_STORED) != stored[1] + 1)
      fail("the model drops the retransmission after the store emptied");
    rx_check_counters(1, "after the retransmission");
    for (int s = 0; s < 2; s++) rx_fill(s, hole[s], hole_len[s], RACE_LEN);

    for (int s = 0; s < 4; s++) gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int s = 0; s < 4; s++) rx_finish(s);
    finish_test(RX_ALLOW);
  endtask
