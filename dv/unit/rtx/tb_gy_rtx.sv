// =============================================================================
// tb_gy_rtx.sv : gy_rtx directed and random unit tests
// =============================================================================

module tb_gy_rtx;
  import gy_pkg::*;

  parameter bit SMALL = 1'b0;

  localparam int unsigned PORTS = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS;
  localparam int unsigned SESSIONS = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS;
  localparam int unsigned BEATS = 25;

  // ---- DUT -------------------------------------------------------------------
  logic                                clk;
  logic                                rst_n;
  gy_rtx_append_t [   PORTS-1:0]       append;
  gy_tx_commit_t  [   PORTS-1:0]       commit;
  gy_sess_hot_t   [SESSIONS-1:0]       hot;
  gy_rtx_cmd_t                         cmd;
  logic                                cmd_ready;
  gy_rtx_free_t                        free;
  gy_rtx_stage_t  [   PORTS-1:0]       stage;
  logic           [   PORTS-1:0]       grant;
  logic           [   PORTS-1:0]       discard;
  logic           [   PORTS-1:0][ 4:0] rd_addr;
  logic           [   PORTS-1:0][63:0] rd_data;
  logic                                init_done;
  gy_tpl_wr_t                          tpl_wr;

  gy_rtx #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .txspec_rtx_append    (append),
      .txspec_commit        (commit),
      .session_hot          (hot),
      .session_rtx_cmd      (cmd),
      .rtx_session_cmd_ready(cmd_ready),
      .session_rtx_free     (free),
      .rtx_txsched_stage    (stage),
      .txsched_rtx_grant    (grant),
      .txsched_rtx_discard  (discard),
      .txspec_rtx_rd_addr   (rd_addr),
      .rtx_txspec_rd_data   (rd_data),
      .csr_tpl_wr           (tpl_wr),
      .rtx_init_done        (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---- Reference model -------------------------------------------------------
  // Every byte ever appended, keyed by session and sequence number
  logic        [7:0] hist       [longint unsigned];
  int                errors;
  string             test_name;
  string             case_name;
  int unsigned       max_queue;
  int unsigned       seed;
  bit                commit_busy[PORTS];

  // xorshift32, seeded from +seed
  int unsigned       rnd_state;

  function automatic int unsigned rnd();
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return rnd_state;
  endfunction

  function automatic longint unsigned key(int s, gy_seq_t seq);
    return {32'(s), seq};
  endfunction

  function automatic logic [7:0] hist_byte(int s, gy_seq_t seq);
    if (hist.exists(key(s, seq))) begin
      return hist[key(s, seq)];
    end
    return 8'hxx;
  endfunction

  function automatic logic [15:0] ref_sum(int s, gy_seq_t seq, int len);
    logic [31:0] acc;
    acc = 0;
    for (int i = 0; i < len; i += 2) begin
      logic [7:0] hi;
      logic [7:0] lo;
      hi  = hist_byte(s, seq + gy_seq_t'(i));
      lo  = (i + 1 < len) ? hist_byte(s, seq + gy_seq_t'(i + 1)) : 8'h00;
      acc = acc + {16'h0, hi, lo};
    end
    while (acc[31:16] != 0) begin
      acc = {16'h0, acc[15:0]} + {16'h0, acc[31:16]};
    end
    return acc[15:0];
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR %s: %s (time %0t)", test_name, msg, $time);
  endtask

  // ---- Stimulus helpers ------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // VLAN tag of each session, as written to header template word 3. A
  // retransmitted frame is at most 256 bytes with its FCS, so a segment
  // carries at most 256 - 4 - 54 bytes untagged and 4 fewer tagged.
  bit vlan_tag[SESSIONS];

  function automatic int seg_max(int s);
    return 256 - 4 - 54 - (vlan_tag[s] ? 4 : 0);
  endfunction

  // Range check of the scheduler at grant
  function automatic bit segment_fits(int s, gy_seq_t seq, int len);
    gy_seq_t stop;
    int      most;
    stop = seq + gy_seq_t'(len);
    most = seg_max(s);
    return (len > 0) && (len <= most) && (int'(seq - hot[s].snd_una) >= 0)
        && (int'(hot[s].snd_nxt - stop) >= 0) && (int'(hot[s].send_limit - stop) >= 0);
  endfunction

  task automatic set_tag(int s, bit tag);
    tpl_wr         = '0;
    tpl_wr.valid   = 1'b1;
    tpl_wr.session = gy_sess_t'(s);
    tpl_wr.word    = 4'd3;
    tpl_wr.data    = {tag, 15'd0, 16'h2000 + 16'(s)};
    vlan_tag[s]    = tag;
    tick();
    tpl_wr = '0;
  endtask

  // The send limit is SND.UNA plus the window term, min(cwnd, SND.WND, 4064)
  gy_seq_t window[SESSIONS];

  task automatic set_una(int s, gy_seq_t una);
    hot[s].snd_una    = una;
    hot[s].send_limit = una + window[s];
  endtask

  task automatic set_window(int s, gy_seq_t term);
    window[s]         = term;
    hot[s].send_limit = hot[s].snd_una + term;
  endtask

  task automatic set_session(int s, int p, gy_seq_t iss);
    hot[s].tcp_state = GY_TCP_ESTABLISHED;
    hot[s].ven_state = GY_VEN_LIVE;
    hot[s].port      = gy_port_t'(p);
    hot[s].snd_nxt   = iss;
    window[s]        = gy_seq_t'(GY_RING_LIMIT);
    set_una(s, iss);
  endtask

  // Commit in one cycle, beats from the next cycle; SND.NXT follows the commit
  task automatic do_append(int p, int s, int len);
    gy_seq_t seq;
    while (commit_busy[p]) begin
      tick();
    end
    commit_busy[p]    = 1'b1;
    seq               = hot[s].snd_nxt;
    commit[p].valid   = 1'b1;
    commit[p].commit  = 1'b1;
    commit[p].port    = gy_port_t'(p);
    commit[p].session = gy_sess_t'(s);
    commit[p].kind    = GY_TXK_ORDER;
    commit[p].seq     = seq;
    commit[p].len     = gy_len_t'(len);
    tick();
    commit[p]      = '0;
    commit_busy[p] = 1'b0;
    hot[s].snd_nxt = seq + gy_seq_t'(len);
    for (int k = 0; k < len; k += 8) begin
      int n;
      n                 = (len - k > 8) ? 8 : len - k;
      append[p]         = '0;
      append[p].valid   = 1'b1;
      append[p].first   = (k == 0);
      append[p].last    = (k + 8 >= len);
      append[p].session = gy_sess_t'(s);
      append[p].seq     = seq;
      append[p].bytes   = 4'(n);
      for (int b = 0; b < 8; b++) begin
        logic [7:0] v;
        v = 8'(rnd());
        if (b < n) begin
          append[p].data[8*b+:8] = v;
          hist[key(s, seq+gy_seq_t'(k+b))] = v;
        end else begin
          append[p].data[8*b+:8] = 8'hEE;
        end
      end
      tick();
    end
    append[p] = '0;
  endtask

  task automatic do_free(int s, gy_seq_t una);
    free.valid   = 1'b1;
    free.session = gy_sess_t'(s);
    free.snd_una = una;
    set_una(s, una);
    tick();
    free = '0;
  endtask

  task automatic do_cmd(int s, gy_seq_t start, gy_seq_t stop);
    cmd.valid   = 1'b1;
    cmd.session = gy_sess_t'(s);
    cmd.start   = start;
    cmd.stop    = stop;
    do begin
      @(posedge clk);
    end while (!cmd_ready);
    #1;
    cmd = '0;
  endtask

  // Wait for a staged segment on port p, up to a bound
  task automatic wait_stage(int p, int bound, output bit seen);
    seen = 1'b0;
    for (int i = 0; i < bound; i++) begin
      if (stage[p].valid) begin
        seen = 1'b1;
        return;
      end
      tick();
    end
  endtask

  // Check a staged segment against the model, through the buffer read port
  task automatic check_stage(int p, int s, gy_seq_t seq, int len);
    gy_rtx_stage_t st;
    st = stage[p];
    if (!st.valid) begin
      fail($sformatf("port %0d: no staged segment, expected [%0d,+%0d)", p, seq, len));
      return;
    end
    if ((int'(st.session) != s) || (st.seq != seq) || (int'(st.len) != len)) begin
      fail($sformatf(
           "port %0d: staged s%0d [%0d,+%0d), expected s%0d [%0d,+%0d)",
           p,
           st.session,
           st.seq,
           st.len,
           s,
           seq,
           len
           ));
    end
    check_contents(p);
  endtask

  task automatic check_contents(int p);
    gy_rtx_stage_t st;
    logic [15:0] sum;
    st  = stage[p];
    sum = ref_sum(int'(st.session), st.seq, int'(st.len));
    if (st.pay_sum != sum) begin
      fail($sformatf("port %0d: pay_sum %04x, expected %04x", p, st.pay_sum, sum));
    end
    // Read data follows the beat address by one cycle
    for (int i = 0; i < BEATS; i++) begin
      rd_addr[p] = 5'(i);
      tick();
      for (int b = 0; b < 8; b++) begin
        int         off;
        logic [7:0] expect_byte;
        off = 8 * i + b;
        expect_byte = (off < int'(st.len)) ? hist_byte(int'(st.session), st.seq + gy_seq_t'(off)) :
            8'h00;
        if (rd_data[p][8*b+:8] !== expect_byte) begin
          fail($sformatf(
               "port %0d: byte %0d of [%0d,+%0d) is %02x, expected %02x",
               p,
               off,
               st.seq,
               st.len,
               rd_data[p][8*b+:8],
               expect_byte
               ));
          return;
        end
      end
    end
  endtask

  // The assembler starts its reads at beat 0 a few cycles after the grant
  task automatic pulse_grant(int p);
    grant[p] = 1'b1;
    tick();
    grant[p]   = 1'b0;
    rd_addr[p] = '0;
  endtask

  task automatic pulse_discard(int p);
    discard[p] = 1'b1;
    tick();
    discard[p] = 1'b0;
  endtask

  // A retransmission commits in step 8 of its frame, and the assembler keeps
  // reading the held buffer afterwards. Here every beat is read after the
  // commit, while the next segment may already be staging, and checked.
  task automatic rtx_commit(int p, int s, bit ok);
    gy_rtx_stage_t st;
    int            beats;
    st = stage[p];
    while (commit_busy[p]) begin
      tick();
    end
    commit_busy[p]    = 1'b1;
    commit[p].valid   = 1'b1;
    commit[p].commit  = ok;
    commit[p].port    = gy_port_t'(p);
    commit[p].session = gy_sess_t'(s);
    commit[p].kind    = GY_TXK_RTX;
    tick();
    commit[p]      = '0;
    commit_busy[p] = 1'b0;
    beats          = (int'(st.len) + 7) / 8;
    for (int i = 0; i <= beats; i++) begin
      rd_addr[p] = 5'(i);
      tick();
      for (int b = 0; b < 8 && i < beats; b++) begin
        int         off;
        logic [7:0] expect_byte;
        off = 8 * i + b;
        expect_byte = (off < int'(st.len)) ? hist_byte(s, st.seq + gy_seq_t'(off)) : 8'h00;
        if (rd_data[p][8*b+:8] !== expect_byte) begin
          fail($sformatf(
               "port %0d: byte %0d of [%0d,+%0d) read after the commit is %02x, expected %02x",
               p,
               off,
               st.seq,
               st.len,
               rd_data[p][8*b+:8],
               expect_byte
               ));
          return;
        end
      end
    end
  endtask

  // Grant, read and commit every segment of [start, stop) in order
  int unsigned stage_gap_max;

  task automatic expect_segments(int p, int s, gy_seq_t start, gy_seq_t stop);
    gy_seq_t at;
    bit      seen;
    time     since;
    at    = start;
    since = $time;
    while ($signed(
        stop - at
    ) > 0) begin
      int len;
      len = ((stop - at) > gy_seq_t'(seg_max(s))) ? seg_max(s) : int'(stop - at);
      wait_stage(p, 200, seen);
      if (int'(($time - since) / 10) > int'(stage_gap_max)) begin
        stage_gap_max = int'(($time - since) / 10);
      end
      check_stage(p, s, at, len);
      pulse_grant(p);
      tick(3);
      rtx_commit(p, s, 1'b1);
      since = $time;
      at    = at + gy_seq_t'(len);
    end
    wait_stage(p, 60, seen);
    if (seen) begin
      fail($sformatf("port %0d: unexpected segment at %0d", p, stage[p].seq));
    end
  endtask

  task automatic reset_dut();
    rst_n   = 1'b0;
    append  = '0;
    commit  = '0;
    cmd     = '0;
    free    = '0;
    grant   = '0;
    discard = '0;
    rd_addr = '0;
    tpl_wr  = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      hot[s]      = '0;
      vlan_tag[s] = 1'b0;
      window[s]   = '0;
    end
    tick(3);
    rst_n = 1'b1;
    tick();
    if (!init_done) begin
      tick();
    end
    // Sessions 2, 3, 6, 7 and so on are tagged
    for (int s = 0; s < SESSIONS; s++) begin
      set_tag(s, s[1]);
    end
  endtask

  // ---- Tests -----------------------------------------------------------------

  // Appends at many offsets inside a word, merged across word boundaries.
  // Sessions 1 and 3 take turns on port 0, so each append of one finds the
  // open word holding the other and must merge with the ring word.
  task automatic test_append_merge();
    int p1;
    p1 = PORTS - 1;
    set_session(1, 0, 32'h0000_101D);
    set_session(3, 0, 32'h0000_2002);
    set_session(2, p1, 32'h7FFF_FFF0);
    fork
      begin
        do_append(0, 1, 3);
        tick(9);
        do_append(0, 3, 5);
        do_append(0, 1, 41);
        do_append(0, 3, 29);
        do_append(0, 1, 15);
        tick(4);
        do_append(0, 1, 1);
        do_append(0, 3, 8);
        do_append(0, 1, 8);
        do_append(0, 1, 230);
        do_append(0, 3, 100);
        do_append(0, 1, 2);
      end
      begin
        if (PORTS > 1) begin
          do_append(p1, 2, 29);
          do_append(p1, 2, 230);
          do_append(p1, 2, 3);
        end
      end
    join
    tick(10);
    do_cmd(1, hot[1].snd_una, hot[1].snd_nxt);
    expect_segments(0, 1, hot[1].snd_una, hot[1].snd_nxt);
    do_cmd(3, hot[3].snd_una, hot[3].snd_nxt);
    expect_segments(0, 3, hot[3].snd_una, hot[3].snd_nxt);
    if (PORTS > 1) begin
      do_cmd(2, hot[2].snd_una, hot[2].snd_nxt);
      expect_segments(p1, 2, hot[2].snd_una, hot[2].snd_nxt);
    end
  endtask

  // The ring wraps at 4096 and the sequence wraps at 2^32
  task automatic test_ring_wrap();
    gy_seq_t iss;
    iss = 32'hFFFF_F7E5;
    set_session(3, 0, iss);
    for (int i = 0; i < 24; i++) begin
      do_append(0, 3, 230);
      tick(6);
      if (hot[3].snd_nxt - hot[3].snd_una > 3000) begin
        do_free(3, hot[3].snd_nxt - 32'd1500);
      end
    end
    tick(10);
    do_cmd(3, hot[3].snd_una, hot[3].snd_nxt);
    expect_segments(0, 3, hot[3].snd_una, hot[3].snd_nxt);
  endtask

  // A free before the command moves the first segment to SND.UNA
  task automatic test_free();
    gy_seq_t iss;
    iss = 32'd5000;
    set_session(4, 0, iss);
    for (int i = 0; i < 4; i++) begin
      do_append(0, 4, 100);
    end
    tick(10);
    do_free(4, iss + 32'd123);
    do_cmd(4, iss, iss + 32'd400);
    expect_segments(0, 4, iss + 32'd123, iss + 32'd400);
  endtask

  // [start, stop) cut into 198, 198 and 104 bytes for untagged session 5
  task automatic test_resegment();
    gy_seq_t iss;
    iss = 32'd20_000;
    set_session(5, 0, iss);
    for (int i = 0; i < 3; i++) begin
      do_append(0, 5, 230);
    end
    tick(10);
    do_cmd(5, iss + 32'd7, iss + 32'd507);
    expect_segments(0, 5, iss + 32'd7, iss + 32'd507);
  endtask

  // Staged [1000,1194) of tagged session 6 goes stale: SND.UNA moves to
  // 1100, then to 1198
  task automatic test_stale();
    bit seen;
    set_session(6, 0, 32'd1000);
    do_append(0, 6, 230);
    do_append(0, 6, 100);
    tick(10);
    do_cmd(6, 32'd1000, 32'd1198);
    wait_stage(0, 100, seen);
    check_stage(0, 6, 32'd1000, seg_max(6));
    do_free(6, 32'd1100);
    tick(2);
    do_free(6, 32'd1198);
    tick(2);
    // The scheduler finds the segment below SND.UNA and discards it
    pulse_discard(0);
    wait_stage(0, 60, seen);
    if (seen) begin
      fail("segment restaged although SND.UNA reached stop");
    end

    // Discard with SND.UNA inside the segment restages from SND.UNA
    do_cmd(6, 32'd1198, 32'd1330);
    wait_stage(0, 100, seen);
    check_stage(0, 6, 32'd1198, 132);
    do_free(6, 32'd1250);
    pulse_discard(0);
    wait_stage(0, 100, seen);
    check_stage(0, 6, 32'd1250, 80);
    pulse_grant(0);
    tick(2);
    rtx_commit(0, 6, 1'b1);
    wait_stage(0, 60, seen);
    if (seen) begin
      fail("segment staged after the command completed");
    end

    // The port is free again: a new command stages at once
    do_cmd(6, 32'd1250, 32'd1330);
    wait_stage(0, 100, seen);
    check_stage(0, 6, 32'd1250, 80);
    pulse_grant(0);
    rtx_commit(0, 6, 1'b1);
  endtask

  // Full segments are cut at the largest payload of a 256-byte frame, 198
  // bytes untagged and 194 tagged, and a tag written between two commands
  // takes effect at the next one
  task automatic test_cut(bit tag);
    gy_seq_t iss;
    int      s;
    int      p;
    s   = 4;
    p   = 0;
    iss = 32'hFFFF_FF70;
    set_tag(s, tag);
    set_session(s, p, iss);
    for (int i = 0; i < 4; i++) begin
      do_append(p, s, 230);
    end
    tick(10);
    if (54 + (vlan_tag[s] ? 4 : 0) + seg_max(s) + 4 != 256) begin
      fail("segment bound is not the 256-byte frame");
    end
    do_cmd(s, iss + 32'd3, iss + 32'd603);
    expect_segments(p, s, iss + 32'd3, iss + 32'd603);
    set_tag(s, !tag);
    do_cmd(s, iss + 32'd11, iss + 32'd920);
    expect_segments(p, s, iss + 32'd11, iss + 32'd920);
  endtask

  // An aborted retransmission is staged again, a committed one is not
  task automatic test_abort();
    bit seen;
    set_session(7, 0, 32'd77);
    do_append(0, 7, 150);
    tick(10);
    do_cmd(7, 32'd77, 32'd227);
    wait_stage(0, 100, seen);
    check_stage(0, 7, 32'd77, 150);
    pulse_grant(0);
    tick(5);
    rtx_commit(0, 7, 1'b0);
    wait_stage(0, 100, seen);
    check_stage(0, 7, 32'd77, 150);
    pulse_grant(0);
    rtx_commit(0, 7, 1'b1);
    wait_stage(0, 60, seen);
    if (seen) begin
      fail("segment staged after commit");
    end
  endtask

  // A command issued right after a commit waits for the append to land
  task automatic test_append_race();
    set_session(1, 0, 32'd900);
    do_append(0, 1, 60);
    fork
      do_append(0, 1, 230);
      begin
        tick(2);
        do_cmd(1, 32'd900, 32'd1190);
      end
    join
    expect_segments(0, 1, 32'd900, 32'd1190);
  endtask

  // Scheduler model for a bounded number of cycles, keeping every granted
  // segment. A discarded segment must be cut again within the current send
  // limit, so a segment staged after a discard while its session's hot
  // fields and tag are unchanged must fit.
  typedef struct {
    int      s;
    gy_seq_t seq;
    int      len;
  } segment_t;

  segment_t granted[$];
  segment_t wanted [$];

  task automatic serve(int p, int cycles);
    bit           recut;
    int           recut_s;
    gy_sess_hot_t recut_hot;
    bit           recut_tag;
    int           repeats;
    recut   = 1'b0;
    repeats = 0;
    for (int i = 0; i < cycles; i++) begin
      if (stage[p].valid) begin
        gy_rtx_stage_t st;
        int            s;
        bit            fits;
        st   = stage[p];
        s    = int'(st.session);
        fits = segment_fits(s, st.seq, int'(st.len));
        if (recut && (s == recut_s) && (hot[s] == recut_hot) && (vlan_tag[s] == recut_tag)
            && !fits) begin
          if (repeats == 0) begin
            fail($sformatf(
                 "port %0d: discarded segment of session %0d cut again as [%0d,+%0d) past send limit %0d",
                 p,
                 s,
                 st.seq,
                 st.len,
                 hot[s].send_limit
                 ));
          end
          repeats++;
        end
        recut = 1'b0;
        if (fits) begin
          check_contents(p);
          granted.push_back('{s: s, seq: st.seq, len: int'(st.len)});
          pulse_grant(p);
          tick(3);
          rtx_commit(p, s, 1'b1);
        end else begin
          recut     = 1'b1;
          recut_s   = s;
          recut_hot = hot[s];
          recut_tag = vlan_tag[s];
          pulse_discard(p);
        end
      end else begin
        tick();
      end
    end
    if (repeats > 1) begin
      $display("INFO %s: the same segment was discarded %0d more times", test_name, repeats);
    end
  endtask

  task automatic want(int s, gy_seq_t seq, int len);
    wanted.push_back('{s: s, seq: seq, len: len});
  endtask

  task automatic check_granted(string what);
    for (int i = 0; i < granted.size() || i < wanted.size(); i++) begin
      if (i >= granted.size()) begin
        fail($sformatf(
             "%s: s%0d [%0d,+%0d) not granted", what, wanted[i].s, wanted[i].seq, wanted[i].len));
      end else if (i >= wanted.size()) begin
        fail($sformatf(
             "%s: unexpected s%0d [%0d,+%0d) granted",
             what,
             granted[i].s,
             granted[i].seq,
             granted[i].len
             ));
      end else if (granted[i] != wanted[i]) begin
        fail($sformatf(
             "%s: s%0d [%0d,+%0d) granted, expected s%0d [%0d,+%0d)",
             what,
             granted[i].s,
             granted[i].seq,
             granted[i].len,
             wanted[i].s,
             wanted[i].seq,
             wanted[i].len
             ));
      end
    end
    granted.delete();
    wanted.delete();
  endtask

  // A send limit that falls below a command's stop while the command is
  // served. Sessions 0 and 4 have 492 bytes outstanding in 41-byte orders
  // and sessions 1 and 5 one order each, all untagged on port 0. A cut past
  // the send limit must not hold the port, so the other session is served
  // next.
  gy_seq_t shrink_base[SESSIONS];

  task automatic shrink_setup();
    shrink_base[0] = 32'hFFFF_FF00;
    shrink_base[1] = 32'd7000;
    shrink_base[4] = 32'h0001_2345;
    shrink_base[5] = 32'h0003_0010;
    for (int s = 0; s < 6; s++) begin
      if (s != 2 && s != 3) begin
        set_session(s, 0, shrink_base[s]);
      end
    end
    for (int i = 0; i < 12; i++) begin
      do_append(0, 0, 41);
      do_append(0, 4, 41);
    end
    do_append(0, 1, 41);
    do_append(0, 5, 41);
    tick(10);
  endtask

  task automatic test_shrink();
    gy_seq_t a;
    gy_seq_t b;
    bit      seen;
    shrink_setup();
    a = shrink_base[0];
    b = shrink_base[1];

    // Window 41 while the first cut is on the wire
    do_cmd(0, a, a + 32'd230);
    wait_stage(0, 100, seen);
    check_stage(0, 0, a, 198);
    pulse_grant(0);
    set_window(0, 32'd41);
    tick(3);
    rtx_commit(0, 0, 1'b1);
    do_cmd(1, b, b + 32'd41);
    serve(0, 600);
    want(1, b, 41);
    check_granted("window 41 during the first cut");
    if (errors != 0) begin
      return;
    end

    // Window 41 with the second cut staged
    set_window(0, gy_seq_t'(GY_RING_LIMIT));
    do_cmd(0, a, a + 32'd230);
    wait_stage(0, 100, seen);
    check_stage(0, 0, a, 198);
    pulse_grant(0);
    tick(3);
    rtx_commit(0, 0, 1'b1);
    wait_stage(0, 100, seen);
    check_stage(0, 0, a + 32'd198, 32);
    set_window(0, 32'd41);
    do_cmd(1, b, b + 32'd41);
    serve(0, 600);
    want(1, b, 41);
    check_granted("window 41 with the second cut staged");
    if (errors != 0) begin
      return;
    end

    // A command whose stop passes the send limit sends what the window allows
    do_cmd(0, a, a + 32'd230);
    do_cmd(1, b, b + 32'd41);
    serve(0, 600);
    want(0, a, 41);
    want(1, b, 41);
    check_granted("command under window 41");
    if (errors != 0) begin
      return;
    end

    // Zero window with a cut staged, then a command under the zero window
    set_window(0, gy_seq_t'(GY_RING_LIMIT));
    do_cmd(0, a, a + 32'd492);
    wait_stage(0, 100, seen);
    check_stage(0, 0, a, 198);
    set_window(0, 32'd0);
    do_cmd(1, b, b + 32'd41);
    do_cmd(0, a, a + 32'd492);
    do_cmd(1, b, b + 32'd41);
    serve(0, 600);
    want(1, b, 41);
    want(1, b, 41);
    check_granted("zero window");
    if (errors != 0) begin
      return;
    end

    // Tag switched on with an untagged cut staged
    set_window(0, gy_seq_t'(GY_RING_LIMIT));
    do_cmd(0, a, a + 32'd492);
    wait_stage(0, 100, seen);
    check_stage(0, 0, a, 198);
    set_tag(0, 1'b1);
    serve(0, 600);
    want(0, a, 194);
    want(0, a + 32'd194, 194);
    want(0, a + 32'd388, 104);
    check_granted("tag on with a cut staged");
  endtask

  // SND.UNA moves up 164 and the window falls to 41 before the first grant
  task automatic test_shrink_una();
    gy_seq_t c;
    gy_seq_t d;
    bit      seen;
    shrink_setup();
    c = shrink_base[4];
    d = shrink_base[5];
    do_cmd(4, c, c + 32'd230);
    wait_stage(0, 100, seen);
    check_stage(0, 4, c, 198);
    set_window(4, 32'd41);
    do_free(4, c + 32'd164);
    do_cmd(5, d, d + 32'd41);
    serve(0, 600);
    want(4, c + 32'd164, 41);
    want(5, d, 41);
    check_granted("SND.UNA up 164 and window 41 before the grant");
  endtask

  // Random appends on every port, frees, commands and discards
  int random_sessions;
  int random_cmds;
  int random_segments;

  task automatic random_appender(int p);
    for (int i = 0; i < 300; i++) begin
      int s;
      int len;
      s   = p + PORTS * int'(rnd() % (random_sessions / PORTS));
      len = 1 + int'(rnd() % 230);
      if ((hot[s].snd_nxt + gy_seq_t'(len) - hot[s].snd_una) <= gy_seq_t'(GY_RING_LIMIT)) begin
        do_append(p, s, len);
      end
      tick(9 + int'(rnd() % 8));
    end
  endtask

  task automatic random_commander();
    for (int i = 0; i < 400; i++) begin
      int      s;
      gy_seq_t out;
      s   = int'(rnd() % random_sessions);
      out = hot[s].snd_nxt - hot[s].snd_una;
      if ((rnd() % 3 == 0) && (out > 0)) begin
        do_free(s, hot[s].snd_una + (rnd() % (out + 1)));
      end else if (out > 0) begin
        gy_seq_t a;
        a = hot[s].snd_una + (rnd() % out);
        do_cmd(s, a, hot[s].snd_nxt);
        random_cmds++;
      end
      tick(3 + int'(rnd() % 20));
    end
  endtask

  // Scheduler model: grant what lies in [SND.UNA, SND.NXT) and ends at or
  // below the send limit, else discard
  task automatic random_scheduler(int p);
    forever begin
      if (stage[p].valid) begin
        gy_rtx_stage_t st;
        int            s;
        st = stage[p];
        s  = int'(st.session);
        check_contents(p);
        random_segments++;
        if ((hot[s].port != gy_port_t'(p)) && (PORTS > 1)) begin
          fail("segment staged on the wrong port");
        end
        if (segment_fits(s, st.seq, int'(st.len))) begin
          pulse_grant(p);
          tick(int'(rnd() % 30));
          rtx_commit(p, s, (rnd() % 8) != 0);
        end else begin
          pulse_discard(p);
        end
      end
      tick();
    end
  endtask

  task automatic test_random();
    random_sessions = (SESSIONS > 8) ? 8 : SESSIONS;
    random_cmds     = 0;
    random_segments = 0;
    for (int s = 0; s < random_sessions; s++) begin
      set_session(s, s % PORTS, rnd());
    end
    fork
      random_scheduler(0);
      if (PORTS > 1) begin
        random_scheduler(PORTS - 1);
      end
    join_none
    fork
      random_appender(0);
      if (PORTS > 1) begin
        random_appender(PORTS - 1);
      end
      random_commander();
    join
    tick(1000);
    disable fork;
    $display("INFO %s: %0d commands, %0d segments checked, max write queue %0d", test_name,
             random_cmds, random_segments, max_queue);
    if (random_segments < 50) begin
      fail("too few segments staged");
    end
  endtask

  task automatic rate_port(int p);
    for (int i = 0; i < 40; i++) begin
      do_append(p, p + 1, 230);
      if (hot[p+1].snd_nxt - hot[p+1].snd_una > 1000) begin
        do_free(p + 1, hot[p+1].snd_nxt - 32'd1000);
      end
    end
  endtask

  // Sustained appends on both ports, 230-byte orders back to back
  task automatic test_rate();
    set_session(1, 0, 32'd0);
    if (PORTS > 1) begin
      set_session(2, 1, 32'd0);
    end
    fork
      rate_port(0);
      if (PORTS > 1) begin
        rate_port(1);
      end
    join
    tick(20);
    do_cmd(1, hot[1].snd_una, hot[1].snd_una + 32'd800);
    expect_segments(0, 1, hot[1].snd_una, hot[1].snd_una + 32'd800);
    $display("INFO %s: max write queue %0d, commit to next stage at most %0d cycles", test_name,
             max_queue, stage_gap_max);
  endtask

  // One frame commit every 10 cycles per port, each an 8-byte append that
  // straddles a word end and needs a read-back, with staging reads beside it
  task automatic test_burst();
    int nsess;
    nsess = (SESSIONS > 16) ? 16 : SESSIONS;
    for (int s = 0; s < nsess; s++) begin
      set_session(s, s % PORTS, 32'd28 + 32'd4096 * 32'(s));
    end
    for (int s = 0; s < nsess; s++) begin
      do_append(s % PORTS, s, 200);
    end
    fork
      random_scheduler(0);
      if (PORTS > 1) begin
        random_scheduler(PORTS - 1);
      end
    join_none
    fork
      burst_port(0, nsess);
      if (PORTS > 1) begin
        burst_port(PORTS - 1, nsess);
      end
      begin
        for (int i = 0; i < 40; i++) begin
          int s;
          s = i % nsess;
          do_cmd(s, hot[s].snd_una, hot[s].snd_una + 32'd190);
          tick(25);
        end
      end
    join
    tick(500);
    disable fork;
    $display("INFO %s: %0d segments checked, max write queue %0d", test_name, random_segments,
             max_queue);
  endtask

  task automatic burst_port(int p, int nsess);
    for (int i = 0; i < 120; i++) begin
      int s;
      s = p + PORTS * (i % (nsess / PORTS));
      // Keep every append at word offset 28
      if (hot[s].snd_nxt[4:0] != 5'd28) begin
        do_append(p, s, int'((5'd28 - hot[s].snd_nxt[4:0]) % 32) + 32);
        tick(8);
      end
      if (hot[s].snd_nxt - hot[s].snd_una > 3000) begin
        set_una(s, hot[s].snd_nxt - 32'd1000);
      end
      do_append(p, s, 8);
      tick(8);
    end
  endtask

  // Appends as the assembler streams them: a 230-byte order, then three
  // queued 3-byte messages of other sessions with no gap, each straddling a
  // word end so that it needs a read-back. Both ports do this at once.
  task automatic stream_beats(int p, int s, int len);
    gy_seq_t seq;
    seq            = hot[s].snd_nxt;
    hot[s].snd_nxt = seq + gy_seq_t'(len);
    for (int k = 0; k < len; k += 8) begin
      int n;
      n                 = (len - k > 8) ? 8 : len - k;
      append[p]         = '0;
      append[p].valid   = 1'b1;
      append[p].first   = (k == 0);
      append[p].last    = (k + 8 >= len);
      append[p].session = gy_sess_t'(s);
      append[p].seq     = seq + gy_seq_t'(k);
      append[p].bytes   = 4'(n);
      for (int b = 0; b < n; b++) begin
        logic [7:0] v;
        v = 8'(rnd());
        append[p].data[8*b+:8] = v;
        hist[key(s, seq+gy_seq_t'(k+b))] = v;
      end
      tick();
    end
  endtask

  task automatic pulse_commit(int p, int s, int len);
    while (commit_busy[p]) begin
      tick();
    end
    commit_busy[p]    = 1'b1;
    commit[p]         = '0;
    commit[p].valid   = 1'b1;
    commit[p].commit  = 1'b1;
    commit[p].session = gy_sess_t'(s);
    commit[p].kind    = GY_TXK_HEARTBEAT;
    commit[p].seq     = hot[s].snd_nxt;
    commit[p].len     = gy_len_t'(len);
    tick();
    commit[p]      = '0;
    commit_busy[p] = 1'b0;
  endtask

  task automatic jobs_port(int p, int rounds);
    int base;
    base = 1 + 4 * p;
    for (int r = 0; r < rounds; r++) begin
      // Bring the three short sessions to word offset 30
      for (int k = 1; k <= 3; k++) begin
        if (hot[base+k].snd_nxt[4:0] != 5'd30) begin
          int len;
          len = int'(5'(5'd30 - hot[base+k].snd_nxt[4:0])) + 32;
          pulse_commit(p, base + k, len);
          stream_beats(p, base + k, len);
          append[p] = '0;
        end
        if (hot[base+k].snd_nxt - hot[base+k].snd_una > 3000) begin
          set_una(base + k, hot[base+k].snd_nxt - 32'd500);
        end
      end
      if (hot[base].snd_nxt - hot[base].snd_una > 3000) begin
        set_una(base, hot[base].snd_nxt - 32'd500);
      end
      tick(30);
      pulse_commit(p, base, 230);
      fork
        begin
          stream_beats(p, base, 230);
          stream_beats(p, base + 1, 3);
          stream_beats(p, base + 2, 3);
          stream_beats(p, base + 3, 3);
          append[p] = '0;
        end
        begin
          tick(6);
          pulse_commit(p, base + 1, 3);
          tick(9);
          pulse_commit(p, base + 2, 3);
          tick(9);
          pulse_commit(p, base + 3, 3);
        end
      join
    end
  endtask

  task automatic test_jobs();
    int nsess;
    nsess = 4 * PORTS + 1;
    for (int s = 1; s < nsess; s++) begin
      set_session(s, (s - 1) / 4, 32'h100 * 32'(s));
    end
    fork
      jobs_port(0, 12);
      if (PORTS > 1) begin
        jobs_port(1, 12);
      end
    join
    tick(20);
    for (int s = 1; s < nsess; s++) begin
      gy_seq_t from;
      from = (hot[s].snd_nxt - hot[s].snd_una > 300) ? hot[s].snd_nxt - 32'd300 : hot[s].snd_una;
      do_cmd(s, from, hot[s].snd_nxt);
      expect_segments((s - 1) / 4, s, from, hot[s].snd_nxt);
    end
    $display("INFO %s: max write queue %0d", test_name, max_queue);
  endtask

  // NR-20: session B commits while an order of session A still streams its
  // append, so B's words wait in the assembler's job queue. SND.NXT shows
  // B's bytes from the cycle after the commit, and a command for B from
  // SND.UNA follows d cycles later. Every staged byte must be the one
  // appended, whichever cycle the stage loads in.
  task automatic stream_known(int p, int s, gy_seq_t seq, int len);
    for (int k = 0; k < len; k += 8) begin
      int n;
      n                 = (len - k > 8) ? 8 : len - k;
      append[p]         = '0;
      append[p].valid   = 1'b1;
      append[p].first   = (k == 0);
      append[p].last    = (k + 8 >= len);
      append[p].session = gy_sess_t'(s);
      append[p].seq     = seq + gy_seq_t'(k);
      append[p].bytes   = 4'(n);
      for (int b = 0; b < n; b++) begin
        logic [7:0] v;
        v = 8'(rnd());
        append[p].data[8*b+:8] = v;
        hist[key(s, seq+gy_seq_t'(k+b))] = v;
      end
      tick();
    end
    append[p] = '0;
  endtask

  task automatic queued_case(int d, int gap);
    gy_seq_t a_seq;
    gy_seq_t b_seq;
    gy_seq_t b_una;
    reset_dut();
    set_session(1, 0, 32'h0001_0000 + 32'(d * 64));
    set_session(2, 0, 32'h0002_0005 + 32'(d * 7));
    do_append(0, 2, 3);
    tick(10);
    b_una = hot[2].snd_una;
    a_seq = hot[1].snd_nxt;
    b_seq = hot[2].snd_nxt;
    pulse_commit(0, 1, 230);
    hot[1].snd_nxt = a_seq + 32'd230;
    fork
      begin
        stream_known(0, 1, a_seq, 230);
        stream_known(0, 2, b_seq, 3);
      end
      begin
        tick(gap);
        pulse_commit(0, 2, 3);
        hot[2].snd_nxt = b_seq + 32'd3;
        tick(d);
        do_cmd(2, b_una, hot[2].snd_nxt);
      end
    join
    expect_segments(0, 2, b_una, b_seq + 32'd3);
  endtask

  task automatic test_queued_commit();
    for (int gap = 4; gap <= 20; gap += 8) begin
      for (int d = 0; d <= 30; d++) begin
        queued_case(d, gap);
      end
    end
  endtask

  // ---- Monitors --------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (int'(dut.merge_queue_count[p]) > int'(max_queue)) begin
          max_queue = int'(dut.merge_queue_count[p]);
        end
      end
    end
  end

  // ---- Main ------------------------------------------------------------------
  initial begin
    errors        = 0;
    max_queue     = 0;
    stage_gap_max = 0;
    seed          = 1;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "append_merge";
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = {"rtx_", case_name};
    end
    void'($value$plusargs("seed=%d", seed));
    rnd_state = seed * 32'h9E37_79B9 + 32'h1234_5677;
    reset_dut();
    case (case_name)
      "append_merge":  test_append_merge();
      "ring_wrap":     test_ring_wrap();
      "free":          test_free();
      "resegment":     test_resegment();
      "stale":         test_stale();
      "abort":         test_abort();
      "append_race":   test_append_race();
      "shrink":        test_shrink();
      "shrink_una":    test_shrink_una();
      "random":        test_random();
      "rate":          test_rate();
      "burst":         test_burst();
      "jobs":          test_jobs();
      "queued_commit": test_queued_commit();
      "cut_untagged":  test_cut(1'b0);
      "cut_tagged":    test_cut(1'b1);
      default:         fail("unknown test");
    endcase
    tick(5);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s", test_name);
    end
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL: %s (time-out)", test_name);
    $finish;
  end

endmodule
