// =============================================================================
// tb_gy_session.sv : gy_session directed unit tests
// =============================================================================

module tb_gy_session;
  import gy_pkg::*;

  parameter bit SMALL = 1'b0;

  localparam int unsigned PORTS = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS;
  localparam int unsigned SESSIONS = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS;

  // One microsecond tick per cycle and one millisecond tick every MsCycles
  localparam int MsCycles = 4;
  localparam int MaxCycles = 400000;

  // Rules of the specification used for expected values
  localparam int Smss = 230;
  localparam int RingLimit = 4064;
  localparam int RtoFloorUs = 1000;
  localparam int TimeWaitMs = 1000;
  localparam int unsigned IssStep = 32'h0100_0000;
  // An expiry is seen within one sweep of the deadline plus the pipeline
  localparam int TimerSlack = SESSIONS + 40;

  // ---- Clock and reset -------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL: %s (time-out after %0d cycles)", test_name, cycle);
      $finish;
    end
  end

  // ---- Unit under test -------------------------------------------------------

  gy_sess_cfg_wr_t                 csr_session_cfg;
  gy_sess_tmr_t                    csr_session_tmr;
  logic             [SESSIONS-1:0] session_csr_wait;
  gy_sess_cmd_t                    csr_session_cmd;
  logic                            session_csr_cfg_done;
  logic                            session_csr_event_valid;
  gy_sess_t                        session_csr_event_session;
  gy_sess_hot_t     [SESSIONS-1:0] session_hot;
  gy_rx_seg_t       [   PORTS-1:0] tcprx_session_seg;
  gy_frame_commit_t [   PORTS-1:0] frame_session_commit;
  logic             [   PORTS-1:0] frame_session_rec_valid;
  gy_vrec_t         [   PORTS-1:0] frame_session_rec;
  logic             [   PORTS-1:0] session_frame_rec_ready;
  gy_tx_commit_t    [   PORTS-1:0] txspec_commit;
  logic             [SESSIONS-1:0] session_txsched_req_valid;
  gy_txk_e          [SESSIONS-1:0] session_txsched_req_kind;
  logic                            session_tcprx_reset_valid;
  gy_sess_t                        session_tcprx_reset_session;
  gy_rtx_cmd_t                     session_rtx_cmd;
  logic                            rtx_session_cmd_ready;
  gy_rtx_free_t                    session_rtx_free;
  gy_ot_sweep_t                    session_ordtab_sweep;
  logic                            ordtab_session_sweep_done_valid;
  gy_sess_t                        ordtab_session_sweep_done_session;
  logic                            time_us_tick;
  logic                            time_ms_tick;
  logic                            session_init_done;

  gy_session #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .csr_session_cfg                  (csr_session_cfg),
      .csr_session_tmr                  (csr_session_tmr),
      .csr_session_cmd                  (csr_session_cmd),
      .session_csr_cfg_done             (session_csr_cfg_done),
      .session_csr_event_valid          (session_csr_event_valid),
      .session_csr_event_session        (session_csr_event_session),
      .session_hot                      (session_hot),
      .session_csr_wait                 (session_csr_wait),
      .tcprx_session_seg                (tcprx_session_seg),
      .frame_session_commit             (frame_session_commit),
      .frame_session_rec_valid          (frame_session_rec_valid),
      .frame_session_rec                (frame_session_rec),
      .session_frame_rec_ready          (session_frame_rec_ready),
      .txspec_commit                    (txspec_commit),
      .session_txsched_req_valid        (session_txsched_req_valid),
      .session_txsched_req_kind         (session_txsched_req_kind),
      .session_tcprx_reset_valid        (session_tcprx_reset_valid),
      .session_tcprx_reset_session      (session_tcprx_reset_session),
      .session_rtx_cmd                  (session_rtx_cmd),
      .rtx_session_cmd_ready            (rtx_session_cmd_ready),
      .session_rtx_free                 (session_rtx_free),
      .session_ordtab_sweep             (session_ordtab_sweep),
      .ordtab_session_sweep_done_valid  (ordtab_session_sweep_done_valid),
      .ordtab_session_sweep_done_session(ordtab_session_sweep_done_session),
      .time_us_tick                     (time_us_tick),
      .time_ms_tick                     (time_ms_tick),
      .session_init_done                (session_init_done)
  );

  // ---- Time bases --------------------------------------------------------------

  int ms_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      ms_phase <= 0;
    end else begin
      ms_phase <= (ms_phase == MsCycles - 1) ? 0 : ms_phase + 1;
    end
  end

  assign time_us_tick = rst_n;
  assign time_ms_tick = rst_n && (ms_phase == MsCycles - 1);

  // ---- Output monitors ---------------------------------------------------------

  typedef struct {
    int       cycle;
    gy_sess_t session;
    gy_seq_t  start;
    gy_seq_t  stop;
  } rtx_obs_t;

  typedef struct {
    int       cycle;
    gy_sess_t session;
    gy_seq_t  value;
  } seq_obs_t;

  rtx_obs_t rtx_log        [$];
  seq_obs_t free_log       [$];
  seq_obs_t sweep_log      [$];
  int       tcprx_reset_log[$];
  int       event_count;
  int       cfg_done_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (session_rtx_cmd.valid && rtx_session_cmd_ready) begin
        rtx_log.push_back('{cycle, session_rtx_cmd.session, session_rtx_cmd.start,
                          session_rtx_cmd.stop});
      end
      if (session_rtx_free.valid) begin
        free_log.push_back('{cycle, session_rtx_free.session, session_rtx_free.snd_una});
      end
      if (session_ordtab_sweep.valid) begin
        sweep_log.push_back('{cycle, session_ordtab_sweep.session, session_ordtab_sweep.vseq});
      end
      if (session_tcprx_reset_valid) begin
        tcprx_reset_log.push_back(int'(session_tcprx_reset_session));
      end
      if (session_csr_event_valid) begin
        event_count <= event_count + 1;
      end
      if (session_csr_cfg_done) begin
        cfg_done_count <= cfg_done_count + 1;
      end
    end
  end

  // ---- Checks --------------------------------------------------------------------

  string test_name;
  string case_name;
  int    errors;

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input longint got, input longint want, input string what);
    if (got != want) begin
      errors++;
      $display("ERROR: cycle %0d: %s is %0d (0x%0h), expected %0d (0x%0h)", cycle, what, got, got,
               want, want);
    end
  endtask

  // ---- Reference session ---------------------------------------------------------
  // Sequence, window and Reno arithmetic written from RFC 793, 5681 and 3465
  // and from the specification's send-limit rule.

  class RefSession;
    int unsigned una;
    int unsigned nxt;
    int unsigned wnd;
    int unsigned wl1;
    int unsigned wl2;
    int          scale;
    int          smss;
    int          cwnd;
    int          ssthresh;
    int          bytes_acked;
    int          dupacks;
    bit          fast;
    int unsigned out_vseq;
    int unsigned in_vseq;

    function new();
      ssthresh = 65535;
      smss     = Smss;
    endfunction

    static function int sdiff(input int unsigned a, input int unsigned b);
      return int'(a - b);
    endfunction

    function void open(input int unsigned iss);
      una = iss;
      nxt = iss;
      cwnd = 0;
      wnd = 0;
      fast = 0;
      dupacks = 0;
      ssthresh = 65535;
    endfunction

    function void commit(input int unsigned seq, input int len, input bit syn, input bit fin);
      int unsigned e;
      e = seq + len + syn + fin;
      if (sdiff(e, nxt) > 0) nxt = e;
    endfunction

    function void synack(input int unsigned seq, input int unsigned ack, input int window,
                         input int mss, input int wscale);
      una = ack;
      wnd = window;
      wl1 = seq;
      wl2 = ack;
      scale = wscale;
      smss = (mss > Smss) ? Smss : mss;
      cwnd = 4 * smss;
      ssthresh = 65535;
    endfunction

    function int flight();
      return int'(nxt - una);
    endfunction

    // Returns 1 when this ACK is the third duplicate
    function bit ack(input int unsigned seq, input int unsigned ack_num, input int window,
                     input int pay_len);
      int unsigned new_wnd;
      bit in_range;
      bit third;
      third   = 0;
      new_wnd = window << scale;
      if (new_wnd > 65535) new_wnd = 65535;
      in_range = (sdiff(ack_num, una) >= 0) && (sdiff(nxt, ack_num) >= 0);
      // The duplicate test below compares with the window before this ACK
      if (in_range && (ack_num != una)) begin
        int n;
        n = int'(ack_num - una);
        una = ack_num;
        dupacks = 0;
        if (fast) begin
          cwnd = ssthresh;
          bytes_acked = 0;
          fast = 0;
        end else if (cwnd < ssthresh) begin
          cwnd += (n < smss) ? n : smss;
          bytes_acked = 0;
        end else begin
          bytes_acked += n;
          if (bytes_acked >= cwnd) begin
            bytes_acked -= cwnd;
            cwnd += smss;
          end
        end
      end else if ((ack_num == una) && (nxt != una) && (pay_len == 0) && (new_wnd == wnd)) begin
        if (dupacks < 3) dupacks++;
        if ((dupacks == 3) && !fast) begin
          ssthresh = (flight() / 2 > 2 * smss) ? flight() / 2 : 2 * smss;
          cwnd = ssthresh + 3 * smss;
          bytes_acked = 0;
          fast = 1;
          third = 1;
        end else if (fast) begin
          cwnd += smss;
        end
      end
      if (in_range && ((sdiff(seq, wl1) > 0) || ((seq == wl1) && (sdiff(ack_num, wl2) >= 0)))) begin
        wnd = new_wnd;
        wl1 = seq;
        wl2 = ack_num;
      end
      if (cwnd > 65535) cwnd = 65535;
      return third;
    endfunction

    // Retransmission after an RTO, RFC 5681 section 3.1 with the range
    // [max(SND.UNA, sent), min(SND.NXT, SND.UNA + min(cwnd, SND.WND)))
    bit          recovering;
    int unsigned recover;
    int unsigned rtx_sent;

    function void timeout();
      ssthresh = (flight() / 2 > 2 * smss) ? flight() / 2 : 2 * smss;
      cwnd = smss;
      bytes_acked = 0;
      fast = 0;
      dupacks = 0;
      recovering = 1;
      recover = nxt;
      rtx_sent = (flight() < send_window()) ? nxt : una + send_window();
    endfunction

    function int send_window();
      int m;
      m = cwnd;
      if (wnd < m) m = wnd;
      if (RingLimit < m) m = RingLimit;
      return m;
    endfunction

    // After an ACK: 1 with the range when a retransmission is due
    function bit recovery_step(output int unsigned start, output int unsigned stop);
      if (!recovering) return 0;
      if (sdiff(una, recover) >= 0) begin
        recovering = 0;
        return 0;
      end
      start = (sdiff(rtx_sent, una) > 0) ? rtx_sent : una;
      stop  = (sdiff(nxt, una + send_window()) < 0) ? nxt : una + send_window();
      if (sdiff(stop, start) > 0) begin
        rtx_sent = stop;
        return 1;
      end
      rtx_sent = start;
      return 0;
    endfunction

    function int unsigned limit();
      return una + send_window();
    endfunction
  endclass

  // ---- Input drivers ---------------------------------------------------------------

  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic clear_inputs();
    csr_session_cfg                   = '0;
    csr_session_tmr                   = '0;
    csr_session_cmd                   = '0;
    tcprx_session_seg                 = '0;
    frame_session_commit              = '0;
    frame_session_rec_valid           = '0;
    frame_session_rec                 = '0;
    txspec_commit                     = '0;
    ordtab_session_sweep_done_valid   = 1'b0;
    ordtab_session_sweep_done_session = '0;
  endtask

  // Pulses for one cycle starting at the next negative edge
  task automatic end_pulse();
    @(negedge clk);
    csr_session_cfg                 = '0;
    csr_session_cmd                 = '0;
    tcprx_session_seg               = '0;
    frame_session_commit            = '0;
    txspec_commit                   = '0;
    ordtab_session_sweep_done_valid = 1'b0;
  endtask

  // Pipeline plus queue drain
  task automatic settle();
    tick(16);
  endtask

  task automatic configure(input int s, input int port, input int unsigned iss, input int hb_ms,
                           input int sil_ms, input int rto_min_ms, input int retry,
                           input int rc_first = 0, input int rc_max = 0, input int ka_ms = 0,
                           input int fw2_ms = 1000, input int tw_ms = 1000);
    int done_before;
    done_before = cfg_done_count;
    @(negedge clk);
    csr_session_cfg.valid              = 1'b1;
    csr_session_cfg.session            = gy_sess_t'(s);
    csr_session_cfg.cfg                = '0;
    csr_session_cfg.cfg.port           = gy_port_t'(port);
    csr_session_cfg.cfg.iss            = iss;
    csr_session_cfg.cfg.hb_interval_ms = 16'(hb_ms);
    csr_session_cfg.cfg.silence_ms     = 16'(sil_ms);
    csr_session_cfg.cfg.rto_min_ms     = 16'(rto_min_ms);
    csr_session_cfg.cfg.retry_limit    = 4'(retry);
    csr_session_tmr.keepalive_ms       = 16'(ka_ms);
    csr_session_tmr.fin_wait_2_ms      = 16'(fw2_ms);
    csr_session_tmr.time_wait_ms       = 16'(tw_ms);
    csr_session_tmr.reconnect_first_ms = 16'(rc_first);
    csr_session_tmr.reconnect_max_ms   = 16'(rc_max);
    end_pulse();
    for (int i = 0; (i < 200) && (cfg_done_count == done_before); i++) tick();
    check(cfg_done_count == done_before + 1, $sformatf("configuration of session %0d done", s));
  endtask

  task automatic command(input int s, input gy_scmd_e cmd);
    @(negedge clk);
    csr_session_cmd.valid   = 1'b1;
    csr_session_cmd.session = gy_sess_t'(s);
    csr_session_cmd.cmd     = cmd;
    end_pulse();
  endtask

  task automatic set_commit(input int port, input int s, input gy_txk_e kind,
                            input int unsigned seq, input int len, input bit sequenced = 1'b0);
    txspec_commit[port]           = '0;
    txspec_commit[port].valid     = 1'b1;
    txspec_commit[port].commit    = 1'b1;
    txspec_commit[port].port      = gy_port_t'(port);
    txspec_commit[port].session   = gy_sess_t'(s);
    txspec_commit[port].kind      = kind;
    txspec_commit[port].seq       = seq;
    txspec_commit[port].len       = gy_len_t'(len);
    txspec_commit[port].syn       = (kind == GY_TXK_SYN);
    txspec_commit[port].fin       = (kind == GY_TXK_FIN);
    txspec_commit[port].sequenced = sequenced;
  endtask

  task automatic commit(input int port, input int s, input gy_txk_e kind, input int unsigned seq,
                        input int len, input bit sequenced = 1'b0);
    @(negedge clk);
    set_commit(port, s, kind, seq, len, sequenced);
    end_pulse();
  endtask

  task automatic set_seg(input int port, input int s, input bit syn, input bit ack_flag,
                         input bit fin, input bit rst, input int unsigned seq,
                         input int unsigned ack_num, input int window, input int pay_len = 0,
                         input int mss = -1, input int wscale = -1);
    tcprx_session_seg[port]              = '0;
    tcprx_session_seg[port].valid        = 1'b1;
    tcprx_session_seg[port].port         = gy_port_t'(port);
    tcprx_session_seg[port].session      = gy_sess_t'(s);
    tcprx_session_seg[port].syn          = syn;
    tcprx_session_seg[port].ack          = ack_flag;
    tcprx_session_seg[port].fin          = fin;
    tcprx_session_seg[port].rst          = rst;
    tcprx_session_seg[port].seq          = seq;
    tcprx_session_seg[port].ack_num      = ack_num;
    tcprx_session_seg[port].window       = 16'(window);
    tcprx_session_seg[port].pay_len      = gy_len_t'(pay_len);
    tcprx_session_seg[port].acc_len      = gy_len_t'(pay_len);
    tcprx_session_seg[port].in_window    = 1'b1;
    tcprx_session_seg[port].mss_valid    = (mss >= 0);
    tcprx_session_seg[port].mss          = 16'((mss >= 0) ? mss : 0);
    tcprx_session_seg[port].wscale_valid = (wscale >= 0);
    tcprx_session_seg[port].wscale       = 4'((wscale >= 0) ? wscale : 0);
  endtask

  task automatic ack_seg(input int port, input int s, input int unsigned seq,
                         input int unsigned ack_num, input int window, input int pay_len = 0);
    @(negedge clk);
    set_seg(port, s, 1'b0, 1'b1, 1'b0, 1'b0, seq, ack_num, window, pay_len);
    end_pulse();
  endtask

  task automatic set_frame(input int port, input int s, input int seq_count, input bit activity,
                           input bit frame_err);
    frame_session_commit[port]           = '0;
    frame_session_commit[port].valid     = 1'b1;
    frame_session_commit[port].session   = gy_sess_t'(s);
    frame_session_commit[port].activity  = activity;
    frame_session_commit[port].seq_count = 8'(seq_count);
    frame_session_commit[port].frame_err = frame_err;
  endtask

  task automatic frame(input int port, input int s, input int seq_count, input bit activity = 1'b1,
                       input bit frame_err = 1'b0);
    @(negedge clk);
    set_frame(port, s, seq_count, activity, frame_err);
    end_pulse();
  endtask

  task automatic record(input int port, input int s, input gy_vrec_e kind, input int unsigned vseq);
    @(negedge clk);
    frame_session_rec_valid[port]   = 1'b1;
    frame_session_rec[port]         = '0;
    frame_session_rec[port].session = gy_sess_t'(s);
    frame_session_rec[port].kind    = kind;
    frame_session_rec[port].vseq    = vseq;
    do @(posedge clk); while (!session_frame_rec_ready[port]);
    @(negedge clk);
    frame_session_rec_valid[port] = 1'b0;
  endtask

  task automatic sweep_done(input int s);
    @(negedge clk);
    ordtab_session_sweep_done_valid   = 1'b1;
    ordtab_session_sweep_done_session = gy_sess_t'(s);
    end_pulse();
  endtask

  // ---- Observation helpers ---------------------------------------------------------

  function automatic bit req_is(input int s, input gy_txk_e kind);
    return session_txsched_req_valid[s] && (session_txsched_req_kind[s] == kind);
  endfunction

  task automatic wait_req(input int s, input gy_txk_e kind, input int limit, output int waited);
    waited = 0;
    while (!req_is(
        s, kind
    ) && (waited < limit)) begin
      tick();
      waited++;
    end
    check(req_is(s, kind), $sformatf(
          "session %0d requests %s within %0d cycles", s, kind.name(), limit));
  endtask

  task automatic check_hot(input int s, input gy_tcp_state_e tcp, input gy_ven_state_e ven,
                           input bit arm_ok, input string where);
    check(session_hot[s].tcp_state == tcp, $sformatf(
          "%s: TCP state %s, expected %s", where, session_hot[s].tcp_state.name(), tcp.name()));
    check(session_hot[s].ven_state == ven, $sformatf(
          "%s: venue state %s, expected %s", where, session_hot[s].ven_state.name(), ven.name()));
    check(session_hot[s].arm_ok == arm_ok, $sformatf(
          "%s: arm_ok %0b, expected %0b", where, session_hot[s].arm_ok, arm_ok));
  endtask

  task automatic check_seq(input int s, RefSession r, input string where);
    check_eq(session_hot[s].snd_una, r.una, {where, ": SND.UNA"});
    check_eq(session_hot[s].snd_nxt, r.nxt, {where, ": SND.NXT"});
    check_eq(session_hot[s].send_limit, r.limit(), {where, ": send limit"});
  endtask

  function automatic bit freed_to(input int s, input int unsigned value);
    foreach (free_log[i]) begin
      if ((int'(free_log[i].session) == s) && (free_log[i].value == value)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---- Common sequences ------------------------------------------------------------
  // Open with a SYN-ACK carrying MSS 1460 and window scale 2, log in and finish
  // the lost-order sweep. The session is LIVE with SND.UNA at ISS + 16.

  int unsigned peer_seq   [SESSIONS];
  int          timed_cycle[SESSIONS];
  int          rtt_samples[SESSIONS] [$];

  // RFC 6298 in real arithmetic, with the configured minimum
  function automatic real rto_of(input int samples[$], input real rto_min_us);
    real srtt;
    real rttvar;
    real rto;
    foreach (samples[i]) begin
      if (i == 0) begin
        srtt   = samples[i];
        rttvar = samples[i] / 2.0;
      end else begin
        rttvar = 0.75 * rttvar + 0.25 * ((srtt > samples[i]) ? srtt - samples[i] : samples[i] - srtt);
        srtt = 0.875 * srtt + 0.125 * samples[i];
      end
    end
    rto = srtt + 4.0 * rttvar;
    return (rto < rto_min_us) ? rto_min_us : rto;
  endfunction

  task automatic bring_up(input int s, input int port, input int unsigned iss, RefSession r,
                          input int hb_ms = 0, input int sil_ms = 0, input int retry = 3,
                          input int window = 1000, input int unsigned login_vseq = 1,
                          input int rc_first = 0, input int rc_max = 0, input int ka_ms = 0,
                          input int fw2_ms = 1000, input int tw_ms = 1000);
    int waited;
    configure(s, port, iss, hb_ms, sil_ms, 1, retry, rc_first, rc_max, ka_ms, fw2_ms, tw_ms);
    command(s, GY_SCMD_OPEN);
    r.open(iss);
    wait_req(s, GY_TXK_SYN, 40, waited);
    check_hot(s, GY_TCP_SYN_SENT, GY_VEN_IDLE, 1'b0, "after open");
    check_seq(s, r, "after open");

    commit(port, s, GY_TXK_SYN, iss, 0);
    r.commit(iss, 0, 1'b1, 1'b0);
    timed_cycle[s] = cycle;
    settle();
    check(!session_txsched_req_valid[s], "SYN request cleared by its commit");
    check_eq(session_hot[s].snd_nxt, iss + 1, "SND.NXT after the SYN");

    peer_seq[s] = 32'h7000_0000 + 32'(s);
    @(negedge clk);
    set_seg(port, s, 1'b1, 1'b1, 1'b0, 1'b0, peer_seq[s], iss + 1, window, 0, 1460, 2);
    end_pulse();
    rtt_samples[s].push_back(cycle - timed_cycle[s]);
    r.synack(peer_seq[s], iss + 1, window, 1460, 2);
    peer_seq[s] += 1;
    wait_req(s, GY_TXK_LOGIN, 40, waited);
    tick(2);
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_IDLE, 1'b0, "after SYN-ACK");
    check_seq(s, r, "after SYN-ACK");
    check(freed_to(s, iss + 1), "ring freed to ISS + 1 at the SYN-ACK");

    commit(port, s, GY_TXK_LOGIN, iss + 1, GY_VLEN_LOGIN);
    r.commit(iss + 1, GY_VLEN_LOGIN, 1'b0, 1'b0);
    timed_cycle[s] = cycle;
    settle();
    check(!session_txsched_req_valid[s], "LOGIN request cleared by its commit");
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LOGIN_SENT, 1'b0, "after LOGIN commit");

    sweep_log.delete();
    record(port, s, GY_VREC_LOGIN_ACCEPT, login_vseq);
    settle();
    r.out_vseq = login_vseq;
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_SWEEP, 1'b0, "after LOGIN_ACCEPT");
    check_eq(session_hot[s].out_vseq, login_vseq, "out_vseq from LOGIN_ACCEPT");
    check(sweep_log.size() == 1, "one sweep pulse");
    if (sweep_log.size() == 1) begin
      check_eq(int'(sweep_log[0].session), s, "sweep session");
      check_eq(sweep_log[0].value, login_vseq, "sweep vseq");
    end

    // No arm is accepted until the sweep is done
    tick(20);
    check(!session_hot[s].arm_ok, "arm_ok low while the sweep runs");
    sweep_done(s);
    settle();
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LIVE, 1'b1, "after sweep done");

    ack_seg(port, s, peer_seq[s], iss + 1 + GY_VLEN_LOGIN, window);
    rtt_samples[s].push_back(cycle - timed_cycle[s]);
    void'(r.ack(peer_seq[s], iss + 1 + GY_VLEN_LOGIN, window, 0));
    settle();
    check_seq(s, r, "after LOGIN acknowledged");
  endtask

  // ---- Tests -------------------------------------------------------------------------

  task automatic test_open();
    RefSession r = new();
    bring_up(3 % SESSIONS, 0, 32'd1000, r);
    check(event_count >= 5, "state changes reported to the CSR");
  endtask

  task automatic test_ack_window();
    RefSession r = new();
    int s = 1;
    int unsigned base;
    bring_up(s, 0, 32'h0001_0000, r);
    base = r.nxt;

    // Four orders, sequenced
    for (int i = 0; i < 4; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    end
    settle();
    check_seq(s, r, "after four orders");
    check_eq(session_hot[s].out_vseq, r.out_vseq + 4, "out_vseq after four sequenced orders");

    // Partial ACK with a larger window, scaled by 4
    free_log.delete();
    ack_seg(0, s, peer_seq[s], base + 82, 3000);
    void'(r.ack(peer_seq[s], base + 82, 3000, 0));
    settle();
    check_seq(s, r, "after a partial ACK");
    check(freed_to(s, base + 82), "ring freed to the new SND.UNA");

    // An older segment does not shrink the window
    ack_seg(0, s, peer_seq[s] - 5, base + 82, 10);
    void'(r.ack(peer_seq[s] - 5, base + 82, 10, 0));
    settle();
    check_seq(s, r, "after a stale window");
    check_eq(r.wnd, 12000, "reference kept the window");

    // Window shrinks below cwnd with a newer segment
    peer_seq[s] += 100;
    ack_seg(0, s, peer_seq[s], base + 164, 50, 100);
    void'(r.ack(peer_seq[s], base + 164, 50, 100));
    settle();
    check_seq(s, r, "after a window of 200");
    check_eq(r.limit(), r.una + 200, "reference limit is the peer window");

    // An ACK above SND.NXT is ignored
    ack_seg(0, s, peer_seq[s], r.nxt + 10, 3000);
    settle();
    check_seq(s, r, "after an ACK above SND.NXT");
  endtask

  task automatic test_dupack();
    RefSession r = new();
    int s = 2;
    int unsigned una;
    bit third;
    bring_up(s, 0, 32'h0002_0000, r, 0, 0, 3, 1000);
    una = r.una;
    for (int i = 0; i < 3; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    end
    settle();
    rtx_log.delete();
    for (int i = 0; i < 3; i++) begin
      ack_seg(0, s, peer_seq[s], una, 1000);
      third = r.ack(peer_seq[s], una, 1000, 0);
      settle();
      if (i < 2) begin
        check(rtx_log.size() == 0, $sformatf("no retransmission after %0d duplicates", i + 1));
      end
    end
    check(third, "reference saw the third duplicate");
    check(rtx_log.size() == 1, "one retransmit command after the third duplicate");
    if (rtx_log.size() >= 1) begin
      check_eq(rtx_log[0].start, una, "retransmit start is SND.UNA");
      check_eq(rtx_log[0].stop, r.nxt, "retransmit stop is min(SND.NXT, SND.UNA + SMSS)");
    end
    check_seq(s, r, "in fast recovery");
    check(session_hot[s].arm_ok, "fast recovery keeps arms open");

    // A fourth duplicate inflates the window
    ack_seg(0, s, peer_seq[s], una, 1000);
    void'(r.ack(peer_seq[s], una, 1000, 0));
    settle();
    check_seq(s, r, "after a fourth duplicate");
    check(rtx_log.size() == 1, "no second retransmission");

    // The ACK of everything deflates to ssthresh
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    settle();
    check_seq(s, r, "after fast recovery");
    check_eq(r.cwnd, r.ssthresh, "reference deflated");

    // Congestion avoidance by byte counting, ACKs in consecutive cycles
    for (int round = 0; round < 6; round++) begin
      int unsigned base;
      base = r.nxt;
      for (int i = 0; i < 12; i++) begin
        commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
        r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      end
      settle();
      for (int i = 1; i <= 12; i++) begin
        @(negedge clk);
        set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[s], base + i * GY_VLEN_NEW_ORDER, 1000);
        void'(r.ack(peer_seq[s], base + i * GY_VLEN_NEW_ORDER, 1000, 0));
      end
      end_pulse();
      settle();
      check_seq(s, r, $sformatf("congestion avoidance round %0d", round));
    end
    check(r.cwnd > r.ssthresh, "reference grew past ssthresh");
    check(r.cwnd < int'(r.wnd), "reference window stays below the peer window");
  endtask

  task automatic test_rto();
    RefSession r = new();
    int s = 4;
    int unsigned una;
    int sent_cycle;
    int first_gap;
    int second_gap;
    bring_up(s, 0, 32'h0004_0000, r, 0, 0, 2, 1000);
    una = r.una;

    // RTT samples so far are a few tens of microseconds, so RTO is the 1 ms floor
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    sent_cycle = cycle;
    rtx_log.delete();
    while ((rtx_log.size() == 0) && (cycle - sent_cycle < 3 * RtoFloorUs)) tick();
    check(rtx_log.size() == 1, "retransmit command after the RTO");
    if (rtx_log.size() == 1) begin
      first_gap = rtx_log[0].cycle - sent_cycle;
      check((first_gap >= RtoFloorUs) && (first_gap <= RtoFloorUs + TimerSlack), $sformatf(
            "first RTO after %0d us, expected %0d", first_gap, RtoFloorUs));
      r.timeout();
      check_eq(rtx_log[0].start, una, "RTO retransmit start");
      check_eq(rtx_log[0].stop, una + GY_VLEN_NEW_ORDER, "RTO retransmit stop");
    end
    tick(4);
    check(!session_hot[s].arm_ok, "arms refused in RTO recovery");
    check_eq(session_hot[s].send_limit, r.limit(), "send limit after the RTO");

    // Second expiry after the doubled RTO
    while ((rtx_log.size() < 2) && (cycle - sent_cycle < 6 * RtoFloorUs)) tick();
    check(rtx_log.size() == 2, "second retransmit command after backoff");
    if (rtx_log.size() == 2) begin
      second_gap = rtx_log[1].cycle - rtx_log[0].cycle;
      check(
          (second_gap >= 2 * RtoFloorUs - TimerSlack) && (second_gap <= 2 * RtoFloorUs + TimerSlack),
          $sformatf("second RTO after %0d us, expected %0d", second_gap, 2 * RtoFloorUs));
    end
    r.timeout();

    // The ACK of the recovery point opens arms again
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    settle();
    check(session_hot[s].arm_ok, "arms accepted once SND.UNA passes the recovery point");
    check_seq(s, r, "after recovery");

    // Retry limit 2: the third expiry without progress resets with RST
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    tcprx_reset_log.delete();
    sent_cycle = cycle;
    while ((session_hot[s].tcp_state != GY_TCP_CLOSED) && (cycle - sent_cycle < 40000)) tick();
    tick(2);
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "retry limit closes the session");
    check(req_is(s, GY_TXK_RST), "retry limit requests RST");
    check(tcprx_reset_log.size() == 1, "gy_tcprx reset at the close");
    check_eq(session_hot[s].snd_una, r.nxt, "ring freed to SND.NXT at the close");
  endtask

  task automatic test_rto_recovery();
    RefSession   r = new();
    int          s = 6 % SESSIONS;
    int          sent_cycle;
    int unsigned want_start       [$];
    int unsigned want_stop        [$];
    int unsigned una0;
    int unsigned start;
    int unsigned stop;
    bring_up(s, 0, 32'h0009_0000, r, 0, 0, 3, 1000);
    una0 = r.una;
    for (int i = 0; i < 20; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    end
    sent_cycle = cycle;
    rtx_log.delete();
    while ((rtx_log.size() == 0) && (cycle - sent_cycle < 3 * RtoFloorUs)) tick();
    r.timeout();
    check(rtx_log.size() == 1, "retransmit command after the RTO");
    if (rtx_log.size() == 1) begin
      check_eq(rtx_log[0].start, una0, "first retransmission start");
      check_eq(rtx_log[0].stop, una0 + Smss, "first retransmission is one SMSS");
    end
    tick(4);
    check_eq(session_hot[s].send_limit, r.limit(), "loss window");

    // Partial ACKs in consecutive cycles, each opening more of the window
    rtx_log.delete();
    // ACK i follows ACK i - 1 by 1 + i % 5 cycles, so that every forwarding
    // distance of the pipeline is used
    for (int i = 1; i <= 16; i++) begin
      @(negedge clk);
      set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[s], una0 + i * GY_VLEN_NEW_ORDER, 1000);
      void'(r.ack(peer_seq[s], una0 + i * GY_VLEN_NEW_ORDER, 1000, 0));
      if (r.recovery_step(start, stop)) begin
        want_start.push_back(start);
        want_stop.push_back(stop);
      end
      if (i % 5 != 0) begin
        @(negedge clk);
        tcprx_session_seg = '0;
        tick(i % 5 - 1);
      end
    end
    end_pulse();
    settle();
    check(want_start.size() >= 4, "reference expects several retransmissions");
    check_eq(rtx_log.size(), want_start.size(), "retransmit commands during recovery");
    for (int k = 0; (k < rtx_log.size()) && (k < want_start.size()); k++) begin
      check_eq(rtx_log[k].start, want_start[k], $sformatf("retransmission %0d start", k));
      check_eq(rtx_log[k].stop, want_stop[k], $sformatf("retransmission %0d stop", k));
    end
    check(!session_hot[s].arm_ok, "arms refused until the recovery point");
    check_seq(s, r, "during recovery");

    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    settle();
    check(session_hot[s].arm_ok, "arms accepted after the recovery point");
    check_seq(s, r, "after recovery");
  endtask

  // RTO from SRTT and RTTVAR, with samples timed back to back
  task automatic test_rtt();
    RefSession r = new();
    int        s = 5 % SESSIONS;
    int        sent_cycle;
    int        gap;
    real       want;
    bring_up(s, 0, 32'h000A_0000, r, 0, 0, 7, 1000);

    // Four samples of 900 us, each below the RTO in force when it is taken
    for (int k = 0; k < 4; k++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      timed_cycle[s] = cycle;
      tick(898);
      ack_seg(0, s, peer_seq[s], r.nxt, 1000);
      rtt_samples[s].push_back(cycle - timed_cycle[s]);
      void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    end

    // Commit, ACK, commit, ACK in consecutive cycles: samples of one cycle
    // that meet in the pipeline two stages apart
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      tcprx_session_seg = '0;
      set_commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      timed_cycle[s] = cycle;
      @(negedge clk);
      txspec_commit = '0;
      set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[s], r.nxt, 1000);
      rtt_samples[s].push_back(cycle - timed_cycle[s]);
      void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    end

    end_pulse();
    settle();

    // A long sample with a commit in the very next cycle, then a short
    // sample. The commit must carry the long sample's SRTT to the RAM.
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    timed_cycle[s] = cycle;
    tick(898);
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[s], r.nxt, 1000);
    rtt_samples[s].push_back(cycle - timed_cycle[s]);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    @(negedge clk);
    tcprx_session_seg = '0;
    set_commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    timed_cycle[s] = cycle;
    end_pulse();
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    rtt_samples[s].push_back(cycle - timed_cycle[s]);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    settle();

    want = rto_of(rtt_samples[s], real'(RtoFloorUs));
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    sent_cycle = cycle;
    rtx_log.delete();
    while ((rtx_log.size() == 0) && (cycle - sent_cycle < 30000)) tick();
    check(rtx_log.size() == 1, "retransmission after the RTO");
    if (rtx_log.size() == 1) begin
      gap = rtx_log[0].cycle - sent_cycle;
      check((real'(gap) >= want - 16.0) && (real'(gap) <= want + real'(TimerSlack) + 16.0),
            $sformatf("RTO after %0d us, expected %0.1f", gap, want));
    end
    check(want > 1.5 * RtoFloorUs, "the RTO is above the configured minimum");

    // Karn: the ACK of the retransmission gives no sample, and the doubled RTO stays
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    void'(r.ack(peer_seq[s], r.nxt, 1000, 0));
    settle();
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    sent_cycle = cycle;
    rtx_log.delete();
    while ((rtx_log.size() == 0) && (cycle - sent_cycle < 60000)) tick();
    check(rtx_log.size() == 1, "retransmission after the backed-off RTO");
    if (rtx_log.size() == 1) begin
      gap = rtx_log[0].cycle - sent_cycle;
      check(
          (real'(gap) >= 2.0 * want - 32.0) && (real'(gap) <= 2.0 * want + real'(TimerSlack) + 32.0),
          $sformatf("backed-off RTO after %0d us, expected %0.1f", gap, 2.0 * want));
    end
  endtask

  task automatic test_heartbeat();
    RefSession r = new();
    int s = 5 % SESSIONS;
    int start;
    int gap;
    int waited;
    bring_up(s, 0, 32'h0005_0000, r, 50, 0, 3, 1000);

    // Heartbeat interval 50 ms measured from the LOGIN_ACCEPT
    start = cycle;
    wait_req(s, GY_TXK_HEARTBEAT, 100 * MsCycles, waited);
    gap = cycle - start;
    check(gap <= 50 * MsCycles + TimerSlack, $sformatf("heartbeat after %0d cycles", gap));

    commit(0, s, GY_TXK_HEARTBEAT, r.nxt, GY_VLEN_HEARTBEAT);
    r.commit(r.nxt, GY_VLEN_HEARTBEAT, 1'b0, 1'b0);
    start = cycle;
    settle();
    check(!session_txsched_req_valid[s], "HEARTBEAT request cleared by its commit");

    // An order half-way through restarts the interval
    tick(25 * MsCycles);
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    start = cycle;
    tick(45 * MsCycles);
    check(!session_txsched_req_valid[s], "no heartbeat within the interval after an order");
    wait_req(s, GY_TXK_HEARTBEAT, 10 * MsCycles + TimerSlack, waited);
    gap = cycle - start;
    check((gap >= 49 * MsCycles) && (gap <= 50 * MsCycles + TimerSlack), $sformatf(
          "heartbeat %0d cycles after the order, expected %0d", gap, 50 * MsCycles));
  endtask

  task automatic test_close();
    RefSession r = new();
    int s = 6 % SESSIONS;
    int waited;
    int unsigned fin_seq;
    bring_up(s, 0, 32'h0006_0000, r);

    command(s, GY_SCMD_CLOSE);
    wait_req(s, GY_TXK_LOGOUT, 40, waited);
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LOGOUT_SENT, 1'b0, "after CLOSE");

    commit(0, s, GY_TXK_LOGOUT, r.nxt, GY_VLEN_LOGOUT);
    r.commit(r.nxt, GY_VLEN_LOGOUT, 1'b0, 1'b0);
    wait_req(s, GY_TXK_FIN, 40, waited);

    fin_seq = r.nxt;
    commit(0, s, GY_TXK_FIN, fin_seq, 0);
    r.commit(fin_seq, 0, 1'b0, 1'b1);
    settle();
    check(!session_txsched_req_valid[s], "FIN request cleared by its commit");
    check_hot(s, GY_TCP_FIN_WAIT_1, GY_VEN_LOGOUT_SENT, 1'b0, "after FIN commit");
    check_eq(session_hot[s].snd_nxt, fin_seq + 1, "FIN takes one sequence number");

    ack_seg(0, s, peer_seq[s], fin_seq + 1, 1000);
    void'(r.ack(peer_seq[s], fin_seq + 1, 1000, 0));
    settle();
    check_hot(s, GY_TCP_FIN_WAIT_2, GY_VEN_LOGOUT_SENT, 1'b0, "after the FIN is acknowledged");

    tcprx_reset_log.delete();
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], fin_seq + 1, 1000);
    end_pulse();
    settle();
    check_hot(s, GY_TCP_TIME_WAIT, GY_VEN_LOGOUT_SENT, 1'b0, "after the peer FIN");

    tick((TimeWaitMs - 10) * MsCycles);
    check(session_hot[s].tcp_state == GY_TCP_TIME_WAIT, "TIME-WAIT held for its time");
    tick(10 * MsCycles + TimerSlack);
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after TIME-WAIT");
    check(tcprx_reset_log.size() == 1, "gy_tcprx reset at the close");
    check(!session_txsched_req_valid[s], "graceful close sends no RST");
  endtask

  task automatic test_passive_close();
    RefSession r = new();
    int s = 7 % SESSIONS;
    int waited;
    int unsigned fin_seq;
    bring_up(s, 0, 32'h0007_0000, r);

    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], r.nxt, 1000);
    end_pulse();
    wait_req(s, GY_TXK_FIN, 40, waited);
    check_hot(s, GY_TCP_CLOSE_WAIT, GY_VEN_IDLE, 1'b0, "after the peer FIN");

    fin_seq = r.nxt;
    commit(0, s, GY_TXK_FIN, fin_seq, 0);
    settle();
    check_hot(s, GY_TCP_LAST_ACK, GY_VEN_IDLE, 1'b0, "after our FIN");
    ack_seg(0, s, peer_seq[s] + 1, fin_seq + 1, 1000);
    settle();
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after the last ACK");
  endtask

  task automatic test_reset();
    RefSession r = new();
    int s = 0;
    int waited;
    bring_up(s, 0, 32'h0008_0000, r);
    for (int i = 0; i < 2; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    end
    settle();
    free_log.delete();
    tcprx_reset_log.delete();
    command(s, GY_SCMD_RESET);
    wait_req(s, GY_TXK_RST, 40, waited);
    tick(2);
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after RESET");
    check(freed_to(s, r.nxt), "ring freed to SND.NXT");
    check(tcprx_reset_log.size() == 1, "gy_tcprx reset pulse");
    if (tcprx_reset_log.size() == 1) check_eq(tcprx_reset_log[0], s, "gy_tcprx reset session");

    // An open while the RST waits is held until the RST has gone
    command(s, GY_SCMD_OPEN);
    tick(100);
    check(req_is(s, GY_TXK_RST), "RST still requested");
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "open held while the RST waits");
    commit(0, s, GY_TXK_RST, r.nxt, 0);
    wait_req(s, GY_TXK_SYN, 200, waited);
    check_eq(session_hot[s].snd_nxt, 32'h0008_0000, "SND.NXT back at ISS for the new connection");

    // A peer RST in window closes without an RST of our own
    commit(0, s, GY_TXK_SYN, 32'h0008_0000, 0);
    @(negedge clk);
    set_seg(0, s, 1'b1, 1'b1, 1'b0, 1'b0, 32'h500, 32'h0008_0001, 1000, 0, 1460, 0);
    end_pulse();
    wait_req(s, GY_TXK_LOGIN, 40, waited);
    tcprx_reset_log.delete();
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b1, 32'h501, 32'h0008_0001, 1000);
    end_pulse();
    settle();
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after a peer RST");
    check(!session_txsched_req_valid[s], "a peer RST is not answered with RST");
    check(tcprx_reset_log.size() == 1, "gy_tcprx reset after a peer RST");
  endtask

  // Back-to-back and interleaved events of one session, checked against the
  // reference after each burst.
  task automatic test_b2b();
    RefSession ra = new();
    RefSession rb = new();
    int a = 1;
    int b = 2;
    int unsigned acked_a;
    int unsigned in_a;
    int unsigned in_b;
    int unsigned out_a;
    int unsigned out_b;
    bring_up(a, 0, 32'h0010_0000, ra, 0, 0, 3, 8000);
    bring_up(b, PORTS - 1, 32'h0020_0000, rb, 0, 0, 3, 8000);
    in_a  = session_hot[a].in_vseq;
    in_b  = session_hot[b].in_vseq;
    out_a = session_hot[a].out_vseq;
    out_b = session_hot[b].out_vseq;

    for (int burst = 0; burst < 40; burst++) begin
      int unsigned ack_to;
      ack_to = ra.una + ((ra.nxt - ra.una) / 2);

      // Every queue of both ports at once, most of them for session a
      @(negedge clk);
      set_commit(0, a, GY_TXK_ORDER, ra.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      ra.commit(ra.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      out_a++;
      // One payload byte, so that arrival order cannot make it a duplicate ACK
      set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], ack_to, 8000, 1);
      void'(ra.ack(peer_seq[a], ack_to, 8000, 1));
      set_frame(0, a, burst % 4, 1'b1, 1'b0);
      in_a += burst % 4;
      if (PORTS > 1) begin
        set_commit(1, a, GY_TXK_ORDER, ra.nxt, GY_VLEN_CANCEL, 1'b1);
        ra.commit(ra.nxt, GY_VLEN_CANCEL, 1'b0, 1'b0);
        out_a++;
        set_frame(1, (burst % 2) ? a : b, 3, 1'b1, 1'b0);
        if (burst % 2) in_a += 3;
        else in_b += 3;
        set_seg(1, b, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[b], rb.nxt, 8000, 1);
        void'(rb.ack(peer_seq[b], rb.nxt, 8000, 1));
      end
      end_pulse();

      // Then a, b, a spaced by one cycle each
      commit(0, b, GY_TXK_ORDER, rb.nxt, GY_VLEN_REPLACE, 1'b1);
      rb.commit(rb.nxt, GY_VLEN_REPLACE, 1'b0, 1'b0);
      out_b++;
      acked_a = ra.nxt;
      ack_seg(0, a, peer_seq[a], acked_a, 8000);
      void'(ra.ack(peer_seq[a], acked_a, 8000, 0));
      frame(0, b, 1);
      in_b += 1;
      frame(0, a, 2);
      in_a += 2;
      // Consecutive ACKs of session a, on both ports where there are two
      if (burst % 4 == 3) begin
        int unsigned target;
        for (int i = 0; i < 4; i++) begin
          commit(0, a, GY_TXK_ORDER, ra.nxt, GY_VLEN_NEW_ORDER, 1'b1);
          ra.commit(ra.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
          out_a++;
        end
        settle();
        target = ra.una;
        for (int i = 0; i < 4; i++) begin
          @(negedge clk);
          target += 20;
          set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 8000, 1);
          void'(ra.ack(peer_seq[a], target, 8000, 1));
          if (PORTS > 1) begin
            target += 20;
            set_seg(1, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 8000, 1);
            void'(ra.ack(peer_seq[a], target, 8000, 1));
          end
        end
        end_pulse();
      end

      if (burst % 5 == 4) begin
        settle();
        check_seq(a, ra, $sformatf("session a after burst %0d", burst));
        check_seq(b, rb, $sformatf("session b after burst %0d", burst));
        check_eq(session_hot[a].in_vseq, in_a, "session a in_vseq");
        check_eq(session_hot[b].in_vseq, in_b, "session b in_vseq");
        check_eq(session_hot[a].out_vseq, out_a, "session a out_vseq");
        check_eq(session_hot[b].out_vseq, out_b, "session b out_vseq");
      end
    end
  endtask

  // Counterexample 7.4 of the pipeline model: A, B, A in consecutive cycles,
  // then A, idle, A, then A, A, A
  task automatic test_aba();
    RefSession   ra = new();
    RefSession   rb = new();
    int          a = 1;
    int          b = 2;
    int unsigned target;
    bring_up(a, 0, 32'h0050_0000, ra, 0, 0, 3, 2000);
    bring_up(b, 0, 32'h0060_0000, rb, 0, 0, 3, 2000);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 9; i++) begin
        commit(0, a, GY_TXK_ORDER, ra.nxt, GY_VLEN_NEW_ORDER, 1'b1);
        ra.commit(ra.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      end
      settle();
      target = ra.una;

      // A, B, A
      @(negedge clk);
      target += 41;
      set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 2000);
      void'(ra.ack(peer_seq[a], target, 2000, 0));
      @(negedge clk);
      tcprx_session_seg = '0;
      set_commit(0, b, GY_TXK_ORDER, rb.nxt, GY_VLEN_CANCEL, 1'b1);
      rb.commit(rb.nxt, GY_VLEN_CANCEL, 1'b0, 1'b0);
      @(negedge clk);
      txspec_commit = '0;
      target += 41;
      set_seg(PORTS - 1, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 2000);
      void'(ra.ack(peer_seq[a], target, 2000, 0));
      end_pulse();
      settle();
      check_seq(a, ra, $sformatf("A, B, A round %0d", round));
      check_seq(b, rb, $sformatf("B in A, B, A round %0d", round));

      // A, idle, A
      @(negedge clk);
      target += 41;
      set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 2000);
      void'(ra.ack(peer_seq[a], target, 2000, 0));
      end_pulse();
      @(negedge clk);
      target += 41;
      set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 2000);
      void'(ra.ack(peer_seq[a], target, 2000, 0));
      end_pulse();
      settle();
      check_seq(a, ra, $sformatf("A, idle, A round %0d", round));

      // A, A, A
      for (int i = 0; i < 3; i++) begin
        @(negedge clk);
        target += 41;
        set_seg(0, a, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[a], target, 2000);
        void'(ra.ack(peer_seq[a], target, 2000, 0));
      end
      end_pulse();
      settle();
      check_seq(a, ra, $sformatf("A, A, A round %0d", round));
      ack_seg(0, b, peer_seq[b], rb.nxt, 2000);
      void'(rb.ack(peer_seq[b], rb.nxt, 2000, 0));
    end
  endtask

  // Counterexamples 7.3 and 7.2 of the sequence model, session side
  task automatic test_zwp();
    RefSession r = new();
    int        s = 4;
    int        waited;
    int        start;
    int        gap;
    bring_up(s, 0, 32'h0070_0000, r, 0, 0, 2, 1000);

    // Everything acknowledged with a closed window
    for (int i = 0; i < 2; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    end
    ack_seg(0, s, peer_seq[s], r.nxt, 0);
    void'(r.ack(peer_seq[s], r.nxt, 0, 0));
    start = cycle;
    settle();
    check_seq(s, r, "window closed");
    check_eq(session_hot[s].send_limit, session_hot[s].snd_una, "send limit at SND.UNA");

    // Probes at the RTO, then at the doubled RTO, without a retry limit
    for (int k = 0; k < 4; k++) begin
      wait_req(s, GY_TXK_ZWP, 40000, waited);
      gap = cycle - start;
      check((gap >= (RtoFloorUs << k) - 40) && (gap <= (RtoFloorUs << k) + TimerSlack), $sformatf(
            "probe %0d after %0d us, expected %0d", k, gap, RtoFloorUs << k));
      commit(0, s, GY_TXK_ZWP, r.una - 1, 0);
      start = cycle;
      settle();
      check(!session_txsched_req_valid[s], "ZWP request cleared by its commit");
      if (k == 1) begin
        // The venue answers with the window still closed
        ack_seg(0, s, peer_seq[s], r.nxt, 0);
        void'(r.ack(peer_seq[s], r.nxt, 0, 0));
      end
    end
    check(session_hot[s].tcp_state == GY_TCP_ESTABLISHED, "probing never resets the session");

    // The window opens
    ack_seg(0, s, peer_seq[s], r.nxt, 500);
    void'(r.ack(peer_seq[s], r.nxt, 500, 0));
    settle();
    check_seq(s, r, "window open");
    tick(3000);
    check(!session_txsched_req_valid[s], "no probe once the window is open");

    // Window closes with data outstanding, the RTO sends a probe and no
    // retransmission, and the window update resumes the retransmission
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    peer_seq[s] += 1;
    ack_seg(0, s, peer_seq[s], r.una, 0, 1);
    void'(r.ack(peer_seq[s], r.una, 0, 1));
    rtx_log.delete();
    wait_req(s, GY_TXK_ZWP, 3 * RtoFloorUs, waited);
    settle();
    check(rtx_log.size() == 0, "no retransmission into a closed window");
    commit(0, s, GY_TXK_ZWP, r.una - 1, 0);
    peer_seq[s] += 1;
    ack_seg(0, s, peer_seq[s], r.una, 500, 1);
    void'(r.ack(peer_seq[s], r.una, 500, 1));
    r.timeout();
    settle();
    check(rtx_log.size() == 1, "retransmission when the window opens");
    if (rtx_log.size() == 1) begin
      check_eq(rtx_log[0].start, r.una, "retransmission start");
      check_eq(rtx_log[0].stop, r.nxt, "retransmission stop");
    end
  endtask

  // Idle keepalive: nothing received for twice the heartbeat interval
  task automatic test_keepalive();
    RefSession r = new();
    int        s = 5 % SESSIONS;
    int        start;
    int        gap;
    bring_up(s, 0, 32'h0080_0000, r, 20, 0, 2, 1000);

    // A segment half-way restarts the idle time and the probe count
    tick(60 * MsCycles);
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    start = cycle;
    while ((session_hot[s].tcp_state == GY_TCP_ESTABLISHED) && (cycle - start < 400 * MsCycles))
      tick();
    gap = cycle - start;
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "keepalive limit closes the session");
    check((gap >= 3 * 40 * MsCycles - 8) && (gap <= 3 * 40 * MsCycles + 3 * TimerSlack), $sformatf(
          "closed %0d cycles after the last segment, expected %0d", gap, 3 * 40 * MsCycles));
    check(req_is(s, GY_TXK_RST), "keepalive limit sends RST");
  endtask

  // A heartbeat that the closed window holds back is not offered, so the
  // keepalive and the probe below it go out. Keepalive and probe requests
  // whose condition has lapsed are withdrawn.
  task automatic test_zwp_held();
    RefSession r = new();
    RefSession q = new();
    int        s = 3 % SESSIONS;
    int        t = 7 % SESSIONS;
    int        waited;
    int        start;
    bring_up(s, 0, 32'h00A0_0000, r, 100, 0, 3, 1000);

    // Window closed with nothing outstanding while the heartbeat falls due
    ack_seg(0, s, peer_seq[s], r.nxt, 0);
    void'(r.ack(peer_seq[s], r.nxt, 0, 0));
    start = cycle;
    settle();
    check_seq(s, r, "window closed");
    tick(100 * MsCycles + TimerSlack);
    check(!session_txsched_req_valid[s], "a heartbeat above the send limit is not offered");

    // Keepalive at twice the heartbeat interval, withdrawn by a segment
    wait_req(s, GY_TXK_KEEPALIVE, 100 * MsCycles + TimerSlack, waited);
    check(cycle - start >= 199 * MsCycles, $sformatf(
          "keepalive %0d cycles after the last segment, expected %0d", cycle - start,
          200 * MsCycles));
    ack_seg(0, s, peer_seq[s], r.nxt, 0);
    void'(r.ack(peer_seq[s], r.nxt, 0, 0));
    settle();
    check(!session_txsched_req_valid[s], "keepalive withdrawn by a received segment");

    // Probe at the persist timer, and its answer opens the window
    wait_req(s, GY_TXK_ZWP, RtoFloorUs + TimerSlack, waited);
    check(cycle - start >= RtoFloorUs - 40, $sformatf(
          "probe %0d us after the window closed, expected %0d", cycle - start, RtoFloorUs));
    commit(0, s, GY_TXK_ZWP, r.una - 1, 0);
    settle();
    check(!session_txsched_req_valid[s], "ZWP request cleared by its commit");
    ack_seg(0, s, peer_seq[s], r.nxt, 500);
    void'(r.ack(peer_seq[s], r.nxt, 500, 0));
    settle();
    check_seq(s, r, "window open");
    check(req_is(s, GY_TXK_HEARTBEAT), "held heartbeat offered once the window opens");
    commit(0, s, GY_TXK_HEARTBEAT, r.nxt, GY_VLEN_HEARTBEAT);
    r.commit(r.nxt, GY_VLEN_HEARTBEAT, 1'b0, 1'b0);
    settle();
    check(!session_txsched_req_valid[s], "HEARTBEAT request cleared by its commit");
    ack_seg(0, s, peer_seq[s], r.nxt, 500);
    void'(r.ack(peer_seq[s], r.nxt, 500, 0));

    // Keepalive of 50 ms with the heartbeat off, withdrawn by new data
    bring_up(t, 0, 32'h00B0_0000, q, 0, 0, 3, 1000, 1, 0, 0, 50);
    wait_req(t, GY_TXK_KEEPALIVE, 50 * MsCycles + TimerSlack, waited);
    commit(0, t, GY_TXK_ORDER, q.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    q.commit(q.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    settle();
    check(!session_txsched_req_valid[t], "keepalive withdrawn while data is outstanding");

    // Probe withdrawn by a window update before it was sent
    ack_seg(0, t, peer_seq[t], q.nxt, 0);
    void'(q.ack(peer_seq[t], q.nxt, 0, 0));
    start = cycle;
    settle();
    while (!req_is(t, GY_TXK_ZWP) && (cycle - start < 2 * RtoFloorUs)) begin
      if (req_is(t, GY_TXK_KEEPALIVE)) begin
        commit(0, t, GY_TXK_KEEPALIVE, q.nxt - 1, 0);
        ack_seg(0, t, peer_seq[t], q.nxt, 0);
        void'(q.ack(peer_seq[t], q.nxt, 0, 0));
        settle();
      end
      tick();
    end
    check(req_is(t, GY_TXK_ZWP), "probe requested with the window closed");
    ack_seg(0, t, peer_seq[t], q.nxt, 500);
    void'(q.ack(peer_seq[t], q.nxt, 500, 0));
    settle();
    check_seq(t, q, "window reopened");
    check(!session_txsched_req_valid[t], "probe withdrawn once the window opens");
  endtask

  // gy_rtx holding its command input: the second command waits and is
  // recomputed from SND.UNA
  task automatic test_rtx_busy();
    RefSession   r = new();
    int          s = 6 % SESSIONS;
    int          start;
    int unsigned una;
    bring_up(s, 0, 32'h0090_0000, r, 0, 0, 5, 1000);
    una = r.una;
    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    rtx_session_cmd_ready = 1'b0;
    rtx_log.delete();
    start = cycle;
    while (!session_rtx_cmd.valid && (cycle - start < 3 * RtoFloorUs)) tick();
    check(session_rtx_cmd.valid, "first command presented");
    check_eq(session_rtx_cmd.start, una, "first command start");
    tick(3 * RtoFloorUs);
    check(session_rtx_cmd.valid && (session_rtx_cmd.start == una), "first command held");
    rtx_session_cmd_ready = 1'b1;
    tick(100);
    check_eq(rtx_log.size(), 2, "held and waiting commands both delivered");
    if (rtx_log.size() == 2) begin
      check_eq(rtx_log[1].start, una, "waiting command restarts at SND.UNA");
      check_eq(rtx_log[1].stop, una + GY_VLEN_NEW_ORDER, "waiting command stop");
    end
    tick(200);
    check_eq(rtx_log.size(), 2, "no further command");
  endtask

  // Venue silence and venue logout
  task automatic test_silence();
    RefSession r = new();
    RefSession q = new();
    int        s = 1;
    int        t = 2;
    int        start;
    int        gap;
    int        waited;

    bring_up(s, 0, 32'h00A0_0000, r, 0, 30, 3, 1000);
    frame(0, s, 2);
    start = cycle;
    wait_req(s, GY_TXK_LOGOUT, 60 * MsCycles, waited);
    gap = cycle - start;
    check((gap >= 29 * MsCycles) && (gap <= 30 * MsCycles + TimerSlack), $sformatf(
          "silence logout after %0d cycles, expected %0d", gap, 30 * MsCycles));
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LOGOUT_SENT, 1'b0, "after the silence timeout");

    // The logout cannot go either, so the FIN follows one interval later
    start = cycle;
    wait_req(s, GY_TXK_FIN, 60 * MsCycles, waited);
    gap = cycle - start;
    check(gap >= 29 * MsCycles, $sformatf("FIN without logout after %0d cycles", gap));

    // Venue logout
    bring_up(t, 0, 32'h00B0_0000, q, 0, 0, 3, 1000);
    record(0, t, GY_VREC_LOGOUT, 0);
    wait_req(t, GY_TXK_FIN, 40, waited);
    check_hot(t, GY_TCP_ESTABLISHED, GY_VEN_IDLE, 1'b0, "after venue logout");
    commit(0, t, GY_TXK_FIN, q.nxt, 0);
    settle();
    check_hot(t, GY_TCP_FIN_WAIT_1, GY_VEN_IDLE, 1'b0, "after FIN");
  endtask

  // Reset in mid-traffic, then a configuration in the first cycle that the
  // unit accepts events again
  task automatic test_reset_traffic();
    RefSession r = new();
    RefSession q = new();
    int        s = 1;
    int        waited;
    bring_up(s, 0, 32'h00C0_0000, r, 10, 20, 3, 1000);
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      set_commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b0, peer_seq[s], r.una, 1000, 1);
      set_frame(0, s, 1, 1'b1, 1'b0);
    end
    clear_inputs();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    @(negedge clk);
    check(!session_init_done, "context clear runs after reset");
    for (int t = 0; t < SESSIONS; t++) begin
      check(session_hot[t].tcp_state == GY_TCP_CLOSED, $sformatf("session %0d CLOSED", t));
      check((session_hot[t].snd_nxt == '0) && (session_hot[t].in_vseq == '0), $sformatf(
            "session %0d fields cleared", t));
    end
    check(session_txsched_req_valid == '0, "no request after reset");
    check(!session_rtx_cmd.valid, "no retransmit command after reset");
    while (!session_init_done) begin
      check(!session_rtx_free.valid && !session_csr_event_valid && !session_tcprx_reset_valid,
            "no pulse while the context is cleared");
      @(negedge clk);
    end
    // First cycle with the clear done
    bring_up(s, 0, 32'h00D0_0000, q);
    check_eq(session_hot[s].in_vseq, 0, "in_vseq cleared by reset");
  endtask

  task automatic test_wrap();
    RefSession r = new();
    int s = 3;
    int unsigned iss;
    bit third;
    iss = 32'hFFFF_FF00;
    bring_up(s, 0, iss, r, 0, 0, 3, 4000);
    for (int i = 0; i < 12; i++) begin
      commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
      r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
      if (i % 3 == 2) begin
        ack_seg(0, s, peer_seq[s], r.nxt - 20, 4000);
        void'(r.ack(peer_seq[s], r.nxt - 20, 4000, 0));
      end
      settle();
      check_seq(s, r, $sformatf("order %0d near the wrap", i));
    end
    check(r.nxt < iss, "the stream crossed 2^32");

    // Duplicate ACKs across the wrap
    rtx_log.delete();
    for (int i = 0; i < 3; i++) begin
      ack_seg(0, s, peer_seq[s], r.una, 4000);
      third = r.ack(peer_seq[s], r.una, 4000, 0);
    end
    settle();
    check(third && (rtx_log.size() == 1), "fast retransmit after the wrap");
    if (rtx_log.size() == 1) begin
      check_eq(rtx_log[0].start, r.una, "retransmit start after the wrap");
      check_eq(rtx_log[0].stop, r.nxt, "retransmit stop after the wrap");
    end
    ack_seg(0, s, peer_seq[s], r.nxt, 4000);
    void'(r.ack(peer_seq[s], r.nxt, 4000, 0));
    settle();
    check_seq(s, r, "after the wrap");
  endtask

  task automatic test_venue_errors();
    RefSession r = new();
    RefSession q = new();
    int s = 1;
    int t = 2;
    int waited;

    // LOGIN_REJECT resets
    configure(s, 0, 32'h0030_0000, 0, 0, 1, 3);
    command(s, GY_SCMD_OPEN);
    r.open(32'h0030_0000);
    wait_req(s, GY_TXK_SYN, 40, waited);
    commit(0, s, GY_TXK_SYN, 32'h0030_0000, 0);
    @(negedge clk);
    set_seg(0, s, 1'b1, 1'b1, 1'b0, 1'b0, 32'h100, 32'h0030_0001, 1000, 0, 536, 0);
    end_pulse();
    wait_req(s, GY_TXK_LOGIN, 40, waited);
    commit(0, s, GY_TXK_LOGIN, 32'h0030_0001, GY_VLEN_LOGIN);
    settle();
    record(0, s, GY_VREC_LOGIN_REJECT, 0);
    wait_req(s, GY_TXK_RST, 40, waited);
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after LOGIN_REJECT");
    commit(0, s, GY_TXK_RST, session_hot[s].snd_nxt, 0);

    // A framing error logs out, then resets
    bring_up(t, 0, 32'h0040_0000, q);
    frame(0, t, 0, 1'b1, 1'b1);
    wait_req(t, GY_TXK_LOGOUT, 40, waited);
    check_hot(t, GY_TCP_ESTABLISHED, GY_VEN_LOGOUT_SENT, 1'b0, "after a framing error");
    commit(0, t, GY_TXK_LOGOUT, q.nxt, GY_VLEN_LOGOUT);
    wait_req(t, GY_TXK_RST, 40, waited);
    check_hot(t, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after the logout of a framing error");
  endtask

  // ---- Reconnect -----------------------------------------------------------------------

  // The next connection's SYN is requested W ms after the loss, from the
  // expected ISS, and the wait bit is set until then
  task automatic expect_reconnect(input int s, input int wait_ms, input int unsigned iss,
                                  input string where);
    int start;
    int gap;
    int waited;
    start = cycle;
    tick(16);
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, {where, ": CLOSED after the loss"});
    check(session_csr_wait[s], {where, ": reconnect wait bit set"});
    wait_req(s, GY_TXK_SYN, (wait_ms + 2) * MsCycles + 2 * TimerSlack, waited);
    gap = cycle - start;
    check((gap >= (wait_ms - 1) * MsCycles) && (gap <= wait_ms * MsCycles + TimerSlack + 16),
          $sformatf("%s: SYN %0d cycles after the loss, expected %0d", where, gap,
                    wait_ms * MsCycles));
    check(!session_csr_wait[s], {where, ": wait bit clear after the open"});
    check_hot(s, GY_TCP_SYN_SENT, GY_VEN_IDLE, 1'b0, where);
    check_eq(session_hot[s].snd_nxt, iss, {where, ": ISS of the new connection"});
  endtask

  // SYN sent and never answered, so the retry limit ends the attempt
  task automatic syn_unanswered(input int s);
    int start;
    start = cycle;
    while ((session_hot[s].tcp_state != GY_TCP_CLOSED) && (cycle - start < 40000)) begin
      if (req_is(s, GY_TXK_SYN)) commit(0, s, GY_TXK_SYN, session_hot[s].snd_una, 0);
      else tick();
    end
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "SYN retry limit closes the attempt");
    check(!req_is(s, GY_TXK_RST), "no RST after an unanswered SYN");
  endtask

  task automatic peer_rst(input int s, input int unsigned ack_num);
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b0, 1'b1, peer_seq[s], ack_num, 1000);
    end_pulse();
  endtask

  // Open from SYN to LIVE on a session that has its SYN request
  task automatic connect(input int s, input int unsigned iss, input int unsigned login_vseq);
    int waited;
    commit(0, s, GY_TXK_SYN, iss, 0);
    settle();
    peer_seq[s] = 32'h6000_0000 + 32'(cycle);
    @(negedge clk);
    set_seg(0, s, 1'b1, 1'b1, 1'b0, 1'b0, peer_seq[s], iss + 1, 1000, 0, 1460, 0);
    end_pulse();
    peer_seq[s] += 1;
    wait_req(s, GY_TXK_LOGIN, 40, waited);
    commit(0, s, GY_TXK_LOGIN, iss + 1, GY_VLEN_LOGIN);
    settle();
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LOGIN_SENT, 1'b0, "login sent");
    sweep_log.delete();
    record(0, s, GY_VREC_LOGIN_ACCEPT, login_vseq);
    settle();
    check(sweep_log.size() == 1, "login accept starts the lost-order sweep");
    if (sweep_log.size() == 1) check_eq(sweep_log[0].value, login_vseq, "sweep vseq");
    sweep_done(s);
    settle();
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LIVE, 1'b1, "LIVE after the sweep");
  endtask

  // Losses by RST, by SYN retry limit and by a venue FIN, with the wait
  // doubling to its maximum and returning to the first value at LIVE
  task automatic test_reconnect();
    RefSession   r = new();
    int          s = 2 % SESSIONS;
    int          waited;
    int unsigned iss = 32'hFF80_0000;
    bring_up(s, 0, iss, r, 0, 0, 1, 1000, 3, 10, 25);
    frame(0, s, 5);
    settle();
    check_eq(session_hot[s].in_vseq, 5, "inbound count before the loss");

    // RST from the venue
    tcprx_reset_log.delete();
    free_log.delete();
    peer_rst(s, r.nxt);
    expect_reconnect(s, 10, iss + IssStep, "first wait");
    check(tcprx_reset_log.size() == 1, "gy_tcprx reset at the loss");
    check(freed_to(s, r.nxt), "ring freed at the loss");
    check_eq(session_hot[s].in_vseq, 5, "inbound count kept");
    check_eq(session_hot[s].out_vseq, 3, "outbound sequence kept until the login accept");

    // Two unanswered attempts: 20 ms, then the 25 ms maximum
    commit(0, s, GY_TXK_SYN, iss + IssStep, 0);
    syn_unanswered(s);
    expect_reconnect(s, 20, iss + 2 * IssStep, "second wait");
    commit(0, s, GY_TXK_SYN, iss + 2 * IssStep, 0);
    syn_unanswered(s);
    expect_reconnect(s, 25, iss + 3 * IssStep, "third wait at the maximum");
    commit(0, s, GY_TXK_SYN, iss + 3 * IssStep, 0);
    syn_unanswered(s);
    expect_reconnect(s, 25, iss + 4 * IssStep, "fourth wait at the maximum");

    // The new connection logs in with the kept inbound count
    connect(s, iss + 4 * IssStep, 9);
    check_eq(session_hot[s].in_vseq, 5, "inbound count in the login");
    check_eq(session_hot[s].out_vseq, 9, "outbound sequence from the login accept");

    // A venue FIN while LIVE, closed by our FIN, waits the first value again
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], session_hot[s].snd_nxt, 1000);
    end_pulse();
    wait_req(s, GY_TXK_FIN, 40, waited);
    check(!session_csr_wait[s], "no wait before CLOSED");
    commit(0, s, GY_TXK_FIN, session_hot[s].snd_nxt, 0);
    settle();
    check_hot(s, GY_TCP_LAST_ACK, GY_VEN_IDLE, 1'b0, "LAST-ACK after the venue FIN");
    ack_seg(0, s, peer_seq[s] + 1, session_hot[s].snd_nxt, 1000);
    expect_reconnect(s, 10, iss + 5 * IssStep, "wait after a venue FIN");
  endtask

  // Commands and configuration during a wait, and the events that disarm
  task automatic test_reconnect_cmds();
    RefSession   r = new();
    int          s = 3 % SESSIONS;
    int          waited;
    int unsigned old_nxt;
    int unsigned iss = 32'h0030_0000;
    bring_up(s, 0, iss, r, 0, 0, 1, 1000, 3, 50, 100);

    // CLOSE ends the wait and disarms
    peer_rst(s, r.nxt);
    tick(20);
    check(session_csr_wait[s], "waiting after the RST");
    command(s, GY_SCMD_CLOSE);
    settle();
    check(!session_csr_wait[s], "CLOSE ends the wait");
    tick(60 * MsCycles + TimerSlack);
    check(!session_txsched_req_valid[s], "no SYN after CLOSE");

    // OPEN uses the ISS moved on by the wait that was ended
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    check_eq(session_hot[s].snd_nxt, iss + IssStep, "ISS after an ended wait");
    connect(s, iss + IssStep, 4);

    // OPEN during a wait opens at once
    peer_rst(s, session_hot[s].snd_nxt);
    tick(20);
    check(session_csr_wait[s], "waiting after the second RST");
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    check(!session_csr_wait[s], "OPEN ends the wait");
    check_eq(session_hot[s].snd_nxt, iss + 2 * IssStep, "ISS of an OPEN during the wait");

    // An RST that acknowledges the SYN is a loss, and RESET ends the wait
    commit(0, s, GY_TXK_SYN, iss + 2 * IssStep, 0);
    settle();
    peer_rst(s, iss + 2 * IssStep + 1);
    tick(20);
    check(session_csr_wait[s], "waiting after an RST in SYN-SENT");
    command(s, GY_SCMD_RESET);
    settle();
    check(!session_csr_wait[s], "RESET ends the wait");
    check(!session_txsched_req_valid[s], "RESET in a wait sends no RST");

    // A commit with F = 0 ends the wait and leaves the session CLOSED
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    connect(s, iss + 3 * IssStep, 4);
    peer_rst(s, session_hot[s].snd_nxt);
    tick(20);
    check(session_csr_wait[s], "waiting before the commit");
    configure(s, 0, iss, 0, 0, 1, 1, 0, 0);
    settle();
    check(!session_csr_wait[s], "F = 0 ends the wait");
    tick(60 * MsCycles + TimerSlack);
    check(!session_txsched_req_valid[s], "no SYN after F = 0");

    // LOGIN_REJECT disarms
    configure(s, 0, iss, 0, 0, 1, 1, 5, 5);
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    commit(0, s, GY_TXK_SYN, iss, 0);
    @(negedge clk);
    set_seg(0, s, 1'b1, 1'b1, 1'b0, 1'b0, 32'h100, iss + 1, 1000, 0, 1460, 0);
    end_pulse();
    wait_req(s, GY_TXK_LOGIN, 40, waited);
    commit(0, s, GY_TXK_LOGIN, iss + 1, GY_VLEN_LOGIN);
    settle();
    record(0, s, GY_VREC_LOGIN_REJECT, 0);
    wait_req(s, GY_TXK_RST, 40, waited);
    commit(0, s, GY_TXK_RST, session_hot[s].snd_nxt, 0);
    settle();
    check(!session_csr_wait[s], "no wait after LOGIN_REJECT");
    tick(10 * MsCycles + TimerSlack);
    check(!session_txsched_req_valid[s], "no SYN after LOGIN_REJECT");

    // OPEN while the RST of the lost connection waits for the port
    configure(s, 0, iss, 0, 0, 1, 0, 50, 100);
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    connect(s, iss, 4);
    old_nxt = session_hot[s].snd_nxt + GY_VLEN_NEW_ORDER;
    commit(0, s, GY_TXK_ORDER, session_hot[s].snd_nxt, GY_VLEN_NEW_ORDER, 1'b1);
    wait_req(s, GY_TXK_RST, 3 * RtoFloorUs, waited);
    check(session_csr_wait[s], "waiting after the retry limit");
    command(s, GY_SCMD_OPEN);
    tick(4 * TimerSlack);
    check(req_is(s, GY_TXK_RST), "RST still requested after OPEN");
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "OPEN held while the RST waits");
    check_eq(session_hot[s].snd_nxt, old_nxt, "SND.NXT of the lost connection kept for the RST");
    commit(0, s, GY_TXK_RST, old_nxt, 0);
    wait_req(s, GY_TXK_SYN, 40, waited);
    check(!session_csr_wait[s], "held OPEN ends the wait");
    check_eq(session_hot[s].snd_nxt, iss + IssStep, "ISS of the held OPEN");
  endtask

  // CLOSE or RESET written 1 to 24 cycles after an OPEN that is held while
  // the RST of the lost connection waits. The held OPEN goes round the
  // pipeline meanwhile, so the later command meets it in every stage and in
  // the flags. It replaces the OPEN: no SYN after the RST, CLOSED, no wait.
  task automatic test_held_open_cmds();
    int          s = 2 % SESSIONS;
    int          waited;
    int unsigned nxt;
    int unsigned iss = 32'h0050_0000;
    gy_scmd_e    later;
    for (int pass = 0; pass < 48; pass++) begin
      later = (pass < 24) ? GY_SCMD_CLOSE : GY_SCMD_RESET;
      configure(s, 0, iss, 0, 0, 1, 0, 50, 100);
      command(s, GY_SCMD_OPEN);
      wait_req(s, GY_TXK_SYN, 40, waited);
      connect(s, iss, 4);
      nxt = session_hot[s].snd_nxt + GY_VLEN_NEW_ORDER;
      commit(0, s, GY_TXK_ORDER, session_hot[s].snd_nxt, GY_VLEN_NEW_ORDER, 1'b1);
      wait_req(s, GY_TXK_RST, 3 * RtoFloorUs, waited);
      check(session_csr_wait[s], $sformatf("pass %0d: waiting after the retry limit", pass));
      command(s, GY_SCMD_OPEN);
      tick(1 + pass % 24);
      command(s, later);
      tick(2 * TimerSlack);
      check(req_is(s, GY_TXK_RST), $sformatf("pass %0d: RST still requested", pass));
      commit(0, s, GY_TXK_RST, nxt, 0);
      tick(4 * TimerSlack);
      check(!session_txsched_req_valid[s],
            $sformatf("pass %0d: %s %0d cycles after a held OPEN, then a request", pass,
                      later.name(), 1 + pass % 24));
      check(session_hot[s].tcp_state == GY_TCP_CLOSED, $sformatf("pass %0d: CLOSED", pass));
      check(!session_csr_wait[s], $sformatf("pass %0d: no reconnect wait", pass));
    end
  endtask

  // Keepalive, FIN-WAIT-2 and TIME-WAIT from the configuration
  task automatic test_timers();
    RefSession   r = new();
    int          s = 4 % SESSIONS;
    int          start;
    int          gap;
    int          waited;
    int unsigned fin_seq;

    // Keepalive of 12 ms with the heartbeat off
    bring_up(s, 0, 32'h0040_0000, r, 0, 0, 3, 1000, 1, 0, 0, 12, 30, 15);
    ack_seg(0, s, peer_seq[s], r.nxt, 1000);
    start = cycle;
    wait_req(s, GY_TXK_KEEPALIVE, 20 * MsCycles + 2 * TimerSlack, waited);
    gap = cycle - start;
    check((gap >= 11 * MsCycles) && (gap <= 12 * MsCycles + TimerSlack), $sformatf(
          "keepalive %0d cycles after the last segment, expected %0d", gap, 12 * MsCycles));
    commit(0, s, GY_TXK_KEEPALIVE, r.nxt - 1, 0);

    // FIN-WAIT-2 of 30 ms
    command(s, GY_SCMD_CLOSE);
    wait_req(s, GY_TXK_LOGOUT, 40, waited);
    commit(0, s, GY_TXK_LOGOUT, r.nxt, GY_VLEN_LOGOUT);
    r.commit(r.nxt, GY_VLEN_LOGOUT, 1'b0, 1'b0);
    wait_req(s, GY_TXK_FIN, 40, waited);
    fin_seq = r.nxt;
    commit(0, s, GY_TXK_FIN, fin_seq, 0);
    ack_seg(0, s, peer_seq[s], fin_seq + 1, 1000);
    start = cycle;
    while ((session_hot[s].tcp_state != GY_TCP_CLOSED) && (cycle - start < 100 * MsCycles)) tick();
    gap = cycle - start;
    check(session_hot[s].tcp_state == GY_TCP_CLOSED, "FIN-WAIT-2 times out");
    check((gap >= 29 * MsCycles) && (gap <= 30 * MsCycles + TimerSlack), $sformatf(
          "FIN-WAIT-2 held %0d cycles, expected %0d", gap, 30 * MsCycles));
    check(!session_csr_wait[s], "a closed session is not reopened");

    // TIME-WAIT of 15 ms
    configure(s, 0, 32'h0041_0000, 0, 0, 1, 3, 0, 0, 0, 30, 15);
    command(s, GY_SCMD_OPEN);
    wait_req(s, GY_TXK_SYN, 40, waited);
    connect(s, 32'h0041_0000, 2);
    command(s, GY_SCMD_CLOSE);
    wait_req(s, GY_TXK_LOGOUT, 40, waited);
    commit(0, s, GY_TXK_LOGOUT, session_hot[s].snd_nxt, GY_VLEN_LOGOUT);
    wait_req(s, GY_TXK_FIN, 40, waited);
    fin_seq = session_hot[s].snd_nxt;
    commit(0, s, GY_TXK_FIN, fin_seq, 0);
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], fin_seq + 1, 1000);
    end_pulse();
    start = cycle;
    settle();
    check(session_hot[s].tcp_state == GY_TCP_TIME_WAIT, "TIME-WAIT after FIN and ACK");

    // FIN sent again after 8 ms restarts TIME-WAIT
    tick(8 * MsCycles);
    check(session_hot[s].tcp_state == GY_TCP_TIME_WAIT, "TIME-WAIT before the FIN again");
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], fin_seq + 1, 1000);
    tcprx_session_seg[0].in_window = 1'b0;
    end_pulse();
    start = cycle;
    while ((session_hot[s].tcp_state != GY_TCP_CLOSED) && (cycle - start < 100 * MsCycles)) tick();
    gap = cycle - start;
    check((gap >= 14 * MsCycles) && (gap <= 15 * MsCycles + TimerSlack), $sformatf(
          "TIME-WAIT held %0d cycles after the FIN again, expected %0d", gap, 15 * MsCycles));
  endtask

  // Retry limit with reconnect armed, the RST held back by the port past
  // the end of the wait. The receive side is reset once, at the close, and
  // SND.NXT stays that of the closed connection until the RST has gone,
  // because the RST frame takes its SEQ from it.
  task automatic test_rst_abort();
    RefSession   r = new();
    int          s = 5 % SESSIONS;
    int          waited;
    int          held;
    int          bad_request;
    int          bad_nxt;
    int unsigned iss = 32'h0050_0000;
    int unsigned last_nxt;
    bring_up(s, 0, iss, r, 0, 0, 1, 1000, 3, 2, 4);

    commit(0, s, GY_TXK_ORDER, r.nxt, GY_VLEN_NEW_ORDER, 1'b1);
    r.commit(r.nxt, GY_VLEN_NEW_ORDER, 1'b0, 1'b0);
    last_nxt = r.nxt;
    tcprx_reset_log.delete();
    wait_req(s, GY_TXK_RST, 4 * RtoFloorUs, waited);
    tick(2);
    check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0, "after the retry limit");
    check(tcprx_reset_log.size() == 1, "receive side reset at the close");
    check_eq(session_hot[s].snd_una, last_nxt, "SND.UNA at the close");
    check_eq(session_hot[s].snd_nxt, last_nxt, "SND.NXT at the close");

    // Wait of 2 ms, extended while the RST is pending
    bad_request = 0;
    bad_nxt     = 0;
    for (held = 0; held < 10 * MsCycles; held++) begin
      tick();
      if (!req_is(s, GY_TXK_RST)) bad_request++;
      if (session_hot[s].snd_nxt != last_nxt) bad_nxt++;
    end
    check_eq(bad_request, 0, "cycles without the RST request while it waits");
    check_eq(bad_nxt, 0, "cycles with SND.NXT moved while the RST waits");
    check(session_csr_wait[s], "wait still running while the RST waits");
    check_eq(session_hot[s].tcp_state, GY_TCP_CLOSED, "state while the RST waits");
    check(tcprx_reset_log.size() == 1, "no second receive side reset while the RST waits");

    commit(0, s, GY_TXK_RST, last_nxt, 0);
    wait_req(s, GY_TXK_SYN, 2 * MsCycles + 2 * TimerSlack, waited);
    check(!session_csr_wait[s], "wait over once the RST has gone");
    check_eq(session_hot[s].snd_nxt, iss + IssStep, "ISS of the reconnect");
    check(tcprx_reset_log.size() == 1, "no receive side reset at the RST commit or the open");
  endtask

  // An RST from the venue in each state it can meet. Out of the window and
  // in CLOSED it changes nothing, in SYN-SENT only an ACK of the SYN counts,
  // and in the other states it closes at once with no RST of our own. The
  // reconnect wait follows the arming of the session.
  task automatic rst_seg(input int s, input bit ack_flag, input int unsigned ack_num,
                         input bit in_window);
    @(negedge clk);
    set_seg(0, s, 1'b0, ack_flag, 1'b0, 1'b1, peer_seq[s], ack_num, 1000);
    tcprx_session_seg[0].in_window = in_window;
    end_pulse();
  endtask

  // From LIVE through SESSION_CMD close to FIN-WAIT-1, FIN-WAIT-2 or TIME-WAIT
  task automatic close_to(input int s, input gy_tcp_state_e target);
    int          waited;
    int unsigned fin_seq;
    command(s, GY_SCMD_CLOSE);
    wait_req(s, GY_TXK_LOGOUT, 40, waited);
    commit(0, s, GY_TXK_LOGOUT, session_hot[s].snd_nxt, GY_VLEN_LOGOUT);
    wait_req(s, GY_TXK_FIN, 40, waited);
    fin_seq = session_hot[s].snd_nxt;
    commit(0, s, GY_TXK_FIN, fin_seq, 0);
    settle();
    if (target == GY_TCP_FIN_WAIT_1) return;
    ack_seg(0, s, peer_seq[s], fin_seq + 1, 1000);
    settle();
    if (target == GY_TCP_FIN_WAIT_2) return;
    @(negedge clk);
    set_seg(0, s, 1'b0, 1'b1, 1'b1, 1'b0, peer_seq[s], fin_seq + 1, 1000);
    end_pulse();
    peer_seq[s] += 1;
    settle();
  endtask

  task automatic test_rst_states();
    RefSession   r = new();
    int          s = 3 % SESSIONS;
    int          waited;
    int unsigned iss = 32'h0C00_0000;
    int unsigned syn_iss;
    gy_tcp_state_e closing[3] = '{GY_TCP_FIN_WAIT_1, GY_TCP_FIN_WAIT_2, GY_TCP_TIME_WAIT};
    bring_up(s, 0, iss, r, 0, 0, 3, 1000, 1, 10, 25);

    // Out of the window in ESTABLISHED
    tcprx_reset_log.delete();
    rst_seg(s, 1'b1, r.nxt, 1'b0);
    settle();
    check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LIVE, 1'b1, "after an RST out of the window");
    check(!session_txsched_req_valid[s], "an RST out of the window is not answered");
    check(tcprx_reset_log.size() == 0, "no receive side reset for an RST out of the window");

    // In the window in ESTABLISHED: a lost connection
    rst_seg(s, 1'b1, r.nxt, 1'b1);
    settle();
    check(!session_txsched_req_valid[s], "an RST in the window is not answered");
    expect_reconnect(s, 10, iss + IssStep, "wait after an RST in ESTABLISHED");

    // SYN-SENT: no ACK, a wrong ACK, then the ACK of the SYN
    syn_iss = iss + IssStep;
    commit(0, s, GY_TXK_SYN, syn_iss, 0);
    settle();
    rst_seg(s, 1'b0, 0, 1'b1);
    settle();
    check(session_hot[s].tcp_state == GY_TCP_SYN_SENT, "RST without ACK ignored in SYN-SENT");
    rst_seg(s, 1'b1, syn_iss + 2, 1'b1);
    settle();
    check(session_hot[s].tcp_state == GY_TCP_SYN_SENT, "RST with a wrong ACK ignored in SYN-SENT");
    check(!session_csr_wait[s], "no wait after an ignored RST");
    rst_seg(s, 1'b1, syn_iss + 1, 1'b1);
    settle();
    check(!session_txsched_req_valid[s], "an RST in SYN-SENT is not answered");

    // An RST during the doubled wait keeps its deadline
    rst_seg(s, 1'b1, syn_iss + 1, 1'b1);
    expect_reconnect(s, 20, iss + 2 * IssStep, "wait after an RST in SYN-SENT");

    // Closing states after SESSION_CMD close: disarmed, so no wait
    for (int k = 0; k < 3; k++) begin
      connect(s, session_hot[s].snd_nxt, 1);
      close_to(s, closing[k]);
      check(session_hot[s].tcp_state == closing[k], $sformatf("in state %0d", closing[k]));
      tcprx_reset_log.delete();
      rst_seg(s, 1'b1, session_hot[s].snd_nxt, 1'b1);
      settle();
      check_hot(s, GY_TCP_CLOSED, GY_VEN_IDLE, 1'b0,
                $sformatf("after an RST in state %0d", closing[k]));
      check(!session_txsched_req_valid[s], "no RST or FIN after an RST while closing");
      check(tcprx_reset_log.size() == 1, "receive side reset at an RST while closing");
      tick(30 * MsCycles);
      check(!session_csr_wait[s] && session_hot[s].tcp_state == GY_TCP_CLOSED,
            "a closed session is not reopened");
      command(s, GY_SCMD_OPEN);
      wait_req(s, GY_TXK_SYN, 40, waited);
      commit(0, s, GY_TXK_SYN, session_hot[s].snd_nxt, 0);
      settle();
      peer_seq[s] = 32'h6100_0000 + 32'(cycle);
      @(negedge clk);
      set_seg(0, s, 1'b1, 1'b1, 1'b0, 1'b0, peer_seq[s], session_hot[s].snd_nxt, 1000, 0, 1460,
              0);
      end_pulse();
      peer_seq[s] += 1;
      wait_req(s, GY_TXK_LOGIN, 40, waited);
      commit(0, s, GY_TXK_LOGIN, session_hot[s].snd_nxt, GY_VLEN_LOGIN);
      settle();
      record(0, s, GY_VREC_LOGIN_ACCEPT, 1);
      settle();
      sweep_done(s);
      settle();
      check_hot(s, GY_TCP_ESTABLISHED, GY_VEN_LIVE, 1'b1, "LIVE again after the open");
      // back to SYN-SENT for the next connect
      rst_seg(s, 1'b1, session_hot[s].snd_nxt, 1'b1);
      settle();
      wait_req(s, GY_TXK_SYN, 12 * MsCycles + 2 * TimerSlack, waited);
    end
  endtask

  // All fast queues of every port take an event in one cycle, and the
  // frame commit queue takes a second one 2 cycles later, as a drained run
  // stopped by a live frame gives. Rounds repeat every 12 cycles, because
  // the next drained commit comes at least 10 cycles after the live one.
  // The bound checker holds the fill levels and the spacing, and the
  // sequence counts show that no event was lost.
  task automatic test_event_burst();
    localparam int Rounds = 60;
    int          order_session [PORTS];
    int          frame_session [PORTS];
    int          second_session[PORTS];
    int unsigned order_nxt     [PORTS];
    for (int p = 0; p < PORTS; p++) begin
      order_session[p]  = p % SESSIONS;
      frame_session[p]  = (PORTS + p) % SESSIONS;
      second_session[p] = (2 * PORTS + p) % SESSIONS;
      order_nxt[p]      = 0;
    end

    for (int round = 0; round < Rounds; round++) begin
      @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        set_seg(p, (3 * PORTS + p) % SESSIONS, 1'b0, 1'b1, 1'b0, 1'b0, 32'h100, 32'h200, 1000);
        set_commit(p, order_session[p], GY_TXK_ORDER, order_nxt[p], GY_VLEN_NEW_ORDER, 1'b1);
        set_frame(p, frame_session[p], 1, 1'b1, 1'b0);
        order_nxt[p] += GY_VLEN_NEW_ORDER;
      end
      end_pulse();

      @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        set_frame(p, second_session[p], 1, 1'b1, 1'b0);
      end
      end_pulse();

      tick(8);
    end
    settle();

    for (int p = 0; p < PORTS; p++) begin
      check_eq(session_hot[order_session[p]].out_vseq, Rounds, $sformatf(
               "port %0d: sequenced commits taken", p));
      check_eq(session_hot[order_session[p]].snd_nxt, order_nxt[p], $sformatf(
               "port %0d: SND.NXT after the commits", p));
      check_eq(session_hot[frame_session[p]].in_vseq, Rounds, $sformatf(
               "port %0d: frame commits taken", p));
      check_eq(session_hot[second_session[p]].in_vseq, Rounds, $sformatf(
               "port %0d: second frame commits taken", p));
    end
  endtask

  // ---- Run ----------------------------------------------------------------------------

  initial begin
    cycle                 = 0;
    errors                = 0;
    event_count           = 0;
    cfg_done_count        = 0;
    rtx_session_cmd_ready = 1'b1;
    clear_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "open";
    if (!$value$plusargs("case=%s", case_name)) case_name = test_name;

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    while (!session_init_done) tick();
    tick(2);

    case (case_name)
      "session_open":          test_open();
      "session_ack_window":    test_ack_window();
      "session_dupack":        test_dupack();
      "session_rto":           test_rto();
      "session_rto_recovery":  test_rto_recovery();
      "session_rtt":           test_rtt();
      "session_heartbeat":     test_heartbeat();
      "session_close":         test_close();
      "session_passive_close": test_passive_close();
      "session_reset":         test_reset();
      "session_b2b":           test_b2b();
      "session_wrap":          test_wrap();
      "session_aba":           test_aba();
      "session_zwp":           test_zwp();
      "session_zwp_held":      test_zwp_held();
      "session_keepalive":     test_keepalive();
      "session_rtx_busy":      test_rtx_busy();
      "session_silence":       test_silence();
      "session_reset_traffic": test_reset_traffic();
      "session_venue_errors":  test_venue_errors();
      "session_reconnect":     test_reconnect();
      "session_reconnect_cmds": test_reconnect_cmds();
      "session_held_open_cmds": test_held_open_cmds();
      "session_timers":        test_timers();
      "session_rst_abort":     test_rst_abort();
      "session_rst_states":    test_rst_states();
      "session_event_burst":   test_event_burst();
      default: begin
        errors++;
        $display("ERROR: unknown test %s", case_name);
      end
    endcase

    tick(20);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, errors);
    end
    $finish;
  end

endmodule
