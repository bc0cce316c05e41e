// =============================================================================
// tb_gy_frame_smoke.sv : Directed smoke tests of the deframer
// =============================================================================

module tb_gy_frame_smoke #(
    parameter int unsigned SESSIONS = 8
);

  import gy_pkg::*;

  localparam int unsigned APP_DEPTH = GY_FRAME_APP_RECS;
  localparam int unsigned SES_DEPTH = 8;
  // Session records one segment may make, from the specification
  localparam int unsigned SES_SEG = 4;

  // ---- Clock and reset -------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---- Unit ------------------------------------------------------------------

  gy_acc_beat_t            tcprx_frame_beat;
  gy_rx_verdict_t          rxparse_verdict;
  logic                    tcprx_frame_clear_valid;
  gy_sess_t                tcprx_frame_clear_session;
  logic                    rxparse_frame_hdr_valid;
  gy_ts_t                  time_frame_rx_ts;
  gy_room_t                frame_tcprx_room;
  logic                    dec_tvalid;
  logic             [63:0] dec_tdata;
  logic             [ 7:0] dec_tkeep;
  logic                    dec_tlast;
  gy_dec_user_t            dec_tuser;
  gy_frame_commit_t        frame_session_commit;
  logic                    frame_session_rec_valid;
  gy_vrec_t                frame_session_rec;
  logic                    session_frame_rec_ready;
  logic                    frame_ordtab_rec_valid;
  gy_vrec_t                frame_ordtab_rec;
  logic                    ordtab_frame_rec_ready;
  logic                    frame_init_done;

  gy_frame #(
      .SESSIONS(SESSIONS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcprx_frame_beat         (tcprx_frame_beat),
      .rxparse_verdict          (rxparse_verdict),
      .tcprx_frame_clear_valid  (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session(tcprx_frame_clear_session),
      .rxparse_frame_hdr_valid  (rxparse_frame_hdr_valid),
      .time_frame_rx_ts         (time_frame_rx_ts),
      .frame_tcprx_room         (frame_tcprx_room),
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

  // ---- Monitors --------------------------------------------------------------
  // Inputs change and outputs are sampled on the falling edge.

  int unsigned cycle;

  typedef struct {
    int unsigned  cyc;
    logic [63:0]  data;
    logic [7:0]   keep;
    bit           last;
    gy_dec_user_t user;
  } xfer_t;

  typedef struct {
    int unsigned      cyc;
    gy_frame_commit_t c;
  } commit_t;

  xfer_t    xfers[$];
  commit_t  commits[$];
  gy_vrec_t got_ses[$];
  gy_vrec_t got_app[$];

  always @(negedge clk) begin
    cycle <= cycle + 1;
    // nothing is sampled before reset ends
    if (rst_n) begin
      if (dec_tvalid) begin
        xfers.push_back('{cycle, dec_tdata, dec_tkeep, dec_tlast, dec_tuser});
      end
      if (frame_session_commit.valid) begin
        commits.push_back('{cycle, frame_session_commit});
      end
      if (frame_session_rec_valid && session_frame_rec_ready) begin
        got_ses.push_back(frame_session_rec);
      end
      if (frame_ordtab_rec_valid && ordtab_frame_rec_ready) begin
        got_app.push_back(frame_ordtab_rec);
      end
    end
  end

  // ---- Venue messages --------------------------------------------------------

  function automatic int exp_len(input byte unsigned t);
    case (t)
      8'h41:   return 9;
      8'h4A:   return 2;
      8'h4F:   return 1;
      8'h48:   return 1;
      8'h4B:   return 14;
      8'h46:   return 33;
      8'h55:   return 10;
      8'h43:   return 17;
      8'h42:   return 510;
      default: return -1;
    endcase
  endfunction

  function automatic bit is_app(input byte unsigned t);
    return (t == 8'h4B) || (t == 8'h46) || (t == 8'h55) || (t == 8'h43);
  endfunction

  function automatic bit is_ses(input byte unsigned t);
    return (t == 8'h41) || (t == 8'h4A) || (t == 8'h4F);
  endfunction

  function automatic bit is_seq(input byte unsigned t);
    return is_app(t) || (t == 8'h42);
  endfunction

  int unsigned rnd_state;

  function automatic int unsigned rnd(input int unsigned n);
    rnd_state = rnd_state * 1103515245 + 12345;
    return (rnd_state >> 8) % n;
  endfunction

  task automatic add_msg(input byte unsigned t, ref byte unsigned q[$]);
    int n;
    n = exp_len(t);
    q.push_back(8'(n >> 8));
    q.push_back(8'(n));
    q.push_back(t);
    for (int i = 0; i < n - 1; i++) begin
      q.push_back(8'(rnd(256)));
    end
  endtask

  // ---- Reference deframer ----------------------------------------------------
  // Byte-serial, per session. A message ends at offset length+1 once its type
  // byte matched the length. A mismatch stops delivery at the type byte.

  typedef struct {
    int unsigned  pos;
    int unsigned  len;
    byte unsigned l0;
    byte unsigned mtype;
    bit           err;
    byte unsigned field[27];
    int unsigned  vseq;
    int unsigned  ses;
  } mstate_t;

  mstate_t ms[SESSIONS];
  gy_vrec_t exp_ses[$];
  gy_vrec_t exp_app[$];

  function automatic longint unsigned be(input mstate_t m, input int off, input int n);
    longint unsigned v;
    v = 0;
    for (int i = 0; i < n; i++) begin
      v = (v << 8) | longint'(m.field[off+i]);
    end
    return v;
  endfunction

  function automatic gy_vrec_t make_rec(input int unsigned session, input mstate_t m);
    gy_vrec_t r;
    r         = '0;
    r.session = GY_SESS_W'(session);
    case (m.mtype)
      8'h41: begin
        r.kind = GY_VREC_LOGIN_ACCEPT;
        r.vseq = 32'(be(m, 3, 4));
      end
      8'h4A: begin
        r.kind   = GY_VREC_LOGIN_REJECT;
        r.reason = 8'(be(m, 3, 1));
      end
      8'h4F:   r.kind = GY_VREC_LOGOUT;
      8'h4B: begin
        r.kind   = GY_VREC_ACK;
        r.leaves = 32'(be(m, 11, 4));
        r.reason = 8'(be(m, 15, 1));
      end
      8'h46: begin
        r.kind       = GY_VREC_FILL;
        r.fill_qty   = 32'(be(m, 11, 4));
        r.fill_price = be(m, 15, 8);
        r.leaves     = 32'(be(m, 23, 4));
      end
      8'h55: begin
        r.kind   = GY_VREC_REJECT;
        r.reason = 8'(be(m, 11, 1));
      end
      8'h43: begin
        r.kind     = GY_VREC_CANCEL_ACK;
        r.leaves   = 32'(be(m, 11, 4));
        r.fill_qty = 32'(be(m, 15, 4));
      end
      default: r.kind = GY_VREC_LOGOUT;
    endcase
    if (is_app(m.mtype)) begin
      r.clid = be(m, 3, 8);
      r.vseq = m.vseq;
    end
    return r;
  endfunction

  typedef struct {
    bit           keep;
    bit           start;
    bit           fin;
    byte unsigned mtype;
  } lane_exp_t;

  // ---- Driver and checks -----------------------------------------------------

  int    errors;
  int    total_failures;
  string test_name;

  task automatic fail(input string what);
    $display("  error in %s at cycle %0d: %s", test_name, cycle, what);
    errors++;
  endtask

  task automatic step(input int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      tcprx_frame_beat        = '0;
      rxparse_verdict         = '0;
      tcprx_frame_clear_valid = 1'b0;
      rxparse_frame_hdr_valid = 1'b0;
      time_frame_rx_ts.ns     = time_frame_rx_ts.ns + 30'd3;
    end
  endtask

  task automatic clear_session(input int unsigned session);
    @(negedge clk);
    tcprx_frame_clear_valid   = 1'b1;
    tcprx_frame_clear_session = GY_SESS_W'(session);
    ms[session]               = '{default: 0, vseq: ms[session].vseq};
    step(2);
  endtask

  // Room rule of the acceptance lane: ceil(n/12) application records and
  // min(SES_SEG, ceil(n/3)) session records must fit. Segments here are far
  // enough apart that no earlier beat is still in flight.
  function automatic bit room_fits(input int unsigned n);
    int unsigned need_ses;
    need_ses = (n + 2) / 3;
    if (need_ses > SES_SEG) need_ses = SES_SEG;
    return (int'(frame_tcprx_room.app) >= int'((n + 11) / 12))
        && (int'(frame_tcprx_room.ses) >= int'(need_ses));
  endfunction

  // One segment of the session's byte stream: bytes from lane0 of the first
  // beat, verdict vdelay cycles after the last beat. The reference decides
  // what each lane carries and which records the commit releases. clear_at
  // >= 1 clears the session that many cycles after the first beat, and
  // clear_rel that many cycles after the verdict. A clear kills the segment
  // when it comes no later than the verdict.
  task automatic segment(input int unsigned session, input byte unsigned bytes[$],
                         input int unsigned lane0 = 6, input bit good = 1,
                         input int unsigned vdelay = 1, input bit empty_last = 0,
                         input int clear_at = -1, input int clear_rel = -99);
    mstate_t                   m;
    lane_exp_t                 lanes         [$];
    gy_vrec_t                  new_ses       [$];
    gy_vrec_t                  new_app       [$];
    int unsigned               beats;
    int unsigned               nbeats;
    int unsigned               beat_cycle    [$];
    int unsigned               verdict_cycle;
    int unsigned               verdict_at;
    int unsigned               nx;
    int unsigned               nc;
    int unsigned               seq_count;
    bit                        activity;
    bit                        seg_err;
    bit                        dead;
    bit                        commit;
    bit                        cleared;
    int unsigned               seq_kept;
    logic        [GY_NS_W-1:0] first_ns;

    if (!room_fits(bytes.size())) begin
      fail($sformatf("driver: no room for a segment of %0d bytes", bytes.size()));
      return;
    end

    // reference
    m    = ms[session];
    dead = m.err;
    seq_count = 0;
    activity  = 0;
    seg_err   = 0;
    for (int k = 0; k < bytes.size(); k++) begin
      lane_exp_t e;
      byte unsigned b;
      e = '{default: 0};
      // A LOGIN_ACCEPT names the next sequenced message, so nothing is replayed
      if (!m.err && m.mtype == 8'h41 && m.pos >= 7 && m.pos <= 10) begin
        bytes[k] = 8'((m.vseq + 1) >> (8 * (10 - m.pos)));
      end
      b = bytes[k];
      if (!m.err) begin
        e.start = (m.pos == 0);
        if (m.pos == 0) begin
          m.l0 = b;
        end
        // a length of 0 or above 510 fails at its second byte
        if (m.pos == 1) begin
          m.len = 32'({m.l0, b});
          if (m.len == 0 || m.len > 510) begin
            m.err   = 1;
            seg_err = 1;
          end
        end
        if (m.pos == 2) begin
          m.mtype = b;
          if (exp_len(b) != int'(m.len)) begin
            m.err   = 1;
            seg_err = 1;
          end
        end
        // the connection's fifth session-layer message fails at its last byte
        if (!m.err && m.pos >= 2 && m.pos == m.len + 1 && is_ses(
                m.mtype
            ) && m.ses == SES_SEG) begin
          m.err   = 1;
          seg_err = 1;
        end
        if (!m.err) begin
          e.keep = 1;
          if (m.pos >= 3 && m.pos <= 26) begin
            m.field[m.pos] = b;
          end
          if (m.pos >= 2 && m.pos == m.len + 1) begin
            e.fin    = 1;
            e.mtype  = m.mtype;
            activity = 1;
            if (is_seq(m.mtype)) begin
              m.vseq++;
              seq_count++;
            end
            if (is_app(m.mtype)) begin
              new_app.push_back(make_rec(session, m));
            end
            if (is_ses(m.mtype)) begin
              new_ses.push_back(make_rec(session, m));
              m.ses++;
            end
            m.pos = 0;
          end else begin
            m.pos++;
          end
        end else begin
          e.start = 0;
        end
      end
      lanes.push_back(e);
    end

    // An empty last beat closes a segment whose payload ended early
    beats      = (lane0 + bytes.size() + 7) / 8;
    nbeats     = beats + (empty_last ? 1 : 0);
    verdict_at = nbeats - 1 + vdelay;
    if (clear_rel != -99) begin
      clear_at = int'(verdict_at) + clear_rel;
    end
    cleared = (clear_at >= 1) && (clear_at <= int'(verdict_at));
    commit  = good && !cleared;
    if (commit) begin
      ms[session] = m;
      foreach (new_ses[i]) exp_ses.push_back(new_ses[i]);
      foreach (new_app[i]) exp_app.push_back(new_app[i]);
    end
    // A clear keeps the count of sequenced messages
    if (clear_at >= 1) begin
      seq_kept         = ms[session].vseq;
      ms[session]      = '{default: 0};
      ms[session].vseq = seq_kept;
    end

    nx = xfers.size();
    nc = commits.size();

    // header in the cycle before the first beat, which takes its stamp
    @(negedge clk);
    time_frame_rx_ts.ns     = time_frame_rx_ts.ns + 30'd3;
    rxparse_verdict         = '0;
    tcprx_frame_beat        = '0;
    tcprx_frame_clear_valid = 1'b0;
    rxparse_frame_hdr_valid = 1'b1;
    first_ns                = time_frame_rx_ts.ns;

    // drive, one cycle per offset from the first beat
    for (int unsigned t = 0; t <= verdict_at + 12; t++) begin
      @(negedge clk);
      time_frame_rx_ts.ns     = time_frame_rx_ts.ns + 30'd3;
      rxparse_frame_hdr_valid = 1'b0;
      rxparse_verdict         = '0;
      tcprx_frame_beat        = '0;
      tcprx_frame_clear_valid = (int'(t) == clear_at);
      if (int'(t) == clear_at) begin
        tcprx_frame_clear_session = GY_SESS_W'(session);
      end
      if (t < nbeats) begin
        tcprx_frame_beat.valid   = 1'b1;
        tcprx_frame_beat.session = GY_SESS_W'(session);
        tcprx_frame_beat.first   = (t == 0);
        tcprx_frame_beat.last    = (t == nbeats - 1);
        for (int unsigned l = 0; l < 8; l++) begin
          int signed k;
          k = int'(t * 8 + l) - int'(lane0);
          tcprx_frame_beat.data[8*l+:8] = 8'hA5;
          if (k >= 0 && k < int'(bytes.size())) begin
            tcprx_frame_beat.keep[l]      = 1'b1;
            tcprx_frame_beat.data[8*l+:8] = bytes[k];
          end
        end
        beat_cycle.push_back(cycle);
      end
      if (t == verdict_at) begin
        rxparse_verdict.valid   = 1'b1;
        rxparse_verdict.good    = good;
        rxparse_verdict.hit     = 1'b1;
        rxparse_verdict.session = GY_SESS_W'(session);
        verdict_cycle           = cycle;
      end
    end
    step(1);

    // transfers: one per beat with delivered lanes, two cycles after the beat
    if (dead) begin
      if (xfers.size() != nx) begin
        fail("transfers from a session stopped by a framing error");
      end
      if (commits.size() != nc) begin
        fail("commit from a session stopped by a framing error");
      end
      return;
    end
    begin
      int unsigned x;
      bit          first;
      bit          marked;
      x      = nx;
      first  = 1;
      marked = 0;
      for (int unsigned b = 0; b < beats; b++) begin
        logic [7:0] keep;
        logic [7:0] starts;
        logic [7:0] ends;
        byte unsigned types[3];
        int unsigned ntypes;
        keep   = '0;
        starts = '0;
        ends   = '0;
        types  = '{0, 0, 0};
        ntypes = 0;
        for (int unsigned l = 0; l < 8; l++) begin
          int signed k;
          k = int'(b * 8 + l) - int'(lane0);
          if (k >= 0 && k < int'(bytes.size()) && lanes[k].keep) begin
            keep[l]   = 1'b1;
            starts[l] = lanes[k].start;
            ends[l]   = lanes[k].fin;
            if (lanes[k].fin) begin
              types[ntypes] = lanes[k].mtype;
              ntypes++;
            end
          end
        end
        if (keep == '0) begin
          continue;
        end
        if (xfers.size() <= x) begin
          fail($sformatf("transfer for beat %0d missing", b));
          break;
        end
        if (xfers[x].cyc != beat_cycle[b] + 2) begin
          fail($sformatf(
               "beat %0d on the stream in cycle %0d, in at %0d", b, xfers[x].cyc, beat_cycle[b]));
        end
        if (xfers[x].keep != keep) begin
          fail($sformatf("beat %0d keep %02x want %02x", b, xfers[x].keep, keep));
        end
        if (xfers[x].user.msg_start != starts) begin
          fail($sformatf("beat %0d msg_start %02x want %02x", b, xfers[x].user.msg_start, starts));
        end
        if (xfers[x].user.msg_end != ends) begin
          fail($sformatf("beat %0d msg_end %02x want %02x", b, xfers[x].user.msg_end, ends));
        end
        for (int i = 0; i < 3; i++) begin
          if (xfers[x].user.end_type[i] != types[i]) begin
            fail($sformatf(
                 "beat %0d end_type[%0d] %02x want %02x", b, i, xfers[x].user.end_type[i], types[i]
                 ));
          end
        end
        for (int unsigned l = 0; l < 8; l++) begin
          if (keep[l] && xfers[x].data[8*l+:8] != bytes[b*8+l-lane0]) begin
            fail($sformatf("beat %0d lane %0d data", b, l));
          end
        end
        if (xfers[x].user.seg_first != first || int'(xfers[x].user.session) != session) begin
          fail($sformatf("beat %0d seg_first or session", b));
        end
        if (first && xfers[x].user.ts.ns != first_ns) begin
          fail("timestamp");
        end
        if (xfers[x].last) begin
          marked = 1;
          if (b != beats - 1 || empty_last) begin
            fail("TLAST before the last beat");
          end
        end
        first = 0;
        x++;
      end
      if (!marked) begin
        if (xfers.size() <= x) begin
          fail("no commit or kill mark");
        end else begin
          if (!xfers[x].last || xfers[x].keep != '0) begin
            fail("mark transfer is not a null transfer");
          end
          if (xfers[x].user.seg_first != first) begin
            fail("seg_first on the null transfer");
          end
          x++;
        end
      end
      if (x > nx) begin
        xfer_t t;
        t = xfers[x-1];
        if (t.user.commit != commit || t.user.kill != !commit) begin
          fail($sformatf(
               "mark commit %0d kill %0d, want commit %0d", t.user.commit, t.user.kill, commit));
        end
        if (t.user.frame_err != seg_err) begin
          fail($sformatf("frame_err %0d want %0d", t.user.frame_err, seg_err));
        end
        if (t.cyc > verdict_cycle + 2) begin
          fail("mark later than two cycles after the verdict");
        end
      end
      if (xfers.size() != x) begin
        fail($sformatf("%0d unexpected transfers", xfers.size() - x));
      end
    end

    // commit summary
    if (commit) begin
      if (commits.size() != nc + 1) begin
        fail("commit summary missing");
      end else begin
        gy_frame_commit_t c;
        c = commits[nc].c;
        if (int'(c.session) != session || c.seq_count != 8'(seq_count) || c.activity != activity
            || c.frame_err != seg_err) begin
          fail($sformatf(
               "commit summary seq %0d act %0d err %0d, want %0d %0d %0d",
               c.seq_count,
               c.activity,
               c.frame_err,
               seq_count,
               activity,
               seg_err
               ));
        end
        if (commits[nc].cyc > verdict_cycle + 2) begin
          fail("commit summary later than two cycles after the verdict");
        end
      end
    end else if (commits.size() != nc) begin
      fail("commit summary for a killed segment");
    end
  endtask

  // Room output: free entries after every record held, read or not
  task automatic check_room(input string what);
    step(4);
    if (int'(frame_tcprx_room.app) != APP_DEPTH - (exp_app.size() - got_app.size())) begin
      fail($sformatf(
           "%s: application room %0d want %0d",
           what,
           frame_tcprx_room.app,
           APP_DEPTH - (exp_app.size() - got_app.size())
           ));
    end
    if (int'(frame_tcprx_room.ses) != SES_DEPTH - (exp_ses.size() - got_ses.size())) begin
      fail($sformatf(
           "%s: session room %0d want %0d",
           what,
           frame_tcprx_room.ses,
           SES_DEPTH - (exp_ses.size() - got_ses.size())
           ));
    end
  endtask

  task automatic check_records(input string what);
    step(40);
    if (got_app.size() != exp_app.size()) begin
      fail($sformatf("%s: %0d application records, want %0d", what, got_app.size(), exp_app.size()
           ));
    end else begin
      foreach (exp_app[i]) begin
        if (got_app[i] != exp_app[i]) begin
          fail($sformatf("%s: application record %0d differs", what, i));
        end
      end
    end
    if (got_ses.size() != exp_ses.size()) begin
      fail($sformatf("%s: %0d session records, want %0d", what, got_ses.size(), exp_ses.size()));
    end else begin
      foreach (exp_ses[i]) begin
        if (got_ses[i] != exp_ses[i]) begin
          fail($sformatf("%s: session record %0d differs", what, i));
        end
      end
    end
  endtask

  // ---- Watchdog --------------------------------------------------------------
  // The count restarts whenever test_name changes, so every test of a whole
  // run gets a budget of its own. +max_cycles=N raises the budget.

  localparam int unsigned MAX_CYCLES = 30000;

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

  string only;
  string suite;

  function automatic bit want(input string name);
    return (only == "") || (only == name);
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    errors    = 0;
  endtask

  task automatic end_test();
    $display("INFO: %s: %0d cycles", test_name, cycle - test_start);
    check_records("end");
    check_room("end");
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s", test_name);
      total_failures++;
    end
  endtask

  // Cut a byte stream into segments of random size and start lane
  task automatic stream(input int unsigned session, input byte unsigned q[$],
                        input int unsigned max_seg, input int unsigned kill_pct = 0);
    int unsigned at;
    at = 0;
    while (at < q.size()) begin
      byte unsigned seg[$];
      int unsigned n;
      int unsigned lane0;
      int unsigned vdelay;
      n      = 1 + rnd(max_seg);
      lane0  = rnd(8);
      vdelay = rnd(3);
      if (at + n > q.size()) begin
        n = q.size() - at;
      end
      seg = q[at:at+n-1];
      if (rnd(100) < kill_pct) begin
        segment(session, seg, lane0, 0, vdelay);
        lane0 = rnd(8);
      end
      segment(session, seg, lane0, 1, vdelay);
      at += n;
    end
  endtask

  // ---- Tests -----------------------------------------------------------------
  // Each test starts from a cleared session, so any one can run alone with
  // +test=NAME.

  initial begin
    byte unsigned q[$];

    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    if (!$value$plusargs("suite=%s", suite)) begin
      suite = "";
    end
    rst_n                     = 1'b0;
    cycle                     = 0;
    total_failures            = 0;
    rnd_state                 = 32'h1234_5678;
    tcprx_frame_beat          = '0;
    rxparse_verdict           = '0;
    tcprx_frame_clear_valid   = 1'b0;
    rxparse_frame_hdr_valid   = 1'b0;
    tcprx_frame_clear_session = '0;
    time_frame_rx_ts          = '0;
    session_frame_rec_ready   = 1'b1;
    ordtab_frame_rec_ready    = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      ms[s] = '{default: 0};
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!frame_init_done) begin
      step();
    end
    step(2);

    if (want("frame_smoke_whole")) begin
      begin_test("frame_smoke_whole");
      clear_session(0);
      q = {};
      add_msg(8'h4B, q);
      add_msg(8'h46, q);
      add_msg(8'h48, q);
      add_msg(8'h55, q);
      add_msg(8'h43, q);
      segment(0, q, 6);
      q = {};
      add_msg(8'h41, q);
      add_msg(8'h4B, q);
      segment(0, q, 0, 1, 0);
      end_test();
    end

    if (want("frame_smoke_three_ends")) begin
      begin_test("frame_smoke_three_ends");
      clear_session(1);
      q = {};
      add_msg(8'h4B, q);
      add_msg(8'h48, q);
      add_msg(8'h48, q);
      add_msg(8'h48, q);
      add_msg(8'h48, q);
      segment(1, q[0:10], 3);
      segment(1, q[11:$], 3);
      // a carried reject ends in lane 0, heartbeats end in lanes 3 and 6
      q = {};
      add_msg(8'h55, q);
      add_msg(8'h48, q);
      add_msg(8'h48, q);
      add_msg(8'h4B, q);
      segment(1, q[0:0], 7);
      segment(1, q[1:$], 6);
      end_test();
    end

    if (want("frame_smoke_split_length")) begin
      begin_test("frame_smoke_split_length");
      clear_session(2);
      q = {};
      add_msg(8'h46, q);
      add_msg(8'h4B, q);
      add_msg(8'h48, q);
      for (int i = 0; i < q.size(); i++) begin
        segment(2, q[i:i], i % 8, 1, i % 3);
      end
      end_test();
    end

    if (want("frame_smoke_session_records")) begin
      begin_test("frame_smoke_session_records");
      clear_session(3);
      q = {};
      add_msg(8'h41, q);
      add_msg(8'h4A, q);
      add_msg(8'h4F, q);
      add_msg(8'h4B, q);
      segment(3, q, 0);
      q = {};
      add_msg(8'h4A, q);
      add_msg(8'h4F, q);
      segment(3, q, 1, 1, 2);
      end_test();
    end

    if (want("frame_smoke_bulletin")) begin
      begin_test("frame_smoke_bulletin");
      clear_session(4);
      q = {};
      add_msg(8'h42, q);
      add_msg(8'h4B, q);
      stream(4, q, 200);
      end_test();
    end

    if (want("frame_smoke_kill")) begin
      begin_test("frame_smoke_kill");
      clear_session(5);
      q = {};
      repeat (30) begin
        case (rnd(
            5
        ))
          0: add_msg(8'h4B, q);
          1: add_msg(8'h46, q);
          2: add_msg(8'h55, q);
          3: add_msg(8'h43, q);
          default: add_msg(8'h48, q);
        endcase
      end
      stream(5, q, 90, 40);
      end_test();
    end

    if (want("frame_smoke_random")) begin
      begin_test("frame_smoke_random");
      for (int s = 0; s < 2; s++) begin
        clear_session(6 + s);
        q = {};
        repeat (150) begin
          case (rnd(
              9
          ))
            0: add_msg(8'h4B, q);
            1: add_msg(8'h46, q);
            2: add_msg(8'h55, q);
            3: add_msg(8'h43, q);
            4: add_msg(8'h41, q);
            5: add_msg(8'h4B, q);
            6: add_msg(8'h55, q);
            default: add_msg(8'h48, q);
          endcase
        end
        stream(6 + s, q, 1 + rnd(300), 10);
      end
      end_test();
    end

    if (want("frame_smoke_error_kill")) begin
      begin_test("frame_smoke_error_kill");
      // a length fault in a killed segment leaves the session running
      clear_session(2);
      q = {};
      add_msg(8'h4B, q);
      add_msg(8'h55, q);
      q[17] = 8'h07;
      segment(2, q, 4, 0);
      q[17] = 8'h0A;
      segment(2, q, 4, 1);
      end_test();
    end

    if (want("frame_smoke_error_commit")) begin
      begin_test("frame_smoke_error_commit");
      clear_session(2);
      q = {};
      add_msg(8'h4B, q);
      add_msg(8'h55, q);
      q[18] = 8'h33;
      add_msg(8'h4B, q);
      segment(2, q, 2, 1);
      q = {};
      add_msg(8'h4B, q);
      segment(2, q, 0, 1);
      clear_session(2);
      segment(2, q, 0, 1);
      end_test();
    end

    if (want("frame_smoke_error_length")) begin
      begin_test("frame_smoke_error_length");
      // lengths of 0, 511 and above 511, whole and split over segments
      for (int v = 0; v < 3; v++) begin
        for (int split = 0; split < 4; split++) begin
          clear_session(7);
          q = {};
          add_msg(8'h4B, q);
          q.push_back((v == 2) ? 8'h02 : ((v == 1) ? 8'h01 : 8'h00));
          q.push_back((v == 1) ? 8'hFF : 8'h00);
          add_msg(8'h55, q);
          if (split == 0) begin
            segment(7, q, 3);
          end else if (split == 3) begin
            // the second length byte alone in its segment
            segment(7, q[0:16], 3);
            segment(7, q[17:17], 5);
            segment(7, q[18:$], 0);
          end else begin
            segment(7, q[0:15+split], 3);
            segment(7, q[16+split:$], 1);
          end
          q = {};
          add_msg(8'h4B, q);
          segment(7, q, 0);
        end
      end
      clear_session(7);
      end_test();
    end

    if (want("frame_smoke_unknown_type")) begin
      begin_test("frame_smoke_unknown_type");
      clear_session(3);
      q = {};
      add_msg(8'h48, q);
      q.push_back(8'h00);
      q.push_back(8'h01);
      q.push_back(8'h99);
      segment(3, q, 5, 1);
      clear_session(3);
      end_test();
    end

    if (want("frame_smoke_empty_last")) begin
      begin_test("frame_smoke_empty_last");
      clear_session(4);
      q = {};
      add_msg(8'h46, q);
      add_msg(8'h4B, q);
      add_msg(8'h48, q);
      // each data part ends in lane 7, as the payload of a cut frame does
      segment(4, q[0:17], 6, 1, 0, 1);
      segment(4, q[18:38], 3, 0, 1, 1);
      segment(4, q[18:38], 3, 1, 2, 1);
      segment(4, q[39:$], 1, 1, 1, 1);
      end_test();
    end

    if (want("frame_smoke_fifo_full")) begin
      begin_test("frame_smoke_fifo_full");
      // With the readers stopped the room falls by one per record written.
      // A segment whose records could pass the room is not sent, and it is
      // accepted once the readers drain.
      clear_session(0);
      ordtab_frame_rec_ready = 1'b0;
      session_frame_rec_ready = 1'b0;
      for (int held = 0; held < int'(APP_DEPTH) - 8; held += 60) begin
        q = {};
        repeat ((int'(APP_DEPTH) - 8 - held > 60) ? 60 : int'(APP_DEPTH) - 8 - held)
          add_msg(8'h55, q);
        segment(0, q, 6);
        check_room("records held");
      end
      q = {};
      repeat (10) add_msg(8'h55, q);
      if (room_fits(q.size())) begin
        fail("room for 10 records with all but 8 held");
      end
      q = {};
      repeat (8) add_msg(8'h55, q);
      segment(0, q, 6);
      check_room("full FIFO held");
      // four session records on each of two connections fill the FIFO
      q = {};
      add_msg(8'h41, q);
      add_msg(8'h4F, q);
      add_msg(8'h4A, q);
      add_msg(8'h4F, q);
      if (room_fits(q.size())) begin
        fail("room with the application FIFO full");
      end
      ordtab_frame_rec_ready = 1'b1;
      step(APP_DEPTH + 12);
      check_room("application FIFO drained");
      segment(0, q, 3);
      check_room("4 session records held");
      clear_session(1);
      q = {};
      add_msg(8'h4F, q);
      add_msg(8'h48, q);
      add_msg(8'h4A, q);
      add_msg(8'h41, q);
      add_msg(8'h4F, q);
      segment(1, q, 0);
      check_room("8 session records held");
      q = {};
      add_msg(8'h48, q);
      if (room_fits(1)) begin
        fail("room for one byte with the session FIFO full");
      end
      session_frame_rec_ready = 1'b1;
      step(20);
      segment(0, q, 6);
      q = {};
      repeat (10) add_msg(8'h55, q);
      segment(0, q, 6);
      check_room("drained");
      end_test();
    end

    if (want("frame_smoke_ses_limit")) begin
      begin_test("frame_smoke_ses_limit");
      // four session records of a connection are taken, the fifth, in the
      // next segment, is a framing error at its last byte and the session
      // stays dead until cleared
      clear_session(5);
      q = {};
      repeat (4) add_msg(8'h4F, q);
      add_msg(8'h4B, q);
      segment(5, q, 2);
      q = {};
      add_msg(8'h4A, q);
      add_msg(8'h48, q);
      repeat (4) add_msg(8'h4F, q);
      add_msg(8'h55, q);
      segment(5, q, 5);
      q = {};
      add_msg(8'h4B, q);
      segment(5, q, 0);
      clear_session(5);
      // a login accept carried in from the last segment is the first of five
      q = {};
      add_msg(8'h41, q);
      segment(5, q[0:3], 4);
      q = q[4:$];
      repeat (4) add_msg(8'h4F, q);
      segment(5, q, 1);
      clear_session(5);
      // three session ends in one beat across the limit, which the
      // previous segment brought to three
      q = {};
      add_msg(8'h4F, q);
      add_msg(8'h4F, q);
      add_msg(8'h4A, q);
      segment(5, q, 0);
      q = {};
      add_msg(8'h4A, q);
      add_msg(8'h4F, q);
      add_msg(8'h4F, q);
      add_msg(8'h4F, q);
      add_msg(8'h4F, q);
      segment(5, q, 6);
      clear_session(5);
      // killed: the error is forgotten and the retransmission is cut again
      q = {};
      repeat (6) add_msg(8'h4F, q);
      segment(5, q, 1, 0);
      segment(5, q, 1, 1);
      clear_session(5);
      // random session-heavy streams, each until its first error
      for (int r = 0; r < 12; r++) begin
        q = {};
        repeat (40) begin
          case (rnd(
              6
          ))
            0: add_msg(8'h41, q);
            1: add_msg(8'h4A, q);
            2: add_msg(8'h4F, q);
            3: add_msg(8'h48, q);
            4: add_msg(8'h4B, q);
            default: add_msg(8'h4F, q);
          endcase
        end
        stream(5, q, 1 + rnd(40), 10);
        clear_session(5);
      end
      end_test();
    end

    if (want("frame_smoke_clear")) begin
      begin_test("frame_smoke_clear");
      // a clear that reaches an open segment no later than its verdict kills
      // it, a later one lets it commit, and either way the state is idle after
      clear_session(6);
      q = {};
      add_msg(8'h46, q);
      add_msg(8'h4B, q);
      add_msg(8'h41, q);
      add_msg(8'h55, q);
      segment(6, q[0:30], 6);
      segment(6, q[31:$], 2, 1, 1, 0, 1);
      segment(6, q, 6);
      q = {};
      add_msg(8'h4B, q);
      add_msg(8'h4F, q);
      add_msg(8'h46, q);
      segment(6, q[0:20], 6);
      // verdict three cycles after the last beat, clear in the verdict cycle
      segment(6, q[21:$], 3, 1, 3, 0, -1, 0);
      // clear in the cycle after the verdict: the segment commits
      segment(6, q, 3, 1, 1, 0, -1, 1);
      segment(6, q, 3, 1, 2, 0, -1, 2);
      // verdict with the last beat, clear when it closes a cycle later
      segment(6, q[0:29], 0, 1, 0, 0, -1, 1);
      segment(6, q, 0, 1, 0, 0, -1, 0);
      segment(6, q, 0, 1, 0, 0, -1, 3);
      segment(6, q, 5, 1, 0, 0, -1, 2);
      // a clear revives a session stopped by a framing error
      q = {};
      add_msg(8'h4B, q);
      q[2] = 8'h99;
      segment(6, q, 0);
      q = {};
      add_msg(8'h4B, q);
      segment(6, q, 0);
      segment(6, q, 0, 1, 1, 0, 1);
      segment(6, q, 0);
      // a killed frame is cleared like a good one
      segment(6, q[0:5], 1, 0, 1, 0, 1);
      segment(6, q, 1);
      end_test();
    end

    step(4);
    // A whole run reports once under the suite name
    if (suite != "") begin
      $display("%s: %s", (total_failures == 0) ? "PASS" : "FAIL", suite);
    end
    $finish;
  end

endmodule
