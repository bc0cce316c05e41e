// =============================================================================
// tb_gy_rx_pair.sv : gy_tcprx and gy_frame together, room and reset
// =============================================================================

module tb_gy_rx_pair;

  import gy_pkg::*;

  localparam int unsigned PORTS = 1;
  localparam int unsigned SESSIONS = 8;
  localparam int unsigned SESSION = 3;
  localparam int unsigned MSG_BYTES = 12;

  // ---- Clock and reset -------------------------------------------------------

  logic clk;
  logic rst_n;

  // The clock starts after the reset edge, so every flop with a reset is
  // reset before the first clock edge samples it
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ---- Units -----------------------------------------------------------------

  gy_rxp_beat_t     [   PORTS-1:0] rxparse_tcprx_beat;
  gy_rx_hdr_t       [   PORTS-1:0] rxparse_tcprx_hdr;
  gy_rx_verdict_t   [   PORTS-1:0] rxparse_verdict;
  gy_sess_hot_t     [SESSIONS-1:0] session_hot;
  gy_sess_cfg_wr_t                 csr_session_cfg;
  gy_room_t         [   PORTS-1:0] frame_tcprx_room;
  logic                            session_tcprx_reset_valid;
  gy_sess_t                        session_tcprx_reset_session;
  gy_acc_beat_t     [   PORTS-1:0] tcprx_frame_beat;
  logic                            tcprx_frame_clear_valid;
  gy_sess_t                        tcprx_frame_clear_session;
  gy_rx_seg_t       [   PORTS-1:0] tcprx_session_seg;
  gy_sess_t         [   PORTS-1:0] txspec_tcprx_rcv_session;
  gy_rcv_rsp_t      [   PORTS-1:0] tcprx_txspec_rcv;
  logic             [SESSIONS-1:0] tcprx_txsched_ack_req;
  gy_tx_commit_t    [   PORTS-1:0] txspec_commit;
  gy_cnt_evt_t      [   PORTS-1:0] tcprx_csr_cnt;
  logic                            tcprx_init_done;
  gy_ts_t                          time_frame_rx_ts;
  logic                            dec_tvalid;
  logic             [        63:0] dec_tdata;
  logic             [         7:0] dec_tkeep;
  logic                            dec_tlast;
  gy_dec_user_t                    dec_tuser;
  gy_frame_commit_t                frame_session_commit;
  logic                            frame_session_rec_valid;
  gy_vrec_t                        frame_session_rec;
  logic                            session_frame_rec_ready;
  logic                            frame_ordtab_rec_valid;
  gy_vrec_t                        frame_ordtab_rec;
  logic                            ordtab_frame_rec_ready;
  logic                            frame_init_done;

  gy_tcprx #(
      .PORTS    (PORTS),
      .SESSIONS (SESSIONS),
      .OOO_BYTES(GY_SMALL_OOO_BYTES)
  ) u_tcprx (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rxparse_tcprx_beat         (rxparse_tcprx_beat),
      .rxparse_tcprx_hdr          (rxparse_tcprx_hdr),
      .rxparse_verdict            (rxparse_verdict),
      .session_hot                (session_hot),
      .csr_session_cfg            (csr_session_cfg),
      .frame_tcprx_room           (frame_tcprx_room),
      .session_tcprx_reset_valid  (session_tcprx_reset_valid),
      .session_tcprx_reset_session(session_tcprx_reset_session),
      .tcprx_frame_beat           (tcprx_frame_beat),
      .tcprx_frame_clear_valid    (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session  (tcprx_frame_clear_session),
      .tcprx_session_seg          (tcprx_session_seg),
      .txspec_tcprx_rcv_session   (txspec_tcprx_rcv_session),
      .tcprx_txspec_rcv           (tcprx_txspec_rcv),
      .tcprx_txsched_ack_req      (tcprx_txsched_ack_req),
      .txspec_commit              (txspec_commit),
      .time_us_tick               (1'b0),
      .tcprx_csr_cnt              (tcprx_csr_cnt),
      .tcprx_init_done            (tcprx_init_done)
  );

  gy_frame #(
      .SESSIONS(SESSIONS)
  ) u_frame (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcprx_frame_beat         (tcprx_frame_beat[0]),
      .rxparse_verdict          (rxparse_verdict[0]),
      .tcprx_frame_clear_valid  (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session(tcprx_frame_clear_session),
      .rxparse_frame_hdr_valid  (rxparse_tcprx_hdr[0].valid),
      .time_frame_rx_ts         (time_frame_rx_ts),
      .frame_tcprx_room         (frame_tcprx_room[0]),
      .dec_tvalid               (dec_tvalid),
      .dec_tdata                (dec_tdata),
      .dec_tkeep                (dec_tkeep),
      .dec_tlast                (dec_tlast),
      .dec_tuser                (dec_tuser),
      .frame_session_commit     (frame_session_commit),
      .frame_session_rec_valid  (frame_session_rec_valid),
      .frame_session_rec        (frame_session_rec),
      .session_frame_rec_ready  (session_frame_rec_ready),
      .frame_ordtab_rec_valid   (frame_ordtab_rec_valid),
      .frame_ordtab_rec         (frame_ordtab_rec),
      .ordtab_frame_rec_ready   (ordtab_frame_rec_ready),
      .frame_init_done          (frame_init_done)
  );

  // Outputs checked by the unit benches, not here
  logic unused_out;
  assign unused_out = ^{tcprx_session_seg, tcprx_txsched_ack_req, frame_session_commit, dec_tuser,
                        frame_session_rec};

  // ---- Monitors --------------------------------------------------------------

  int unsigned cycle;
  bit          live;
  int unsigned drained_beats;
  int unsigned drained_runs;
  int unsigned drained_kills;
  int unsigned live_after_drain;
  int unsigned last_drained_cycle;
  int unsigned last_verdict_cycle;
  int unsigned run_delay[$];
  gy_vrec_t    got_app  [$];
  int unsigned kills;
  int unsigned refused;
  int unsigned room_min;

  // Decoded bytes of SESSION in stream order, with the end marks and the
  // framing-error flag of each byte, and its session records
  byte unsigned got_byte [$];
  bit           got_end  [$];
  bit           got_err  [$];
  bit           got_drain[$];
  gy_vrec_e     got_ses  [$];
  int unsigned  three_end_drained;

  // Drained transfers of SESSION with bytes, empty segment ends at a header,
  // and the selection of the last transfer of a run by the drain engine
  int unsigned  drain_cycles[$];
  int unsigned  empty_cuts;
  bit           last_sel_seen;
  bit           first_sel_seen;
  int unsigned  writebacks;

  always @(posedge clk) begin
    if (live && u_tcprx.u_ooo.g_drain[0].u_drain.emit
        && u_tcprx.u_ooo.g_drain[0].u_drain.run_last) begin
      last_sel_seen <= 1'b1;
    end
    if (live && u_tcprx.u_ooo.g_drain[0].u_drain.emit
        && !u_tcprx.u_ooo.g_drain[0].u_drain.open_q) begin
      first_sel_seen <= 1'b1;
    end
    if (live && u_frame.writeback && (u_frame.state_waddr == 3'(SESSION))) begin
      writebacks <= writebacks + 1;
    end
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    // nothing is sampled before reset ends
    if (live) begin
      if (frame_ordtab_rec_valid && ordtab_frame_rec_ready) begin
        got_app.push_back(frame_ordtab_rec);
      end
      if (dec_tvalid && dec_tuser.kill && !dec_tuser.drained) begin
        kills++;
      end
      if (dec_tvalid && (dec_tuser.session == GY_SESS_W'(SESSION))) begin
        for (int l = 0; l < 8; l++) begin
          if (dec_tkeep[l]) begin
            got_byte.push_back(dec_tdata[8*l+:8]);
            got_end.push_back(dec_tuser.msg_end[l]);
            got_err.push_back(dec_tuser.frame_err);
            got_drain.push_back(dec_tuser.drained);
          end
        end
      end
      if (dec_tvalid && dec_tuser.drained && ($countones(dec_tuser.msg_end) == 3)) begin
        three_end_drained++;
      end
      if (frame_session_rec_valid && session_frame_rec_ready
          && (frame_session_rec.session == GY_SESS_W'(SESSION))) begin
        got_ses.push_back(frame_session_rec.kind);
      end
      if (rxparse_verdict[0].valid) begin
        last_verdict_cycle = cycle;
      end
      if (dec_tvalid && dec_tuser.drained && dec_tuser.seg_first) begin
        run_delay.push_back(cycle - last_verdict_cycle);
      end
      if (dec_tvalid && dec_tuser.drained && (dec_tuser.session == GY_SESS_W'(SESSION))
          && (dec_tkeep != '0)) begin
        drain_cycles.push_back(cycle);
      end
      if (dec_tvalid && dec_tuser.drained && dec_tlast && dec_tuser.commit && (dec_tkeep == '0)
          && !dec_tuser.frame_err) begin
        empty_cuts++;
      end
      if (dec_tvalid && dec_tuser.drained) begin
        drained_beats++;
        last_drained_cycle = cycle;
        if (dec_tlast && dec_tuser.commit) drained_runs++;
        if (dec_tlast && dec_tuser.kill) drained_kills++;
        if (dec_tuser.ts != '0) fail("drained transfer with a timestamp");
        // An empty committed last transfer closes a segment at a header, never
        // a segment of its own (section 4.9.2)
        if (dec_tlast && dec_tkeep == '0 && dec_tuser.commit && !dec_tuser.frame_err
            && dec_tuser.seg_first) begin
          fail("drained segment of a null transfer alone");
        end
      end
      if (dec_tvalid && !dec_tuser.drained && dec_tuser.seg_first
          && (cycle == last_drained_cycle + 1)) begin
        live_after_drain++;
      end
      if (tcprx_csr_cnt[0].valid) begin
        refused++;
      end
      if (int'(frame_tcprx_room[0].app) < int'(room_min)) begin
        room_min = int'(frame_tcprx_room[0].app);
      end
    end
  end

  // ---- Venue stream ----------------------------------------------------------
  // REJECT messages numbered from 0 in the client order ID, with heartbeats
  // between some of them.

  int unsigned rnd_state;
  byte unsigned stream[$];
  int unsigned msg_at[$];

  function automatic int unsigned rnd(input int unsigned n);
    rnd_state = rnd_state * 1103515245 + 12345;
    return (rnd_state >> 8) % n;
  endfunction

  task automatic make_stream(input int unsigned msgs);
    stream = {};
    msg_at = {};
    for (int unsigned i = 0; i < msgs; i++) begin
      if (rnd(4) == 0) begin
        stream.push_back(8'h00);
        stream.push_back(8'h01);
        stream.push_back(8'h48);
      end
      msg_at.push_back(stream.size());
      stream.push_back(8'h00);
      stream.push_back(8'(MSG_BYTES - 2));
      stream.push_back(8'h55);
      for (int b = 7; b >= 0; b--) begin
        stream.push_back((b < 4) ? 8'(i >> (8 * b)) : 8'h00);
      end
      stream.push_back(8'(i * 3));
    end
  endtask

  // 3-byte messages only: heartbeats, and a LOGOUT at each listed index
  task automatic make_short_stream(input int unsigned msgs, input int unsigned logouts[$]);
    stream = {};
    msg_at = {};
    for (int unsigned i = 0; i < msgs; i++) begin
      stream.push_back(8'h00);
      stream.push_back(8'h01);
      stream.push_back((i inside {logouts}) ? 8'h4F : 8'h48);
    end
  endtask

  task automatic clear_got();
    got_byte          = {};
    got_end           = {};
    got_err           = {};
    got_drain         = {};
    got_ses           = {};
    three_end_drained = 0;
  endtask

  // Messages that end below offset n of the stream
  function automatic int unsigned msgs_below(input int unsigned n);
    int unsigned count;
    count = 0;
    foreach (msg_at[i]) begin
      if (msg_at[i] + MSG_BYTES <= n) count++;
    end
    return count;
  endfunction

  // ---- Driver ----------------------------------------------------------------

  int    errors;
  string test_name;

  // Fewest cycles from one header to the next. The wire allows 9 (a runt
  // with a complete TCP header), and only tests in which drained segments
  // meet headers need it.
  int unsigned hdr_gap;
  int unsigned last_hdr_cycle;

  task automatic fail(input string what);
    $display("  error in %s at cycle %0d: %s", test_name, cycle, what);
    errors++;
  endtask

  task automatic idle();
    rxparse_tcprx_hdr[0].valid = 1'b0;
    rxparse_tcprx_beat[0]      = '0;
    rxparse_verdict[0]         = '0;
    session_tcprx_reset_valid  = 1'b0;
  endtask

  task automatic step(input int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      idle();
    end
  endtask

  // One segment of stream bytes [off, off+len) at sequence base+off. The
  // header pulse comes in the first cycle, the verdict in the cycle after the
  // last beat. reset_at >= 0 resets the session that many cycles after the
  // header pulse.
  task automatic send(input logic [31:0] base, input int unsigned off, input int unsigned len,
                      input int unsigned lane0, input bit syn = 0, input int reset_at = -1,
                      input bit good = 1, input int unsigned sess = SESSION);
    int unsigned beats;
    int          t;
    beats = (len == 0) ? 0 : (lane0 + len + 7) / 8;
    t     = 0;
    @(negedge clk);
    idle();
    while (cycle < last_hdr_cycle + hdr_gap) begin
      @(negedge clk);
      idle();
    end
    last_hdr_cycle = cycle;
    rxparse_tcprx_hdr[0]         = '0;
    rxparse_tcprx_hdr[0].valid   = 1'b1;
    rxparse_tcprx_hdr[0].hit     = 1'b1;
    rxparse_tcprx_hdr[0].session = GY_SESS_W'(sess);
    rxparse_tcprx_hdr[0].syn     = syn;
    rxparse_tcprx_hdr[0].ack     = 1'b1;
    rxparse_tcprx_hdr[0].seq     = syn ? base - 1 : base + 32'(off);
    rxparse_tcprx_hdr[0].window  = 16'd8000;
    rxparse_tcprx_hdr[0].pay_len = GY_LEN_W'(len);
    session_tcprx_reset_valid    = (reset_at == 0);
    session_tcprx_reset_session  = GY_SESS_W'(SESSION);
    for (int unsigned b = 0; b < beats; b++) begin
      @(negedge clk);
      t++;
      idle();
      session_tcprx_reset_valid       = (reset_at == t);
      rxparse_tcprx_beat[0].valid     = 1'b1;
      rxparse_tcprx_beat[0].pay_first = (b == 0);
      rxparse_tcprx_beat[0].pay_last  = (b == beats - 1);
      for (int unsigned l = 0; l < 8; l++) begin
        int k;
        k = int'(b * 8 + l) - int'(lane0);
        if (k >= 0 && k < int'(len)) begin
          rxparse_tcprx_beat[0].pay_keep[l]  = 1'b1;
          rxparse_tcprx_beat[0].data[8*l+:8] = stream[off+k];
        end
      end
    end
    @(negedge clk);
    t++;
    idle();
    session_tcprx_reset_valid  = (reset_at == t);
    rxparse_verdict[0].valid   = 1'b1;
    rxparse_verdict[0].good    = good;
    rxparse_verdict[0].hit     = 1'b1;
    rxparse_verdict[0].session = GY_SESS_W'(sess);
  endtask

  // A frame of session sess with one heartbeat, timed as a minimum frame on
  // the wire: header in its first cycle, the payload beat 3 cycles later,
  // the verdict 4 cycles after the header, and period cycles in all. A later
  // verdict moves the beat with it.
  task automatic send_short(input int unsigned sess, input logic [31:0] seq,
                            input int unsigned period = 10, input int unsigned verdict_at = 4);
    @(negedge clk);
    idle();
    last_hdr_cycle               = cycle;
    rxparse_tcprx_hdr[0]         = '0;
    rxparse_tcprx_hdr[0].valid   = 1'b1;
    rxparse_tcprx_hdr[0].hit     = 1'b1;
    rxparse_tcprx_hdr[0].session = GY_SESS_W'(sess);
    rxparse_tcprx_hdr[0].ack     = 1'b1;
    rxparse_tcprx_hdr[0].seq     = seq;
    rxparse_tcprx_hdr[0].window  = 16'd8000;
    rxparse_tcprx_hdr[0].pay_len = GY_LEN_W'(3);
    step(verdict_at - 1);
    rxparse_tcprx_beat[0].valid     = 1'b1;
    rxparse_tcprx_beat[0].pay_first = 1'b1;
    rxparse_tcprx_beat[0].pay_last  = 1'b1;
    rxparse_tcprx_beat[0].pay_keep  = 8'h07;
    rxparse_tcprx_beat[0].data      = 64'h48_01_00;
    step(1);
    rxparse_verdict[0].valid   = 1'b1;
    rxparse_verdict[0].good    = 1'b1;
    rxparse_verdict[0].hit     = 1'b1;
    rxparse_verdict[0].session = GY_SESS_W'(sess);
    step(period - verdict_at - 1);
  endtask

  // Wait for the drain engine to select the last transfer of a run. It
  // returns in the cycle after that selection (e + 1).
  task automatic wait_last_sel(input int unsigned limit);
    int unsigned waited;
    last_sel_seen = 1'b0;
    waited        = 0;
    while (!last_sel_seen && waited < limit) begin
      step(1);
      waited++;
    end
    if (!last_sel_seen) fail("no run end");
  endtask

  // Wait for the drain engine to select the first transfer of a drained
  // segment. It returns in the cycle after that selection.
  task automatic wait_first_sel(input int unsigned limit);
    int unsigned waited;
    first_sel_seen = 1'b0;
    waited         = 0;
    while (!first_sel_seen && waited < limit) begin
      step(1);
      waited++;
    end
    if (!first_sel_seen) fail("no drained segment started");
  endtask

  function automatic logic [31:0] rcv_nxt(input int unsigned sess = SESSION);
    return u_tcprx.rcv_nxt_q[sess];
  endfunction

  task automatic open(input logic [31:0] base, input int unsigned sess = SESSION);
    session_hot[sess].tcp_state = GY_TCP_SYN_SENT;
    send(base, 0, 0, 0, .syn(1), .sess(sess));
    step(1);
    step(8);
    session_hot[sess].tcp_state = GY_TCP_ESTABLISHED;
    if (rcv_nxt(sess) != base) fail("RCV.NXT after the SYN-ACK");
  endtask

  task automatic check_records(input int unsigned from, input int unsigned count,
                               input string what);
    if (got_app.size() != count) begin
      fail($sformatf("%s: %0d records, want %0d", what, got_app.size(), count));
      return;
    end
    foreach (got_app[i]) begin
      if (got_app[i].kind != GY_VREC_REJECT || got_app[i].clid != gy_clid_t'(64'(from) + 64'(i))
          || got_app[i].reason != 8'((from + i) * 3)) begin
        fail($sformatf("%s: record %0d is clid %0d, want %0d", what, i, got_app[i].clid, from + i));
        return;
      end
    end
  endtask

  // ---- Store helpers ---------------------------------------------------------

  function automatic int unsigned runs_held(input int unsigned sess = SESSION);
    int unsigned n;
    n = 0;
    for (int i = 0; i < GY_OOO_RUNS; i++) begin
      if (u_tcprx.ooo_runs[sess][i].valid) n++;
    end
    return n;
  endfunction

  function automatic int unsigned blocks_used();
    return $countones(u_tcprx.u_ooo.tag_valid_q);
  endfunction

  // Session reset, then a fresh connection at base
  task automatic fresh(input logic [31:0] base);
    @(negedge clk);
    idle();
    session_tcprx_reset_valid   = 1'b1;
    session_tcprx_reset_session = GY_SESS_W'(SESSION);
    step(40);
    got_app       = {};
    kills         = 0;
    refused       = 0;
    drained_beats = 0;
    drained_runs  = 0;
    drained_kills = 0;
    open(base);
  endtask

  // The stream is REJECTs of 12 bytes with heartbeats between some
  task automatic expect_all(input logic [31:0] base, input string what);
    if (rcv_nxt() != base + 32'(stream.size())) begin
      fail($sformatf("%s: RCV.NXT %0d bytes in, want %0d", what, rcv_nxt() - base, stream.size()));
    end
    check_records(0, msg_at.size(), what);
    if (kills != 0) fail($sformatf("%s: %0d frames killed", what, kills));
  endtask

  // ---- Watchdog --------------------------------------------------------------
  // The count restarts whenever test_name changes, so every test of a whole
  // run gets a budget of its own. +max_cycles=N raises the budget.

  localparam int unsigned MAX_CYCLES = 15000;

  int unsigned max_cycles;
  int unsigned test_start;
  string       watched_test;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = MAX_CYCLES;
    end
    test_start   = 0;
    watched_test = "";
  end

  always @(negedge clk) begin
    if (test_name != watched_test) begin
      watched_test = test_name;
      test_start   = cycle;
    end
    if (cycle - test_start >= max_cycles) begin
      $display("FAIL: %s (watchdog at cycle %0d, %0d cycles into the test)",
               (test_name != "") ? test_name : "start-up", cycle, cycle - test_start);
      $finish;
    end
  end

  // ---- Tests -----------------------------------------------------------------

  string only;
  int    total_failures;

  function automatic bit want(input string name);
    return (only == "") || (only == name);
  endfunction

  task automatic end_test();
    $display("INFO: %s: %0d cycles", test_name, cycle - test_start);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s", test_name);
      total_failures++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    live  = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle                       = 0;
    hdr_gap                     = 0;
    last_hdr_cycle              = 0;
    total_failures              = 0;
    room_min                    = GY_FRAME_APP_RECS;
    rnd_state                   = 32'h0BAD_5EED;
    rxparse_tcprx_hdr           = '0;
    rxparse_tcprx_beat          = '0;
    rxparse_verdict             = '0;
    session_hot                 = '0;
    // the SYN is outstanding, and every segment acknowledges it with SEG.ACK 0
    for (int s = 0; s < SESSIONS; s++) session_hot[s].snd_una = 32'hFFFF_FFFF;
    csr_session_cfg             = '0;
    session_tcprx_reset_valid   = 1'b0;
    session_tcprx_reset_session = '0;
    txspec_tcprx_rcv_session    = '0;
    txspec_commit               = '0;
    time_frame_rx_ts            = '0;
    session_frame_rec_ready     = 1'b1;
    ordtab_frame_rec_ready      = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    live  = 1;
    while (!frame_init_done || !tcprx_init_done) step();
    step(2);

    if (want("rx_pair_lag")) begin
      logic [31:0] base;
      int unsigned held;
      localparam int unsigned pre = GY_FRAME_APP_RECS - 13;
      test_name = "rx_pair_lag";
      errors    = 0;
      // With the reader stopped, all but 13 records are held. A (48 bytes) makes
      // four more, two of them in its last two beats, which are not yet in
      // the room when B's header follows two cycles after A's verdict. B (120
      // bytes) may make ten, one more than the nine entries left, so it must
      // be refused. A gap lets its retransmission through once read.
      make_stream(0);
      for (int unsigned i = 0; i < GY_FRAME_APP_RECS + 72; i++) begin
        msg_at.push_back(stream.size());
        stream.push_back(8'h00);
        stream.push_back(8'(MSG_BYTES - 2));
        stream.push_back(8'h55);
        for (int b = 7; b >= 0; b--) begin
          stream.push_back((b < 4) ? 8'(i >> (8 * b)) : 8'h00);
        end
        stream.push_back(8'(i * 3));
      end
      base = 32'h0100_0000;
      open(base);
      ordtab_frame_rec_ready = 1'b0;
      for (int unsigned done = 0; done < pre; done += 100) begin
        send(base, done * MSG_BYTES, ((pre - done > 100) ? 100 : pre - done) * MSG_BYTES, 0);
        step(12);
      end
      send(base, pre * MSG_BYTES, 4 * MSG_BYTES, 0);
      step(1);
      send(base, (pre + 4) * MSG_BYTES, 10 * MSG_BYTES, 0);
      step(12);
      held = GY_FRAME_APP_RECS - int'(frame_tcprx_room[0].app);
      if (held != pre + 4) fail($sformatf("%0d records held, want %0d", held, pre + 4));
      if (rcv_nxt() != base + (pre + 4) * MSG_BYTES) fail("B was not refused");
      ordtab_frame_rec_ready = 1'b1;
      step(GY_FRAME_APP_RECS + 40);
      send(base, (pre + 4) * MSG_BYTES, 10 * MSG_BYTES, 0);
      step(40);
      if (rcv_nxt() != base + (pre + 14) * MSG_BYTES) fail("B's retransmission not delivered");
      check_records(0, pre + 14, "end");
      if (kills != 0) fail($sformatf("%0d frames killed", kills));
      end_test();
    end

    if (want("rx_pair_room")) begin
      logic        [31:0] base;
      int unsigned        snd_nxt;
      int unsigned        rounds;
      bit                 done;
      test_name = "rx_pair_room";
      errors    = 0;
      // Segments follow each other with the next header two cycles after the
      // verdict while the record reader stalls for long stretches. The
      // venue goes back to RCV.NXT after every burst. Each record must come
      // out once and in order, and no frame may be killed for room.
      make_stream(1200);
      base = 32'hFFFF_F000;
      open(base);
      hdr_gap = 9;
      snd_nxt = 0;
      rounds  = 0;
      done    = 0;
      fork
        begin
          while (!done) begin
            ordtab_frame_rec_ready = (rnd(3) != 0) ? 1'b0 : 1'b1;
            repeat (20 + rnd(200)) @(negedge clk);
          end
          ordtab_frame_rec_ready = 1'b1;
        end
        begin
          while (int'(rcv_nxt() - base) < stream.size() && rounds < 400) begin
            int unsigned burst;
            burst = 1 + rnd(6);
            for (int unsigned n = 0; n < burst && snd_nxt < stream.size(); n++) begin
              int unsigned len;
              len = 1 + rnd(400);
              if (snd_nxt + len > stream.size()) len = stream.size() - snd_nxt;
              send(base, snd_nxt, len, rnd(8));
              snd_nxt += len;
              // the next header two cycles after the verdict, the closest
              // the same session may follow
              step(1);
            end
            step(1 + rnd(4));
            step(4);
            snd_nxt = rcv_nxt() - base;
            rounds++;
          end
          done = 1;
        end
      join
      step(600);
      if (int'(rcv_nxt() - base) != stream.size()) begin
        fail($sformatf("stream not delivered: %0d of %0d bytes", rcv_nxt() - base, stream.size()));
      end
      check_records(0, msg_at.size(), "end");
      if (kills != 0) fail($sformatf("%0d frames killed", kills));
      if (refused == 0 || room_min > 16) fail("the application FIFO never came near full");
      hdr_gap = 0;
      $display("  %0d rounds, %0d segments dropped or refused, least room %0d", rounds, refused,
               room_min);
      end_test();
    end

    if (want("rx_pair_reset")) begin
      logic [31:0] base;
      int unsigned off;
      test_name = "rx_pair_reset";
      errors    = 0;
      // A reset in the middle of a frame drops it in both units; a reset in
      // the verdict cycle comes after it, so its records are released.
      make_stream(40);
      base = 32'h7000_0000;
      open(base);
      send(base, 0, 120, 6);
      step(30);
      check_records(0, msgs_below(120), "first segment");
      send(base, 120, 120, 2, .reset_at(6));
      step(30);
      check_records(0, msgs_below(120), "reset during the frame");
      if (rcv_nxt() != 0) fail("RCV.NXT after the reset");
      if (kills != 1) fail("the frame was not killed on the stream");
      // a new connection starts from the idle deframer state
      got_app = {};
      off     = msg_at[20];
      base    = 32'h9000_0000 - 32'(off);
      open(base + 32'(off));
      send(base, off, msg_at[25] - off, 6);
      step(30);
      check_records(20, 5, "new connection");
      got_app = {};
      off     = msg_at[25];
      send(base, off, msg_at[30] - off, 0, .reset_at(int'((msg_at[30] - off + 7) / 8) + 1));
      step(30);
      check_records(25, 5, "reset in the verdict cycle");
      if (rcv_nxt() != 0) fail("RCV.NXT after the late reset");
      if (kills != 1) fail("a frame was killed by the late reset");
      end_test();
    end


    // ---- Out-of-order store ----------------------------------------------------

    if (want("rx_pair_ooo_drain")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_drain";
      errors    = 0;
      // B and C arrive ahead of A and are held as one run. A fills the gap
      // and the run drains behind it.
      make_stream(60);
      base = 32'h2000_0010;
      fresh(base);
      txspec_tcprx_rcv_session[0] = GY_SESS_W'(SESSION);
      send(base, 200, 200, 3);
      step(12);
      send(base, 400, stream.size() - 400, 5);
      step(12);
      if (runs_held() != 1) fail($sformatf("%0d runs held, want 1", runs_held()));
      if (rcv_nxt() != base) fail("RCV.NXT moved before the gap was filled");
      // Held bytes take no room from the window
      if (tcprx_txspec_rcv[0].window != 16'hFFFF) begin
        fail($sformatf("window %0d before RCV.NXT moved", tcprx_txspec_rcv[0].window));
      end
      if (got_app.size() != 0) fail("held bytes were delivered");
      send(base, 0, 200, 0);
      step(300);
      expect_all(base, "after the drain");
      if (drained_runs == 0) fail("no drained run");
      if (runs_held() != 0) fail("runs left after the drain");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held after the drain", blocks_used()));
      if (tcprx_txspec_rcv[0].window != 16'hFFFF) fail("window after the drain");
      if (refused != 0) fail($sformatf("%0d segments dropped", refused));
      end_test();
    end

    if (want("rx_pair_ooo_discard_merge")) begin
      logic [31:0] base;
      logic [31:0] other;
      test_name = "rx_pair_ooo_discard_merge";
      errors    = 0;
      // Live bytes pass the first run of session 3, so that run waits for a
      // discard. A stored segment of session 5 follows at once, and the first
      // quiet cycle after its verdict is the cycle in which its merge lands.
      // The discard's end and the check after the merge both read the runs.
      make_stream(60);
      base  = 32'h2400_0000;
      other = 32'h5500_0000;
      fresh(base);
      open(other, 5);
      send(base, 100, 40, 0);
      step(12);
      if (runs_held() != 1) fail("no run held before the live segment");
      send(base, 0, 160, 0);
      send(other, 200, 4, 0, .sess(5));
      step(40);
      if (rcv_nxt() != base + 32'd160) fail("RCV.NXT of session 3 after the live segment");
      if (runs_held() != 0) fail("the passed run of session 3 was not discarded");
      if (runs_held(5) != 1) fail("session 5 holds no run");
      if (rcv_nxt(5) != other) fail("RCV.NXT of session 5 moved");
      end_test();
    end

    if (want("rx_pair_ooo_fifth")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_fifth";
      errors    = 0;
      // Four separate runs are held. A fifth is dropped and counted, and the
      // venue's retransmission of everything from RCV.NXT completes the stream.
      make_stream(60);
      base = 32'h3000_0000;
      fresh(base);
      for (int unsigned k = 1; k <= 5; k++) begin
        send(base, 100 * k, 50, k % 8);
        step(12);
      end
      if (runs_held() != 4) fail($sformatf("%0d runs held, want 4", runs_held()));
      if (refused != 1) fail($sformatf("%0d segments dropped, want 1", refused));
      for (int unsigned off = 0; off < stream.size(); off += 90) begin
        send(base, off, (off + 90 > stream.size()) ? stream.size() - off : 90, off % 8);
        step(30);
      end
      step(200);
      expect_all(base, "end");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_full")) begin
      logic [31:0] base;
      int unsigned dropped_before;
      test_name = "rx_pair_ooo_full";
      errors    = 0;
      // Runs of 1,400 bytes take six or seven of the sixteen blocks each, so
      // the third finds the store full and is dropped.
      make_stream(600);
      base = 32'h4000_0080;
      fresh(base);
      send(base, 300, 1400, 0);
      step(20);
      send(base, 2000, 1400, 0);
      step(20);
      dropped_before = refused;
      send(base, 3700, 1400, 0);
      step(20);
      if (runs_held() != 2) fail($sformatf("%0d runs held, want 2", runs_held()));
      if (refused != dropped_before + 1) fail("the segment that found no block was not counted");
      if (blocks_used() > 16) fail("more blocks than the store holds");
      for (int unsigned off = 0; off < stream.size(); off += 1000) begin
        send(base, off, (off + 1000 > stream.size()) ? stream.size() - off : 1000, 4);
        step(200);
      end
      step(400);
      expect_all(base, "end");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_overlap")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_overlap";
      errors    = 0;
      // [200, 400) is held. [300, 500) extends it, [250, 350) lies inside it
      // and is dropped, [100, 250) extends it downward. A live segment
      // [0, 120) overlaps the run, and the drain skips what it delivered.
      make_stream(60);
      base = 32'h5000_0003;
      fresh(base);
      send(base, 200, 200, 1);
      step(12);
      send(base, 300, 200, 6);
      step(12);
      send(base, 250, 100, 2);
      step(12);
      if (refused != 1) fail($sformatf("%0d segments dropped, want the contained one", refused));
      send(base, 100, 150, 7);
      step(12);
      if (runs_held() != 1) fail($sformatf("%0d runs held, want 1", runs_held()));
      if (u_tcprx.ooo_runs[SESSION][0].seq != base + 100
          || u_tcprx.ooo_runs[SESSION][0].fin != base + 500) fail("run is not [100, 500)");
      send(base, 0, 120, 0);
      step(200);
      send(base, 480, stream.size() - 480, 0);
      step(200);
      expect_all(base, "end");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_bridge")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_bridge";
      errors    = 0;
      // With four runs held, a segment over three of them merges them into
      // one, so two more runs can be stored.
      make_stream(70);
      base = 32'h6000_0000;
      fresh(base);
      for (int unsigned k = 1; k <= 4; k++) begin
        send(base, 100 * k, 50, 0);
        step(12);
      end
      send(base, 140, 170, 3);
      step(12);
      if (runs_held() != 2) fail($sformatf("%0d runs after the bridge, want 2", runs_held()));
      send(base, 500, 50, 0);
      step(12);
      send(base, 600, 50, 0);
      step(12);
      if (runs_held() != 4) fail($sformatf("%0d runs held, want 4", runs_held()));
      if (refused != 0) fail($sformatf("%0d segments dropped", refused));
      for (int unsigned off = 0; off < stream.size(); off += 200) begin
        send(base, off, (off + 200 > stream.size()) ? stream.size() - off : 200, 0);
        step(60);
      end
      step(200);
      expect_all(base, "end");
      end_test();
    end

    if (want("rx_pair_ooo_wrap")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_wrap";
      errors    = 0;
      // The held run and its blocks straddle sequence 0
      make_stream(60);
      base = 32'hFFFF_FE7B;
      fresh(base);
      send(base, 150, 300, 5);
      step(12);
      send(base, 450, stream.size() - 450, 2);
      step(12);
      if (runs_held() != 1) fail($sformatf("%0d runs held, want 1", runs_held()));
      send(base, 0, 160, 0);
      step(300);
      expect_all(base, "end");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_kill")) begin
      logic [31:0] base;
      test_name = "rx_pair_ooo_kill";
      errors    = 0;
      // A killed frame taken into the store leaves no run and no block
      make_stream(60);
      base = 32'h7000_0005;
      fresh(base);
      send(base, 200, 300, 1, .good(0));
      step(40);
      if (runs_held() != 0) fail("a killed frame left a run");
      if (blocks_used() != 0) fail($sformatf("a killed frame left %0d blocks", blocks_used()));
      if (refused != 0) fail("a killed frame was counted");
      send(base, 200, stream.size() - 200, 1);
      step(12);
      send(base, 0, 200, 0);
      step(300);
      expect_all(base, "end");
      end_test();
    end

    if (want("rx_pair_ooo_reset")) begin
      logic [31:0] base;
      int unsigned waited;
      test_name = "rx_pair_ooo_reset";
      errors    = 0;
      // A session reset discards the runs at once and frees the blocks.
      // A reset during a drained run kills the run.
      make_stream(200);
      base = 32'h8000_0000;
      fresh(base);
      send(base, 200, 400, 0);
      step(12);
      send(base, 700, 400, 0);
      step(12);
      if (runs_held() != 2 || blocks_used() == 0) fail("runs not held");
      @(negedge clk);
      idle();
      session_tcprx_reset_valid   = 1'b1;
      session_tcprx_reset_session = GY_SESS_W'(SESSION);
      step(1);
      if (runs_held() != 0) fail("runs left after the reset");
      waited = 0;
      while (blocks_used() != 0 && waited < 100) begin
        step(1);
        waited++;
      end
      if (waited > 8 + 8) fail($sformatf("blocks freed %0d cycles after the reset", waited));
      fresh(base);
      send(base, 200, 1200, 0);
      step(12);
      send(base, 0, 200, 0);
      waited = 0;
      while (drained_beats < 20 && waited < 200) begin
        step(1);
        waited++;
      end
      @(negedge clk);
      idle();
      session_tcprx_reset_valid   = 1'b1;
      session_tcprx_reset_session = GY_SESS_W'(SESSION);
      step(60);
      if (drained_kills != 1) fail($sformatf("%0d drained runs killed, want 1", drained_kills));
      if (runs_held() != 0 || blocks_used() != 0) fail("store not freed after the reset");
      if (rcv_nxt() != 0) fail("RCV.NXT after the reset");
      end_test();
    end

    if (want("rx_pair_ooo_writeback")) begin
      logic [31:0] base;
      logic [31:0] other_base;
      int unsigned waited;
      test_name = "rx_pair_ooo_writeback";
      errors    = 0;
      // Shortest segments of one session back to back at the minimum gap,
      // the second filling the gap, so the drain starts in its first legal
      // cycle behind them. A frame of another session then stops the run
      // right after its first transfer, and a frame of the draining session
      // arrives while it drains. The frame checker asserts that no first
      // beat reads a deframer state whose write-back is pending.
      make_stream(120);
      base       = 32'h9000_0001;
      other_base = 32'h0000_1000;
      fresh(base);
      open(other_base, 5);
      send(base, 2, stream.size() - 2, 0);
      step(12);
      run_delay = {};
      send(base, 0, 1, 0);
      step(1);
      send(base, 1, 1, 3);
      waited = 0;
      while (drained_beats == 0 && waited < 40) begin
        step(1);
        waited++;
      end
      send(other_base, 0, 0, 0, .sess(5));
      step(3);
      waited = 0;
      while (drained_runs < 2 && waited < 100) begin
        step(1);
        waited++;
      end
      send(base, 300, 40, 0);
      step(600);
      expect_all(base, "end");
      if (drained_runs < 2) fail($sformatf("%0d drained runs, want the run split", drained_runs));
      // A verdict in t + 3 that makes the session ready puts the first
      // drained transfer on the stream in t + 15 (section 4.9.2)
      if (run_delay.size() == 0 || run_delay[0] != 12) begin
        fail($sformatf("first drained transfer %0d cycles after the verdict, want 12",
                       (run_delay.size() != 0) ? run_delay[0] : 0));
      end
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_merge_end")) begin
      logic [31:0]                base;
      logic [31:0]                other_base;
      gy_tcprx_pkg::gy_ooo_runs_t other_runs;
      int unsigned                waited;
      test_name = "rx_pair_ooo_merge_end";
      errors    = 0;
      // The port's pipelines keep a merge and a drain end apart, so a merge
      // that widens the held run of session 5 inside its block is forced
      // into the cycle of session 3's drain end. Both writes must land.
      make_stream(60);
      base       = 32'hA000_0004;
      other_base = 32'h0000_2000;
      fresh(base);
      open(other_base, 5);
      send(other_base, 260, 40, 0, .sess(5));
      step(12);
      if (runs_held(5) != 1) fail($sformatf("%0d runs of session 5 held, want 1", runs_held(5)));
      send(base, 200, stream.size() - 200, 3);
      step(12);
      send(base, 0, 200, 0);
      waited = 0;
      while (!u_tcprx.u_ooo.drain_end_next[0] && waited < 300) begin
        step(1);
        waited++;
      end
      if (waited >= 300) fail("no drain end");
      other_runs          = '0;
      other_runs[0].valid = 1'b1;
      other_runs[0].seq   = other_base + 32'd260;
      other_runs[0].fin   = other_base + 32'd320;
      step(1);
      if (!u_tcprx.u_ooo.drain_end[0].valid) fail("drain end not in the expected cycle");
      force u_tcprx.u_ooo.merge_we      = 1'b1;
      force u_tcprx.u_ooo.merge_session = GY_SESS_W'(5);
      force u_tcprx.u_ooo.merge_runs    = other_runs;
      @(negedge clk);
      release u_tcprx.u_ooo.merge_we;
      release u_tcprx.u_ooo.merge_session;
      release u_tcprx.u_ooo.merge_runs;
      if (runs_held() != 0) fail($sformatf("%0d runs of session 3 kept over the drain end", runs_held()));
      if (u_tcprx.u_ooo.runs_q[5] != other_runs) fail("merge of session 5 not written");
      step(300);
      expect_all(base, "end");
      if (u_tcprx.u_ooo.runs_q[5] != other_runs) fail("run of session 5 changed");

      // session 5 reset frees its block
      @(negedge clk);
      idle();
      session_tcprx_reset_valid   = 1'b1;
      session_tcprx_reset_session = GY_SESS_W'(5);
      step(40);
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_full_short")) begin
      logic [31:0] base;
      int unsigned dropped_before;
      test_name = "rx_pair_ooo_full_short";
      errors    = 0;
      // Four runs take all sixteen blocks. A segment of one beat that
      // extends the last run into a new window finds no block and must be
      // dropped, although its only word is written with its first beat.
      make_stream(600);
      base = 32'h4100_0000;
      fresh(base);
      send(base, 256, 1280, 0);
      step(20);
      send(base, 1792, 1280, 0);
      step(20);
      send(base, 3328, 1280, 0);
      step(20);
      send(base, 4864, 256, 0);
      step(20);
      if (blocks_used() != 16) fail($sformatf("%0d blocks used, want 16", blocks_used()));
      if (runs_held() != 4) fail($sformatf("%0d runs held, want 4", runs_held()));
      dropped_before = refused;
      send(base, 5120, 5, 0);
      step(20);
      if (refused != dropped_before + 1) fail("the one-beat segment that found no block was kept");
      if (u_tcprx.ooo_runs[SESSION][3].fin != base + 32'd5120) fail("last run moved");
      for (int unsigned off = 0; off < stream.size(); off += 1000) begin
        send(base, off, (off + 1000 > stream.size()) ? stream.size() - off : 1000, 4);
        step(200);
      end
      step(400);
      expect_all(base, "end");
      if (blocks_used() != 0) fail($sformatf("%0d blocks held at the end", blocks_used()));
      end_test();
    end

    if (want("rx_pair_ooo_join")) begin
      logic        [31:0] base;
      byte unsigned       live_byte[$];
      bit                 live_end [$];
      bit                 live_err [$];
      gy_vrec_e           live_ses [$];
      int unsigned        hole;
      int unsigned        seam;
      int unsigned        logouts  [$];
      int unsigned        ends;
      test_name = "rx_pair_ooo_join";
      errors    = 0;
      // Two segments of 3-byte messages are stored above a hole and held as
      // one run, the seam splitting a length prefix. Filling the hole drains
      // the run, which must decode exactly as the same cut delivered live:
      // with four LOGOUTs on the connection, and with a fifth, the fifth
      // being a framing error at its last byte in both cases.
      hole = 3 * 10 + 2;
      seam = 3 * 70 + 1;
      for (int unsigned variant = 0; variant < 2; variant++) begin
        if (variant == 0) logouts = '{5, 40, 90, 120};
        else logouts = '{20, 40, 60, 80, 100};
        make_short_stream(140, logouts);

        base = 32'h0B00_0003 + 32'(variant);
        fresh(base);
        clear_got();
        send(base, 0, hole, 0);
        step(12);
        send(base, hole, seam - hole, 5);
        step(12);
        send(base, seam, stream.size() - seam, 2);
        step(60);
        if (drained_runs != 0) fail("live delivery went through the store");
        live_byte = got_byte;
        live_end  = got_end;
        live_err  = got_err;
        live_ses  = got_ses;

        base = 32'hC0FF_EE05 + 32'(variant);
        fresh(base);
        clear_got();
        send(base, hole, seam - hole, 5);
        step(12);
        send(base, seam, stream.size() - seam, 2);
        step(12);
        if (runs_held() != 1) fail($sformatf("%0d runs held, want the two segments joined", runs_held()));
        send(base, 0, hole, 0);
        step(400);
        if (drained_runs != 1) fail($sformatf("%0d drained runs, want 1", drained_runs));
        if (three_end_drained == 0) fail("no drained transfer with three message ends");
        if (rcv_nxt() != base + 32'(stream.size())) fail("RCV.NXT short of the stream end");

        // The error flag covers whole transfers, whose lanes differ
        if (got_byte != live_byte || got_end != live_end || got_err[$] != live_err[$]) begin
          fail($sformatf("variant %0d: drained bytes decode differently (%0d bytes, live %0d)",
                         variant, got_byte.size(), live_byte.size()));
        end
        if (got_ses != live_ses) begin
          fail($sformatf("variant %0d: %0d session records drained, %0d live", variant,
                         got_ses.size(), live_ses.size()));
        end

        // Expected from the stream: every message ends at its third byte,
        // and the fifth LOGOUT is an error at its last byte
        ends = 0;
        foreach (got_end[i]) ends += got_end[i];
        if (variant == 0) begin
          if (got_byte.size() != stream.size() || ends != 140 || got_ses.size() != 4
              || got_err[$]) begin
            fail($sformatf("four LOGOUTs: %0d bytes, %0d ends, %0d records", got_byte.size(),
                           ends, got_ses.size()));
          end
        end else begin
          if (got_byte.size() != 3 * 100 + 2 || ends != 100 || got_ses.size() != 4
              || !got_err[$]) begin
            fail($sformatf("fifth LOGOUT: %0d bytes, %0d ends, %0d records, error %0b",
                           got_byte.size(), ends, got_ses.size(), got_err[$]));
          end
        end
      end
      end_test();
    end

    if (want("rx_pair_ooo_drain_last")) begin
      logic [31:0] base;
      int unsigned waited;
      test_name = "rx_pair_ooo_drain_last";
      errors    = 0;
      // A header in the last cycle of a drain, the cycle before the run's
      // last transfer is on the stream, reads RCV.NXT from before the run,
      // so the segment of the draining session is stored and drained by a
      // later run. A header one cycle later reads RCV.NXT at the end of the
      // run and is delivered live from the deframer state the run left.
      make_stream(60);
      for (int unsigned variant = 0; variant < 2; variant++) begin
        base = 32'hD000_0002 + 32'(variant * 5);
        fresh(base);
        clear_got();
        send(base, 200, 400, 3);
        step(12);
        send(base, 0, 200, 0);
        waited = 0;
        while (!u_tcprx.u_ooo.drain_end_next[0] && waited < 400) begin
          step(1);
          waited++;
        end
        if (waited >= 400) fail("no drain end");
        if (variant == 1) step(1);
        send(base, 600, stream.size() - 600, 1);
        if (u_tcprx.g_lane[0].u_lane.hdr_q.seq_dist != ((variant == 0) ? 32'd400 : 32'd0)) begin
          fail($sformatf("header in drain cycle %0d read RCV.NXT %0d bytes in", variant,
                         32'(base + 600) - u_tcprx.g_lane[0].u_lane.hdr_q.seq_dist - base));
        end
        if (u_tcprx.g_lane[0].u_lane.hdr_q.drain_busy != (variant == 0)) begin
          fail($sformatf("drain under way seen as %0b by the header", variant == 1));
        end
        step(400);
        expect_all(base, $sformatf("header %0d cycles before the run's last transfer",
                                   1 - variant));
        if (drained_runs != 2 - variant) begin
          fail($sformatf("%0d drained runs, want %0d", drained_runs, 2 - variant));
        end
        if (got_drain.size() != stream.size() || got_drain[600] != (variant == 0)) begin
          fail("byte 600 not delivered as expected");
        end
      end
      end_test();
    end


    if (want("rx_pair_drain_between")) begin
      logic [31:0] base;
      logic [31:0] other_base;
      int unsigned ready_cycle;
      int unsigned first_wait;
      int unsigned window_start;
      int unsigned in_window;
      test_name = "rx_pair_drain_between";
      errors    = 0;
      // A run drains between minimum frames of another session that follow
      // each other every 10 cycles. The first transfer must be on the stream
      // within 25 cycles of the session becoming ready, and the run must take
      // 5 transfers in every 10 cycles (section 4.9.2, drain progress).
      make_stream(120);
      base       = 32'hA100_0000;
      other_base = 32'h0000_2000;
      fresh(base);
      open(other_base, 5);
      send(base, 200, 600, 0);
      step(12);
      send(base, 800, stream.size() - 800, 0);
      step(12);
      drain_cycles = {};
      drained_runs = 0;
      send(base, 0, 200, 0);
      ready_cycle = cycle + 1;
      for (int unsigned n = 0; n < 60; n++) begin
        send_short(5, other_base + 32'(3 * n));
      end
      step(300);
      expect_all(base, "drain between minimum frames");
      if (rcv_nxt(5) != other_base + 32'(3 * 60)) fail("frames of the other session lost");
      if (drain_cycles.size() == 0) begin
        fail("nothing drained");
      end else begin
        first_wait = drain_cycles[0] - ready_cycle;
        $display("  first wait %0d cycles, %0d drained segments", first_wait, drained_runs);
        if (first_wait > 25) fail($sformatf("first wait of %0d cycles, bound 25", first_wait));
        // every 10 cycles between the first transfer and the run's end
        window_start = drain_cycles[0] + 10;
        for (int unsigned w = 0; w < 20; w++) begin
          in_window = 0;
          foreach (drain_cycles[i]) begin
            if (drain_cycles[i] >= window_start + 10 * w
                && drain_cycles[i] < window_start + 10 * (w + 1)) begin
              in_window++;
            end
          end
          if (in_window < 5) begin
            fail($sformatf("%0d drained transfers in cycles %0d to %0d, want 5", in_window,
                           window_start + 10 * w, window_start + 10 * w + 9));
          end
        end
      end
      if (drained_runs < 10) fail($sformatf("%0d drained segments, want one per frame", drained_runs));
      end_test();
    end

    if (want("rx_pair_drain_empty_cut")) begin
      logic [31:0] base;
      logic [31:0] other_base;
      test_name = "rx_pair_drain_empty_cut";
      errors    = 0;
      // A run drains between minimum frames of another session. Its store
      // reads are refused, as when they lose to the other port's drain,
      // until the read-ahead buffer is dry, and then one read is let through
      // in the last free cycle before a frame. The 4 transfers of that word
      // take 4 of the 5 free cycles after the frame, so the segment is open
      // with no transfer when the next header comes, and the lane ends it
      // with an empty transfer, which commits without frame_err.
      make_stream(60);
      base       = 32'hA200_0000;
      other_base = 32'h0000_3000;
      fresh(base);
      open(other_base, 5);
      clear_got();
      send(base, 96, stream.size() - 96, 0);
      step(12);
      empty_cuts    = 0;
      drained_beats = 0;
      send(base, 0, 96, 0);
      fork
        begin
          for (int unsigned n = 0; n < 40; n++) begin
            send_short(5, other_base + 32'(3 * n));
          end
        end
        begin
          // This thread waits on the clock alone, because step() would clear
          // the frame that the other thread drives. Inputs are sampled at
          // the rising edge and forced at the falling one.
          while (drained_beats < 12) @(posedge clk);
          @(negedge clk);
          force u_tcprx.u_ooo.rd_req = '0;
          while ((u_tcprx.u_ooo.g_drain[0].u_drain.buf_count_q != '0)
                 || u_tcprx.u_ooo.g_drain[0].u_drain.open_q) begin
            @(posedge clk);
          end
          @(posedge clk);
          while (!rxparse_verdict[0].valid) @(posedge clk);
          repeat (4) @(posedge clk);
          @(negedge clk);
          release u_tcprx.u_ooo.rd_req;
          @(negedge clk);
          force u_tcprx.u_ooo.rd_req = '0;
          repeat (2) begin
            @(posedge clk);
            while (!rxparse_tcprx_hdr[0].valid) @(posedge clk);
          end
          @(negedge clk);
          release u_tcprx.u_ooo.rd_req;
        end
      join
      step(300);
      expect_all(base, "empty cut");
      foreach (got_err[i]) begin
        if (got_err[i]) begin
          fail("frame_err on a drained byte");
          break;
        end
      end
      if (empty_cuts != 1) fail($sformatf("%0d segments ended with an empty transfer, want 1",
                                          empty_cuts));
      end_test();
    end

    if (want("rx_pair_drain_runt_flood")) begin
      logic [31:0] base;
      logic [31:0] other_base;
      test_name = "rx_pair_drain_runt_flood";
      errors    = 0;
      // Runts with a complete TCP header 9 cycles apart, their verdict 4
      // cycles after the header, leave 4 free cycles and 2 quiet ones. A run
      // must still end while they arrive (section 4.9.2).
      make_stream(40);
      base       = 32'hA500_0006;
      other_base = 32'h0000_4000;
      fresh(base);
      open(other_base, 5);
      send(base, 100, stream.size() - 100, 0);
      step(12);
      send(base, 0, 100, 0);
      for (int unsigned n = 0; n < 120; n++) begin
        send_short(5, other_base + 32'(3 * n), 9);
      end
      if (rcv_nxt() != base + 32'(stream.size())) begin
        fail($sformatf("run not ended under the runts, RCV.NXT %0d of %0d bytes",
                       rcv_nxt() - base, stream.size()));
      end
      step(100);
      expect_all(base, "runt flood");
      end_test();
    end

    if (want("rx_pair_drain_reset_end")) begin
      logic [31:0] base;
      int unsigned kills_before;
      int unsigned commits_before;
      bit          ack_seen;
      test_name = "rx_pair_drain_reset_end";
      errors    = 0;
      // A reset of the draining session in e + 1, e + 2 or e + 3 of its run
      // end cancels RCV.NXT, the runs and the ACK request. The last drained
      // segment is killed by a reset in e + 1 or e + 2 (up to 2 cycles
      // before its last transfer is on the stream) and commits after a
      // reset in e + 3 (sections 4.9.3 and 4.9.4).
      make_stream(60);
      for (int unsigned k = 1; k <= 3; k++) begin
        base = 32'hA300_0000 + 32'(k * 32'h0100_0000);
        fresh(base);
        send(base, 200, 400, 0);
        step(12);
        send(base, 0, 200, 0);
        kills_before   = drained_kills;
        commits_before = drained_runs;
        wait_last_sel(400);
        repeat (k - 1) step(1);
        session_tcprx_reset_valid   = 1'b1;
        session_tcprx_reset_session = GY_SESS_W'(SESSION);
        ack_seen                    = 1'b0;
        for (int unsigned c = 0; c < 40; c++) begin
          step(1);
          ack_seen |= tcprx_txsched_ack_req[SESSION];
        end
        if (rcv_nxt() != 0) fail($sformatf("reset in e + %0d: RCV.NXT moved by the end", k));
        if (runs_held() != 0) fail($sformatf("reset in e + %0d: runs held again", k));
        if (blocks_used() != 0) fail($sformatf("reset in e + %0d: blocks held", k));
        if (ack_seen) fail($sformatf("reset in e + %0d: ACK requested", k));
        if (k < 3) begin
          if (drained_kills != kills_before + 1 || drained_runs != commits_before) begin
            fail($sformatf("reset in e + %0d: %0d kills, %0d commits of the last segment", k,
                           drained_kills - kills_before, drained_runs - commits_before));
          end
        end else begin
          if (drained_kills != kills_before || drained_runs != commits_before + 1) begin
            fail($sformatf("reset in e + 3: %0d kills, %0d commits of the last segment",
                           drained_kills - kills_before, drained_runs - commits_before));
          end
        end
      end
      end_test();
    end

    if (want("rx_pair_drain_reset_first")) begin
      logic [31:0] base;
      int unsigned kills_before;
      int unsigned commits_before;
      int unsigned writebacks_before;
      test_name = "rx_pair_drain_reset_first";
      errors    = 0;
      // A reset of the draining session in the cycle after the drain selects
      // the first transfer of a segment. That transfer reaches the deframer
      // with the clear. The segment has no last transfer yet, or its last
      // transfer will be on the stream 2 cycles after the reset, so it is
      // killed with no write-back of its deframer state (section 4.9.3).
      // The run is 400 bytes, then one transfer of 5 bytes.
      make_stream(60);
      for (int unsigned variant = 0; variant < 2; variant++) begin
        base = 32'hA500_0000 + 32'(variant * 32'h0100_0000);
        fresh(base);
        send(base, 200, (variant == 0) ? 400 : 5, 0);
        step(12);
        kills_before      = drained_kills;
        commits_before    = drained_runs;
        writebacks_before = writebacks;
        send(base, 0, 200, 0);
        wait_first_sel(400);
        session_tcprx_reset_valid   = 1'b1;
        session_tcprx_reset_session = GY_SESS_W'(SESSION);
        step(40);
        if (drained_kills != kills_before + 1 || drained_runs != commits_before) begin
          fail($sformatf("run %0d: %0d kills, %0d commits of the drained segment", variant,
                         drained_kills - kills_before, drained_runs - commits_before));
        end
        if (writebacks != writebacks_before + 1) begin
          fail($sformatf("run %0d: %0d deframer write-backs, want 1 for the live segment",
                         variant, writebacks - writebacks_before));
        end
        if (rcv_nxt() != 0) fail($sformatf("run %0d: RCV.NXT after the reset", variant));
        if (runs_held() != 0) fail($sformatf("run %0d: runs held after the reset", variant));
      end
      base = 32'hA700_0000;
      fresh(base);
      send(base, 200, stream.size() - 200, 0);
      step(12);
      send(base, 0, 200, 0);
      step(300);
      expect_all(base, "after the resets");
      end_test();
    end

    if (want("rx_pair_drain_ack")) begin
      logic [31:0] base;
      logic [31:0] mid;
      logic [31:0] want_len;
      bit          early_ack;
      bit          end_ack;
      int unsigned waited;
      int unsigned segments;
      test_name = "rx_pair_drain_ack";
      errors    = 0;
      // A first run of 2,300 bytes drains as two runs even with no other
      // session ready. The first ends with the transfer that brings it to
      // 1,460 bytes (section 4.9.2), and its end asks for an immediate ACK
      // (section 4.6). From lane 3 the run is 1,461 bytes in 183 transfers.
      // A frame of the session that starts at the end of its first run
      // arrives during it, is stored with no ACK of its own and cuts the run
      // into two drained segments. From lane 5 the run is 1,467 bytes in 184
      // transfers, with no frame during it, and its 183rd transfer ends the
      // first drained segment.
      make_stream(210);
      for (int unsigned variant = 0; variant < 2; variant++) begin
        base     = 32'hA400_0003 + 32'(variant * 32'h0100_0002);
        want_len = (variant == 0) ? 32'd1461 : 32'd1467;
        fresh(base);
        send(base, 200, 1200, 0);
        step(12);
        send(base, 1400, 1100, 0);
        step(12);
        if (runs_held() != 1) fail($sformatf("%0d runs held, want 1", runs_held()));
        segments = drained_runs;
        send(base, 0, 200, 0);
        step(8);
        if (!u_tcprx.drain_busy[SESSION]) fail("drain not under way");
        early_ack = 1'b0;
        end_ack   = 1'b0;
        if (variant == 0) begin
          send(base, 2500, stream.size() - 2500, 0);
          if (!u_tcprx.g_lane[0].u_lane.hdr_q.drain_busy) fail("frame not seen as draining");
        end
        // The immediate ACK event of the session is watched, because the
        // stored frames before the drain have already raised its request.
        waited = 0;
        while (rcv_nxt() == base + 32'd200 && waited < 800) begin
          if (u_tcprx.u_ack.g_session[SESSION].hit_now) begin
            if (u_tcprx.ooo_end[0].valid) end_ack = 1'b1;
            else early_ack = 1'b1;
          end
          step(1);
          waited++;
        end
        mid = rcv_nxt() - base - 32'd200;
        if (early_ack) fail("ACK requested before the first run end");
        if (mid != want_len) fail($sformatf("first run of %0d bytes, want %0d", mid, want_len));
        if (!end_ack) fail("no immediate ACK with the run end");
        // the last commit is on the stream in the cycle after RCV.NXT moved
        step(3);
        if (drained_runs - segments != 2) begin
          fail($sformatf("first run in %0d drained segments, want 2", drained_runs - segments));
        end
        step(800);
        if (variant == 1) begin
          send(base, 2500, stream.size() - 2500, 0);
          step(20);
        end
        expect_all(base, $sformatf("two runs from lane %0d", (variant == 0) ? 3 : 5));
      end
      end_test();
    end

    step(4);
    $finish;
  end

endmodule
