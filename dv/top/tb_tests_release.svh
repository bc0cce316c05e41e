// =============================================================================
// tb_tests_release.svh : Store release bound under a burst of requests
// =============================================================================

  // ---- Receive frame monitor -------------------------------------------------------------

  // Start, start lane and terminate of every frame on xgmii_rx while the
  // watch is on, per port in arrival order
  typedef struct {
    longint start;
    int     lane;
    longint term;
  } release_frame_t;

  release_frame_t release_frames[2][$];
  bit             release_watch;

  always @(posedge clk) begin : release_rx_monitor
    if (release_watch && rst_n && !finished)
      for (int p = 0; p < PORTS; p++)
        for (int lane = 0; lane < 8; lane++) begin
          if (!xgmii_rx_ctrl[p][lane]) continue;
          if (xgmii_rx_data[p][8*lane+:8] == GY_XGMII_START) begin
            release_frame_t f;
            f.start = cycle;
            f.lane = lane;
            f.term = -1;
            release_frames[p].push_back(f);
          end else if (xgmii_rx_data[p][8*lane+:8] == GY_XGMII_TERM &&
                       release_frames[p].size() > 0 &&
                       release_frames[p][release_frames[p].size() - 1].term < 0) begin
            release_frames[p][release_frames[p].size() - 1].term = cycle;
          end
        end
  end

  // ---- Figures ------------------------------------------------------------------------------

  // Every race frame carries this many payload bytes in one store word,
  // behind the 54-byte untagged header without options
  localparam int RELEASE_PAYLOAD = 8;
  localparam int RELEASE_HEADER  = 54;

  // Release check of Interface Specification, section 4.9.1: a block freed
  // by a request in cycle E is free from E + 5 at the earliest and from
  // E + SESSIONS + 8 at the latest.
  localparam int RELEASE_FIRST  = 5;
  localparam int RELEASE_LATEST = SESSIONS + 8;

  // Cycle of the terminate and of the store word's take, both counted from
  // the start character (section 4.9.1, table Header and block takes)
  function automatic int release_term_after(input int lane);
    return (lane + 8 + RELEASE_HEADER + RELEASE_PAYLOAD + 4) / 8;
  endfunction

  function automatic int release_take_after(input int lane);
    return (lane + 8 + RELEASE_HEADER + RELEASE_PAYLOAD - 1) / 8 + 3;
  endfunction

  // ---- Sessions ---------------------------------------------------------------------------

  // The session whose blocks are released has the highest number, so that
  // every other request is checked first. The racer, the fillers and the
  // burst sessions are all below it.
  int release_victim, release_racer, release_filler[2], release_burst_n;
  int release_filler_blocks[2], release_filler_hole[2], release_filler_hole_len[2];
  int release_victim_hole, release_victim_hole_len, release_victim_off;
  int release_racer_hole, release_racer_hole_len;
  bit release_victim_sent;
  bit release_burst_opened;

  // Cycles from a venue frame's hand-over to its start character on an idle
  // port, measured in the first round
  int release_latency;

  task automatic release_session_state(input int s, output logic [31:0] state);
    /*verilator no_inline_task*/
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_SESSION_STATE, state);
  endtask

  // Opens the burst sessions together and waits only for ESTABLISHED, not
  // for their lost-order sweeps, which run one session at a time
  task automatic release_open_burst(input bit configure);
    /*verilator no_inline_task*/
    logic [31:0] state;
    for (int s = 0; s < release_burst_n; s++)
      if (configure) begin
        note_session(s, s % PORTS, 1'b0);
        configure_session(s, s % PORTS, 1'b0, 32'h1000_0000 + 32'(s) * 32'h0100_0000,
                          32'h7000_0000 + 32'(s) * 32'h0100_0000);
      end
    for (int s = 0; s < release_burst_n; s++) begin
      csr_write(R_SESSION_CMD, 32'(s) | (32'd1 << 8));
      gy_env_recon_open(s);
    end
    for (int s = 0; s < release_burst_n; s++) begin
      int n = 0;
      do begin
        if (n > 0) wait_cycles(50);
        release_session_state(s, state);
        if (++n > 400) begin
          fail($sformatf("burst session %0d not ESTABLISHED, state %h", s, state));
          return;
        end
      end while (state[3:0] != 4'(GY_TCP_ESTABLISHED));
    end
    release_settle();
  endtask

  // Waits until no session of the burst has a frame queued at the venue and
  // both ports have been quiet for a while
  task automatic release_settle();
    /*verilator no_inline_task*/
    for (int n = 0; n < 200; n++) begin
      bit busy = 1'b0;
      for (int s = 0; s < release_burst_n; s++)
        if (gy_env_peer_query(s, PEER_QUEUED) != 0 || gy_env_peer_query(s, PEER_UNACKED) != 0)
          busy = 1'b1;
      if (!busy) break;
      wait_cycles(100);
    end
    wait_cycles(2000);
  endtask

  // SESSION_CMD writes back to back: address and data stay valid and move
  // on at every handshake, and every response is taken at once
  longint release_cmd_first, release_cmd_last;

  task automatic release_cmd_burst(input int cmd);
    /*verilator no_inline_task*/
    int aw = 0, w = 0, b = 0, n = 0;
    release_cmd_first = -1;
    s_axil_awaddr  <= R_SESSION_CMD;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= 32'(cmd) << 8;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    while (b < release_burst_n) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready && ++aw == release_burst_n) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) begin
        if (w == 0) release_cmd_first = cycle;
        release_cmd_last = cycle;
        if (++w == release_burst_n) s_axil_wvalid <= 1'b0;
        else s_axil_wdata <= 32'(w) | (32'(cmd) << 8);
      end
      if (s_axil_bvalid) begin
        if (s_axil_bresp !== RESP_OKAY) fail("SESSION_CMD in the burst answered an error");
        b++;
      end
      if (++n > 20000) begin
        fail($sformatf("SESSION_CMD burst: %0d of %0d writes answered", b, release_burst_n));
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
        return;
      end
    end
  endtask

  // Every burst session CLOSED and its RST seen by the venue
  task automatic release_close_burst(input longint rsts_before[64]);
    /*verilator no_inline_task*/
    logic [31:0] state;
    for (int s = 0; s < release_burst_n; s++) begin
      int n = 0;
      do begin
        if (n > 0) wait_cycles(20);
        release_session_state(s, state);
        if (++n > 500) begin
          fail($sformatf("burst session %0d not CLOSED after its reset, state %h", s, state));
          break;
        end
      end while (state[3:0] != 4'(GY_TCP_CLOSED));
      gy_env_set_live(s, 0);
    end
    for (int s = 0; s < release_burst_n; s++) begin
      int n = 0;
      while (gy_env_peer_query(s, PEER_RST_RX) == rsts_before[s] && n++ < 400) wait_cycles(20);
      if (gy_env_peer_query(s, PEER_RST_RX) == rsts_before[s])
        fail($sformatf("burst session %0d: no RST after its reset", s));
    end
    wait_cycles(RX_SETTLE);
  endtask

  // ---- One race ---------------------------------------------------------------------------

  task automatic release_drops(input int s, output longint drops);
    /*verilator no_inline_task*/
    logic [31:0] value;
    csr_write(R_SESSION_SELECT, 32'(s));
    csr_read(R_CNT_DROP, value);
    drops = longint'(value);
  endtask

  // Results per round, for the summary
  typedef struct {
    bit     burst;
    bit     stored;
    longint release_at;
    longint take_at;
    longint cmd_first;
    longint cmd_last;
  } release_round_t;

  release_round_t release_rounds[$];

  // The victim's killed frame takes the last free block, and its merge 3
  // cycles after the verdict (cycle E) asks for the check that frees it.
  // The racer's frame starts so that its store word takes a block in
  // E + target. With burst set, SESSION_CMD resets of every burst session
  // are written back to back from cycle E - lead on. Killed duplicates of
  // the fillers, each a request of a session below the victim, follow the
  // victim's frame on its port and precede the racer's on the other, the
  // first ending with the victim's. Returns the offset seen and whether the
  // racer's segment was stored.
  task automatic release_race(input int target, input bit burst, input int lead,
                              output int seen, output bit stored);
    /*verilator no_inline_task*/
    int     vport = session_port[release_victim];
    int     rport = session_port[release_racer];
    int     start_gap = target + RELEASE_FIRST - 1;
    int     extra[2], race_off;
    longint c0, e, take, drops_before, drops_after, acks, rsts[64];
    release_frame_t vf, rf;
    string  what;
    release_round_t r;
    what = $sformatf("race at E + %0d%s", target, burst ? " after a reset burst" : "");
    seen = -1000;
    stored = 1'b0;

    if (gy_env_model_query(release_victim, MODEL_RX_BLOCKS) != (PORTS == 1 ? 15 : 63))
      fail($sformatf("%s: the model holds %0d blocks before the race, %0d intended", what,
                     gy_env_model_query(release_victim, MODEL_RX_BLOCKS), PORTS == 1 ? 15 : 63));
    if (burst) begin
      release_open_burst(!release_burst_opened);
      release_burst_opened = 1'b1;
    end
    for (int s = 0; s < release_burst_n; s++) rsts[s] = gy_env_peer_query(s, PEER_RST_RX);
    rx_hole_to_block(release_racer, release_racer_hole, release_racer_hole_len);
    race_off = rx_next_off(release_racer);
    release_drops(release_racer, drops_before);
    acks = gy_env_peer_query(release_racer, PEER_ENG_ACKS);

    // one port carries the victim and the racer, or each has its own
    for (int p = 0; p < PORTS; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 5, 0);
    extra[0] = 0;
    extra[1] = 0;
    if (burst && vport == rport) extra[vport] = start_gap / 10 - 1;
    else if (burst) begin
      extra[vport] = 7;
      extra[rport] = start_gap / 10;
    end
    wait_cycles(100);
    release_frames[0].delete();
    release_frames[1].delete();
    release_watch = 1'b1;
    @(posedge clk);
    c0 = cycle;
    if (!release_victim_sent) begin
      if (gy_env_peer_segment(release_victim, RELEASE_PAYLOAD, SEG_BAD_FCS) != RELEASE_PAYLOAD)
        fail("the victim could not send its frame");
      release_victim_sent = 1'b1;
    end else if (gy_env_peer_range(release_victim, release_victim_off, RELEASE_PAYLOAD,
                                   SEG_BAD_FCS) != RELEASE_PAYLOAD)
      fail("the victim could not send its frame again");
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < extra[p]; k++) begin
        int off = release_filler_hole[p] + release_filler_hole_len[p] + 256 * k + 16;
        if (gy_env_peer_range(release_filler[p], off, RELEASE_PAYLOAD, SEG_BAD_FCS) !=
            RELEASE_PAYLOAD)
          fail($sformatf("%s: filler %0d could not send a killed duplicate", what,
                         release_filler[p]));
      end
    fork
      begin
        if (vport != rport || extra[vport] == 0) while (cycle < c0 + start_gap) @(posedge clk);
        if (gy_env_peer_segment(release_racer, RELEASE_PAYLOAD, SEG_GOOD) != RELEASE_PAYLOAD)
          fail($sformatf("%s: the racer could not send its frame", what));
      end
      begin
        if (burst) begin
          while (cycle < c0 + release_latency + 14 - lead) @(posedge clk);
          release_cmd_burst(3);
        end
      end
    join
    wait_cycles(RX_SETTLE);
    release_watch = 1'b0;

    // cycles at the ports
    if (release_frames[vport].size() != 1 + extra[vport] + (vport == rport ? 1 : 0) ||
        (vport != rport && release_frames[rport].size() != 1 + extra[rport])) begin
      fail($sformatf("%s: %0d and %0d frames on the ports, %0d and %0d sent", what,
                     release_frames[0].size(), release_frames[1].size(), 1 + extra[0],
                     1 + extra[1]));
      return;
    end
    vf = release_frames[vport][0];
    rf = release_frames[rport][release_frames[rport].size() - 1];
    if (release_latency < 0) release_latency = int'(vf.start - c0);
    if (vf.term != vf.start + release_term_after(vf.lane) ||
        rf.term != rf.start + release_term_after(rf.lane))
      fail($sformatf("%s: frames end %0d and %0d cycles after their starts", what,
                     vf.term - vf.start, rf.term - rf.start));
    e = vf.term + 6;
    take = rf.start + release_take_after(rf.lane);
    seen = int'(take - e);

    // the outcome, from the drop counter and the immediate ACK
    release_drops(release_racer, drops_after);
    rx_expect_dup_ack(release_racer, acks, what);
    if (drops_after == drops_before) stored = 1'b1;
    else if (drops_after != drops_before + 1)
      fail($sformatf("%s: CNT_DROP of the racer went from %0d to %0d", what, drops_before,
                     drops_after));
    $write("MEASURE %s round%0d target=%0d burst=%0d victim_start=%0d lane=%0d E=%0d ",
           run_name, release_rounds.size(), target, burst, vf.start, vf.lane, e);
    $display("racer_start=%0d lane=%0d take=%0d take_minus_E=%0d stored=%0d cmd_writes=%0d..%0d",
             rf.start, rf.lane, take, seen, stored, burst ? release_cmd_first - e : 0,
             burst ? release_cmd_last - e : 0);
    if (seen < RELEASE_FIRST && stored)
      fail($sformatf("%s: the racer's take in E + %0d found a block, free from E + %0d only",
                     what, seen, RELEASE_FIRST));
    if (seen >= RELEASE_LATEST && !stored)
      fail($sformatf("%s: the racer's take in E + %0d found no block, free by E + %0d", what,
                     seen, RELEASE_LATEST));
    r.burst = burst;
    r.stored = stored;
    r.release_at = e;
    r.take_at = take;
    r.cmd_first = burst ? release_cmd_first - e : 0;
    r.cmd_last = burst ? release_cmd_last - e : 0;
    release_rounds.push_back(r);
    for (int p = 0; p < PORTS; p++) gy_env_peer(p, PEER_SET_RX_GAP, 5, 16, 500);
    if (burst) release_close_burst(rsts);

    // a dropped segment is stored on its retransmission and a stored one is
    // dropped as a duplicate, so the counters agree with the model again
    rx_again_dup(release_racer, race_off, RELEASE_PAYLOAD);
    rx_check_counters(release_racer, what);
    rx_check_counters(release_victim, what);
    rx_fill(release_racer, release_racer_hole, release_racer_hole_len, RELEASE_PAYLOAD);
    wait_cycles(RX_SETTLE);
  endtask

  // ---- Test -----------------------------------------------------------------------------

  // A killed frame of the highest session takes the last free block and its
  // merge asks for its release in cycle E. A segment of another session that
  // needs a block must find none with its take in E + 4 and must find the
  // freed one with its take in E + SESSIONS + 8, also when the other
  // sessions ask for checks in the same cycles through a burst of
  // SESSION_CMD resets and killed duplicates of the fillers. Takes in
  // between may go either way and are only reported. One port cannot put
  // the racer's take before E + 6, so the small build has no E + 4 round.
  task automatic t_release_burst();
    /*verilator no_inline_task*/
    int targets[$], leads[$], seen;
    bit bursts[$], stored;
    max_cycles = 4_000_000;
    reset_and_wait();
    release_victim = SESSIONS - 1;
    release_racer = SESSIONS - 2;
    release_filler[0] = SESSIONS - 3;
    release_filler[1] = PORTS == 1 ? SESSIONS - 3 : SESSIONS - 4;
    release_burst_n = PORTS == 1 ? SESSIONS - 3 : SESSIONS - 4;
    release_filler_blocks[0] = PORTS == 1 ? 15 : 32;
    release_filler_blocks[1] = PORTS == 1 ? 0 : 31;
    release_victim_sent = 1'b0;
    release_burst_opened = 1'b0;
    release_latency = -1;
    release_rounds.delete();

    rx_open(release_victim, 0, 32'h7000_00FF + 32'(release_victim) * 32'h0100_0000);
    rx_open(release_racer, PORTS - 1, 32'h7000_00FF + 32'(release_racer) * 32'h0100_0000);
    for (int p = 0; p < PORTS; p++)
      if (p == 0 || release_filler[p] != release_filler[0])
        rx_open(release_filler[p], p,
                32'h7000_00FF + 32'(release_filler[p]) * 32'h0100_0000);
    rx_manual(release_victim, 2);
    rx_manual(release_racer, 24);
    for (int p = 0; p < PORTS; p++)
      if (p == 0 || release_filler[p] != release_filler[0]) rx_manual(release_filler[p], 60);

    // every block but one held by the fillers, the victim behind a hole
    for (int p = 0; p < PORTS; p++)
      if (release_filler_blocks[p] > 0)
        rx_hold_blocks(release_filler[p], release_filler_blocks[p], release_filler_hole[p],
                       release_filler_hole_len[p]);
    rx_hole_to_block(release_victim, release_victim_hole, release_victim_hole_len);
    release_victim_off = rx_next_off(release_victim);

    // rounds: offset of the racer's take from E, burst, burst lead
    if (PORTS == 1) begin
      targets = '{6, RELEASE_LATEST, RELEASE_LATEST};
      bursts  = '{1'b0, 1'b0, 1'b1};
      leads   = '{0, 0, 2};
    end else begin
      targets = '{4, RELEASE_FIRST, RELEASE_LATEST, 4, RELEASE_FIRST, 6, 7, RELEASE_LATEST,
                  RELEASE_LATEST};
      bursts  = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1};
      leads   = '{0, 0, 0, 2, 2, 3, 3, 2, 0};
    end
    foreach (targets[k]) begin
      release_race(targets[k], bursts[k], leads[k], seen, stored);
      if (seen != targets[k])
        fail($sformatf("round %0d: the racer's take fell in E + %0d, E + %0d intended", k, seen,
                       targets[k]));
    end

    // the fillers and the victim deliver everything
    for (int p = 0; p < PORTS; p++)
      if (release_filler_blocks[p] > 0)
        rx_fill(release_filler[p], release_filler_hole[p], release_filler_hole_len[p],
                256 * release_filler_blocks[p], 5 * RX_SETTLE);
    rx_again(release_victim, release_victim_hole, release_victim_hole_len);
    rx_again(release_victim, release_victim_off, RELEASE_PAYLOAD);
    gy_env_peer(release_victim, PEER_SET_SEGMENTATION, 1, 1, 1460);
    gy_env_peer(release_racer, PEER_SET_SEGMENTATION, 1, 1, 1460);
    for (int p = 0; p < PORTS; p++) gy_env_peer(release_filler[p], PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(release_victim);
    rx_finish(release_racer);
    for (int p = 0; p < PORTS; p++)
      if (p == 0 || release_filler[p] != release_filler[0]) rx_finish(release_filler[p]);
    foreach (release_rounds[k]) begin
      release_round_t r = release_rounds[k];
      $write("MEASURE %s summary round%0d E=%0d take=E+%0d stored=%0d bound=E+%0d ", run_name,
             k, r.release_at, r.take_at - r.release_at, r.stored, RELEASE_LATEST);
      if (r.burst) $display("writes_from_E=%0d writes_to_E=%0d", r.cmd_first, r.cmd_last);
      else $display("no_burst");
    end
    finish_test({RX_ALLOW, ",same ports,reset"});
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------

  task automatic run_release_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "release_burst": t_release_burst();
      default:         found = 1'b0;
    endcase
  endtask
