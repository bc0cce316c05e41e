// =============================================================================
// tb_gy_tcprx.sv : Directed smoke tests of the acceptance lanes
// =============================================================================

module tb_gy_tcprx;

  import gy_pkg::*;
  import gy_tcprx_pkg::gy_trx_app_need;
  import gy_tcprx_pkg::gy_trx_ses_need;

  localparam int unsigned PORTS = 2;
  localparam int unsigned SESSIONS = 8;
  localparam int unsigned FULL_SEG = 536;
  localparam int unsigned APP_RECS = GY_FRAME_APP_RECS;
  localparam int unsigned SES_RECS = GY_FRAME_SES_RECS;
  // Session records one segment may make, from the specification
  localparam int unsigned SES_SEG = 4;
  // Cycles from a beat leaving the lane to the room that counts its records
  localparam int unsigned ROOM_LAG = 4;
  // SND.UNA and SND.NXT of every session, with the SYN outstanding, and the
  // SEG.ACK of every segment unless a test gives another
  localparam logic [31:0] SND_UNA = 32'h1234_5677;
  localparam logic [31:0] SND_NXT = 32'h1234_5678;

  // ---- Clock and reset -------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---- Unit ------------------------------------------------------------------

  gy_rxp_beat_t    [   PORTS-1:0] rxparse_tcprx_beat;
  gy_rx_hdr_t      [   PORTS-1:0] rxparse_tcprx_hdr;
  gy_rx_verdict_t  [   PORTS-1:0] rxparse_verdict;
  gy_sess_hot_t    [SESSIONS-1:0] session_hot;
  gy_sess_cfg_wr_t                csr_session_cfg;
  gy_room_t        [   PORTS-1:0] frame_tcprx_room;
  logic                           session_tcprx_reset_valid;
  gy_sess_t                       session_tcprx_reset_session;
  gy_acc_beat_t    [   PORTS-1:0] tcprx_frame_beat;
  logic                           tcprx_frame_clear_valid;
  gy_sess_t                       tcprx_frame_clear_session;
  gy_rx_seg_t      [   PORTS-1:0] tcprx_session_seg;
  gy_sess_t        [   PORTS-1:0] txspec_tcprx_rcv_session;
  gy_rcv_rsp_t     [   PORTS-1:0] tcprx_txspec_rcv;
  logic            [SESSIONS-1:0] tcprx_txsched_ack_req;
  gy_tx_commit_t   [   PORTS-1:0] txspec_commit;
  logic                           time_us_tick;
  gy_cnt_evt_t     [   PORTS-1:0] tcprx_csr_cnt;
  logic                           tcprx_init_done;

  gy_tcprx #(
      .PORTS    (PORTS),
      .SESSIONS (SESSIONS),
      .OOO_BYTES(GY_SMALL_OOO_BYTES)
  ) u_dut (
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
      .time_us_tick               (time_us_tick),
      .tcprx_csr_cnt              (tcprx_csr_cnt),
      .tcprx_init_done            (tcprx_init_done)
  );

  // ---- Cycle count and monitors ----------------------------------------------
  // Inputs change and outputs are sampled on the falling edge. An input set
  // in cycle n is registered at the rising edge that ends it, so a one-stage
  // output shows in cycle n+1.

  int unsigned cycle;

  typedef struct {
    int unsigned cyc;
    logic [7:0]  keep;
    logic [63:0] data;
    bit          first;
    bit          last;
    int unsigned session;
  } out_beat_t;

  typedef struct {
    int unsigned cyc;
    gy_rx_seg_t  seg;
  } out_seg_t;

  out_beat_t   out_beats[PORTS][$];
  out_seg_t    out_segs[PORTS][$];
  int unsigned drops[PORTS];
  int unsigned clears[$];

  always @(negedge clk) begin
    cycle <= cycle + 1;
    // nothing is sampled before reset ends
    for (int p = 0; p < PORTS && rst_n; p++) begin
      if (tcprx_frame_beat[p].valid) begin
        out_beats[p].push_back('{cycle, tcprx_frame_beat[p].keep, tcprx_frame_beat[p].data,
                               tcprx_frame_beat[p].first, tcprx_frame_beat[p].last,
                               int'(tcprx_frame_beat[p].session)});
      end
      if (tcprx_session_seg[p].valid) begin
        out_segs[p].push_back('{cycle, tcprx_session_seg[p]});
      end
      if (tcprx_csr_cnt[p].valid) begin
        drops[p]++;
      end
    end
    if (rst_n && tcprx_frame_clear_valid) begin
      clears.push_back(int'(tcprx_frame_clear_session));
    end
  end

  // ---- Reference rules -------------------------------------------------------
  // Written from the specification: modulo-2^32 distance from RCV.NXT, trim of
  // the bytes below it, drop and ACK of anything else.

  logic        [31:0] model_rcv      [SESSIONS];
  bit                 model_ack      [SESSIONS];
  // receive window scale in use and MSS, as configured
  int unsigned        model_scale    [SESSIONS];
  int unsigned        model_held     [SESSIONS];
  int unsigned        model_cfg_scale[SESSIONS];
  int unsigned        model_mss      [SESSIONS];
  // SND.NXT after the last frame the test committed, while session_hot
  // does not show it yet
  logic        [31:0] model_sent     [SESSIONS];
  bit                 model_sent_new [SESSIONS];

  // SEG.ACK is checked against the bytes sent: every frame committed before
  // the header, whether session_hot shows it or not
  function automatic logic [31:0] sent_nxt(input int unsigned session);
    return model_sent_new[session] ? model_sent[session] : session_hot[session].snd_nxt;
  endfunction

  function automatic int signed seq_diff(input logic [31:0] a, input logic [31:0] b);
    return int'(a - b);
  endfunction

  typedef struct {
    bit          deliver;
    bit          refused;
    bit          stored;
    int unsigned trim;
    bit          advance;
    logic [31:0] rcv_next;
    bit          ack_now;
    bit          in_window;
    int unsigned acc_len;
  } expect_t;

  // Room rule: the room less what beats sent in the last ROOM_LAG cycles
  // can still write must hold ceil(len/12) application records and
  // min(SES_SEG, ceil(len/3)) session records.
  function automatic bit room_fits(input int unsigned room_app, input int unsigned room_ses,
                                   input int unsigned lag_beats, input int unsigned len);
    int need_app;
    int need_ses;
    int hold_ses;
    need_app = (len + 11) / 12;
    need_ses = (len + 2) / 3;
    if (need_ses > SES_SEG) need_ses = SES_SEG;
    hold_ses = (3 * lag_beats > SES_SEG) ? SES_SEG : 3 * lag_beats;
    return (int'(room_app) - int'(lag_beats) >= need_app)
        && (int'(room_ses) - hold_ses >= need_ses);
  endfunction

  // SEG.ACK is checked against SND.UNA and SND.NXT as RFC 9293 does: in
  // SYN-SENT (section 3.10.7.3) and in the fifth check of a synchronized
  // state (section 3.10.7.4)
  function automatic bit synack_acks_syn(input logic [31:0] ack_num, input logic [31:0] una,
                                         input logic [31:0] nxt);
    return (seq_diff(ack_num, una) > 0) && (seq_diff(ack_num, nxt) <= 0);
  endfunction

  function automatic expect_t rules(input gy_tcp_state_e state, input logic [31:0] rcv,
                                    input logic [31:0] seq, input int unsigned len, input bit syn,
                                    input bit ack, input bit fin, input bit rst,
                                    input longint unsigned wnd, input bit fits,
                                    input logic [31:0] ack_num, input logic [31:0] una,
                                    input logic [31:0] nxt);
    expect_t   x;
    int signed d;
    int signed e;
    bit        synced;
    bit        data_ok;
    bit        fin_ok;
    bit        acceptable;
    bit        ack_pass;
    bit        ack_high;
    x = '{default: 0};
    x.rcv_next = rcv;
    d = seq_diff(seq, rcv);
    e = d + int'(len);
    ack_high = ack && (seq_diff(ack_num, nxt) > 0);
    ack_pass = ack && !ack_high;
    synced = (state != GY_TCP_CLOSED) && (state != GY_TCP_SYN_SENT);
    data_ok = (state == GY_TCP_ESTABLISHED) || (state == GY_TCP_FIN_WAIT_1)
           || (state == GY_TCP_FIN_WAIT_2);
    if (state == GY_TCP_SYN_SENT) begin
      if (syn && ack && !rst && synack_acks_syn(ack_num, una, nxt)) begin
        x.advance   = 1;
        x.rcv_next  = seq + 1;
        x.ack_now   = 1;
        x.in_window = 1;
      end
      return x;
    end
    fin_ok      = fin && (d <= 0) && (e >= 0);
    acceptable  = ((d >= 0) && (longint'(d) < longint'(wnd))) || ((d < 0) && (e > 0)) || fin_ok;
    // An RST counts only with its sequence number in the window
    x.in_window = rst ? ((d >= 0) && (longint'(d) < longint'(wnd))) : acceptable;
    if (!synced || rst) begin
      return x;
    end
    if (!syn && data_ok && ack_pass && (d <= 0) && (e > 0)) begin
      x.deliver = fits;
      x.refused = !fits;
      x.trim    = -d;
      x.acc_len = e;
    end
    // Data ahead of RCV.NXT goes to the out-of-order store, which keeps it
    // in these tests
    x.stored = !syn && data_ok && ack_pass && (d > 0) && (longint'(d) < longint'(wnd))
            && (len > 0);
    if (!syn && data_ok && ack_pass && (x.deliver || (fin_ok && !x.refused))) begin
      x.advance  = 1;
      x.rcv_next = seq + len + (fin ? 1 : 0);
    end
    // Unacceptable segments and SYNs are answered before the ACK flag is
    // looked at. Past that, a segment without it is dropped silently and one
    // above SND.NXT is answered.
    x.ack_now = syn || !acceptable || ack_high
             || (ack_pass && (((d > 0) && (len > 0 || fin)) || (fin && x.advance)
                              || (fin && !x.advance) || ((d <= 0) && (e > 0) && !data_ok)
                              || x.refused));
    return x;
  endfunction

  // ---- Drivers ---------------------------------------------------------------

  int errors;
  string test_name;

  task automatic fail(input string what);
    $display("  error in %s at cycle %0d: %s", test_name, cycle, what);
    errors++;
  endtask

  task automatic idle_inputs();
    rxparse_tcprx_beat        = '0;
    rxparse_tcprx_hdr         = '0;
    rxparse_verdict           = '0;
    session_tcprx_reset_valid = 1'b0;
    csr_session_cfg           = '0;
    txspec_commit             = '0;
    time_us_tick              = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      frame_tcprx_room[p].app = GY_ROOM_APP_W'(APP_RECS);
      frame_tcprx_room[p].ses = 4'(SES_RECS);
    end
  endtask

  task automatic step(input int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        rxparse_tcprx_beat[p]      = '0;
        rxparse_tcprx_hdr[p].valid = 1'b0;
        rxparse_verdict[p]         = '0;
        txspec_commit[p]           = '0;
      end
      session_tcprx_reset_valid = 1'b0;
      csr_session_cfg.valid     = 1'b0;
      time_us_tick              = 1'b0;
    end
  endtask

  function automatic logic [7:0] pay_byte(input int unsigned index, input int unsigned salt);
    return 8'((index * 7 + salt * 13 + 5) & 8'hFF);
  endfunction

  task automatic read_rcv(input int unsigned port, input int unsigned session,
                          output logic [31:0] value);
    txspec_tcprx_rcv_session[port] = GY_SESS_W'(session);
    @(negedge clk);
    value = tcprx_txspec_rcv[port].rcv_nxt;
    // Held bytes take no room in the window
    if (tcprx_txspec_rcv[port].window != 16'hFFFF) begin
      fail($sformatf("window field %0d with %0d bytes held", tcprx_txspec_rcv[port].window,
                     model_held[session]));
    end
  endtask

  // One segment: header pulse, payload beats from lane0, then the verdict in
  // the cycle after the last beat. Checks every output against the rules.
  // reset_at >= 0 pulses a reset of the session that many cycles after the
  // header pulse, up to the verdict cycle. The header fields are held until
  // the next pulse, as the parser holds them.
  task automatic segment(input int unsigned port, input int unsigned session,
                         input logic [31:0] seq, input int unsigned len, input bit syn = 0,
                         input bit ack = 1, input bit fin = 0, input bit rst = 0,
                         input bit good = 1, input int unsigned lane0 = 6,
                         input int unsigned salt = 0, input bit trunc = 0, input bit opt_wscale = 0,
                         input int reset_at = -1, input int unsigned gap = 6,
                         input logic [31:0] ack_num = SND_NXT);
    expect_t                x;
    bit                     synack_taken;
    int unsigned            beats;
    int unsigned            beat_cycle    [$];
    int unsigned            hdr_cycle;
    int unsigned            verdict_cycle;
    int unsigned            nout;
    int unsigned            nseg;
    int unsigned            ndrop;
    int unsigned            nclear;
    logic            [31:0] rcv_now;
    int unsigned            delivered;
    bit                     seen_first;
    int unsigned            lag_beats;
    bit                     fits;
    bit                     cancel;
    bit                     reset_seen;
    bit                     send_none;
    int                     offset;
    gy_tcp_state_e          state;
    logic            [31:0] rcv_before;
    longint unsigned        wnd;

    state      = session_hot[session].tcp_state;
    rcv_before = model_rcv[session];
    nout       = out_beats[port].size();
    nseg       = out_segs[port].size();
    ndrop      = drops[port];
    nclear     = clears.size();
    beats      = (len == 0) ? 0 : (lane0 + len + 7) / 8;
    offset     = 0;

    // header
    @(negedge clk);
    rxparse_tcprx_hdr[port]              = '0;
    rxparse_tcprx_hdr[port].valid        = 1'b1;
    rxparse_tcprx_hdr[port].hit          = 1'b1;
    rxparse_tcprx_hdr[port].session      = GY_SESS_W'(session);
    rxparse_tcprx_hdr[port].syn          = syn;
    rxparse_tcprx_hdr[port].ack          = ack;
    rxparse_tcprx_hdr[port].fin          = fin;
    rxparse_tcprx_hdr[port].rst          = rst;
    rxparse_tcprx_hdr[port].seq          = seq;
    rxparse_tcprx_hdr[port].ack_num      = ack_num;
    rxparse_tcprx_hdr[port].window       = 16'd4000 + 16'(salt);
    rxparse_tcprx_hdr[port].pay_len      = GY_LEN_W'(len);
    rxparse_tcprx_hdr[port].mss_valid    = syn;
    rxparse_tcprx_hdr[port].mss          = 16'd1400;
    rxparse_tcprx_hdr[port].wscale_valid = opt_wscale;
    rxparse_tcprx_hdr[port].wscale       = 4'd7;
    session_tcprx_reset_valid            = (reset_at == 0);
    session_tcprx_reset_session          = GY_SESS_W'(session);
    hdr_cycle                            = cycle;

    // payload, and for a truncated frame one more beat without lanes
    for (int unsigned b = 0; b < beats + (trunc ? 1 : 0); b++) begin
      @(negedge clk);
      offset++;
      rxparse_tcprx_hdr[port].valid      = 1'b0;
      session_tcprx_reset_valid          = (reset_at == offset);
      rxparse_tcprx_beat[port]           = '0;
      rxparse_tcprx_beat[port].valid     = 1'b1;
      rxparse_tcprx_beat[port].pay_first = (b == 0);
      rxparse_tcprx_beat[port].pay_last  = trunc ? (b == beats) : (b == beats - 1);
      for (int unsigned l = 0; l < 8; l++) begin
        int signed k;
        k = int'(b * 8 + l) - int'(lane0);
        rxparse_tcprx_beat[port].data[8*l+:8] = 8'hEE;
        if (k >= 0 && k < int'(len)) begin
          rxparse_tcprx_beat[port].pay_keep[l]  = 1'b1;
          rxparse_tcprx_beat[port].data[8*l+:8] = pay_byte(k, salt);
        end
      end
      beat_cycle.push_back(cycle);
    end

    // verdict
    @(negedge clk);
    offset++;
    rxparse_tcprx_hdr[port].valid = 1'b0;
    session_tcprx_reset_valid     = (reset_at == offset);
    rxparse_tcprx_beat[port]      = '0;
    rxparse_verdict[port]         = '0;
    rxparse_verdict[port].valid   = 1'b1;
    rxparse_verdict[port].good    = good;
    rxparse_verdict[port].hit     = 1'b1;
    rxparse_verdict[port].session = GY_SESS_W'(session);
    verdict_cycle                 = cycle;
    @(negedge clk);
    rxparse_verdict[port]     = '0;
    session_tcprx_reset_valid = 1'b0;
    // let the monitor take the outputs of the verdict cycle
    @(negedge clk);

    // expected class: beats out in cycles hdr_cycle-ROOM_LAG+1 .. hdr_cycle
    // were decided in the ROOM_LAG cycles before the header
    lag_beats = 0;
    foreach (out_beats[port][i]) begin
      if (out_beats[port][i].keep != '0 && out_beats[port][i].cyc + ROOM_LAG > hdr_cycle
          && out_beats[port][i].cyc <= hdr_cycle) begin
        lag_beats++;
      end
    end
    fits = room_fits(int'(frame_tcprx_room[port].app), int'(frame_tcprx_room[port].ses), lag_beats,
                     len);
    wnd = longint'(16'hFFFF) << model_scale[session];
    x = rules(state, rcv_before, seq, len, syn, ack, fin, rst, wnd, fits, ack_num,
              session_hot[session].snd_una, sent_nxt(session));
    synack_taken = syn && ack && !rst && (state == GY_TCP_SYN_SENT)
                && synack_acks_syn(ack_num, session_hot[session].snd_una, sent_nxt(session));

    // a reset from the header up to the cycle before the verdict cancels the
    // frame, and a frame cancelled before its first sent beat sends none
    reset_seen = (reset_at >= 0) && (reset_at <= int'(beats + (trunc ? 1 : 0)) + 1);
    cancel = (reset_at >= 0) && (reset_at <= int'(beats + (trunc ? 1 : 0)));
    send_none = 0;
    if (cancel) begin
      for (int unsigned b = 0; b < beats; b++) begin
        bit any;
        any = 0;
        for (int unsigned l = 0; l < 8; l++) begin
          int signed k;
          k = int'(b * 8 + l) - int'(lane0);
          if (x.deliver && k >= int'(x.trim) && k < int'(len)) any = 1;
        end
        if (any) begin
          send_none = (int'(b) + 1 >= reset_at);
          break;
        end
      end
    end

    // accepted beats, one cycle after their input beat
    delivered  = 0;
    seen_first = 0;
    for (int unsigned b = 0; b < beats; b++) begin
      logic [7:0] want_keep;
      want_keep = '0;
      for (int unsigned l = 0; l < 8; l++) begin
        int signed k;
        k = int'(b * 8 + l) - int'(lane0);
        if (x.deliver && !send_none && k >= int'(x.trim) && k < int'(len)) begin
          want_keep[l] = 1'b1;
        end
      end
      if (want_keep != '0) begin
        out_beat_t o;
        if (out_beats[port].size() <= nout) begin
          fail($sformatf("accepted beat %0d missing", b));
          continue;
        end
        o = out_beats[port][nout];
        nout++;
        if (o.cyc != beat_cycle[b] + 1) begin
          fail($sformatf("beat %0d out in cycle %0d, in %0d", b, o.cyc, beat_cycle[b]));
        end
        if (o.keep != want_keep) begin
          fail($sformatf("beat %0d keep %02x want %02x", b, o.keep, want_keep));
        end
        for (int unsigned l = 0; l < 8; l++) begin
          if (want_keep[l] && o.data[8*l+:8] != pay_byte(b * 8 + l - lane0, salt)) begin
            fail($sformatf("beat %0d lane %0d data", b, l));
          end
        end
        if (o.first != !seen_first) begin
          fail($sformatf("beat %0d first flag %0d", b, o.first));
        end
        if (o.last != (!trunc && b == beats - 1)) begin
          fail($sformatf("beat %0d last flag %0d", b, o.last));
        end
        if (o.session != session) begin
          fail("beat session");
        end
        seen_first = 1;
        delivered += $countones(want_keep);
      end
    end
    if (trunc && x.deliver && !send_none) begin
      if (out_beats[port].size() <= nout) begin
        fail("no empty last beat");
      end else begin
        out_beat_t o;
        o = out_beats[port][nout];
        nout++;
        if (o.keep != '0 || !o.last || o.first || o.cyc != beat_cycle[beats] + 1) begin
          fail("empty last beat");
        end
      end
    end
    if (out_beats[port].size() != nout) begin
      fail($sformatf("%0d unexpected accepted beats", out_beats[port].size() - nout));
    end
    if (x.deliver && !send_none && delivered != x.acc_len) begin
      fail($sformatf("delivered %0d bytes, expected %0d", delivered, x.acc_len));
    end

    // segment descriptor and drop count
    if (good) begin
      if (out_segs[port].size() != nseg + 1) begin
        fail("no segment descriptor");
      end else begin
        out_seg_t sd;
        sd = out_segs[port][nseg];
        if (sd.cyc > verdict_cycle + 2) begin
          fail("descriptor later than two cycles after the verdict");
        end
        if (int'(sd.seg.session) != session || sd.seg.seq != seq || int'(sd.seg.pay_len) != len
            || int'(sd.seg.port) != port) begin
          fail("descriptor fields");
        end
        if (sd.seg.window != 16'd4000 + 16'(salt) || sd.seg.wscale_valid != opt_wscale
            || sd.seg.mss_valid != syn) begin
          fail("descriptor window or options");
        end
        if (sd.seg.acc_len != GY_LEN_W'((x.deliver && !cancel) ? x.acc_len : 0)) begin
          fail($sformatf(
               "descriptor acc_len %0d want %0d",
               sd.seg.acc_len,
               (x.deliver && !cancel) ? x.acc_len : 0
               ));
        end
        if (sd.seg.in_window != x.in_window) begin
          fail($sformatf("descriptor in_window %0d want %0d", sd.seg.in_window, x.in_window));
        end
      end
      if (drops[port] != ndrop + ((len > 0 && !((x.deliver || x.stored) && !cancel)) ? 1 : 0)) begin
        fail("drop count");
      end
    end else begin
      if (out_segs[port].size() != nseg) begin
        fail("descriptor for a killed frame");
      end
      if (drops[port] != ndrop) begin
        fail("drop counted for a killed frame");
      end
    end

    // deframer clears: one for the reset, one for a SYN-ACK
    step(2);
    if (reset_seen) begin
      if (clears.size() <= nclear || clears[nclear] != session) begin
        fail("no deframer clear for the reset");
      end else begin
        nclear++;
      end
    end
    if (good && !cancel && synack_taken) begin
      if (clears.size() != nclear + 1 || clears[nclear] != session) begin
        fail("no deframer clear for the SYN-ACK");
      end
    end else if (clears.size() != nclear) begin
      fail("unexpected deframer clear");
    end

    // RCV.NXT, window scale and ACK request
    if (good && !cancel && x.advance) begin
      model_rcv[session] = x.rcv_next;
    end
    if (good && !cancel && x.ack_now) begin
      model_ack[session] = 1;
    end
    if (good && !cancel && x.stored) begin
      model_held[session] += len;
    end
    if (good && !cancel && synack_taken) begin
      model_scale[session] = opt_wscale ? model_cfg_scale[session] : 0;
    end
    if (reset_seen) begin
      model_rcv[session]   = '0;
      model_held[session] = 0;
      model_ack[session]   = 0;
      model_scale[session] = 0;
    end
    read_rcv(port, session, rcv_now);
    if (rcv_now != model_rcv[session]) begin
      fail($sformatf("RCV.NXT %08x want %08x", rcv_now, model_rcv[session]));
    end
    if (model_ack[session] && !tcprx_txsched_ack_req[session]) begin
      fail("ACK request missing");
    end
    if (!model_ack[session] && tcprx_txsched_ack_req[session] && good && !x.ack_now
        && !x.deliver) begin
      fail("unexpected ACK request");
    end

    // the next segment of a session reaches the check 6 cycles after this one
    step(gap);
  endtask

  // Per-session configuration commit
  task automatic configure(input int unsigned session, input int unsigned scale,
                           input int unsigned mss, input int unsigned port = 0);
    @(negedge clk);
    csr_session_cfg                = '0;
    csr_session_cfg.valid          = 1'b1;
    csr_session_cfg.session        = GY_SESS_W'(session);
    csr_session_cfg.cfg.rcv_wscale = GY_WSCALE_W'(scale);
    csr_session_cfg.cfg.mss        = 16'(mss);
    csr_session_cfg.cfg.port       = GY_PORT_W'(port);
    csr_session_cfg.cfg.iss        = 32'hDEAD_BEEF;
    if (session_hot[session].tcp_state == GY_TCP_CLOSED) begin
      model_cfg_scale[session] = (scale > 14) ? 14 : scale;
      model_mss[session]       = mss;
    end
    step(1);
  endtask

  // A committed transmit frame carrying ack_num
  task automatic tx_ack(input int unsigned port, input int unsigned session,
                        input logic [31:0] ack_num);
    @(negedge clk);
    txspec_commit[port]         = '0;
    txspec_commit[port].valid   = 1'b1;
    txspec_commit[port].commit  = 1'b1;
    txspec_commit[port].port    = GY_PORT_W'(port);
    txspec_commit[port].session = GY_SESS_W'(session);
    txspec_commit[port].kind    = GY_TXK_ACK;
    txspec_commit[port].ack_num = ack_num;
    step(3);
    if (ack_num == model_rcv[session]) begin
      model_ack[session] = 0;
    end
  endtask

  // A committed frame that moves SND.NXT, on the bus in the current cycle
  // and cleared at the next falling edge, or one cycle later with later set.
  // The test records it with note_sent once it counts for a header.
  task automatic tx_commit(input int unsigned port, input int unsigned session, input gy_txk_e kind,
                           input logic [31:0] seq, input int unsigned len, input bit later = 0);
    fork
      begin
        if (later) @(negedge clk);
        txspec_commit[port]           = '0;
        txspec_commit[port].valid     = 1'b1;
        txspec_commit[port].commit    = 1'b1;
        txspec_commit[port].port      = GY_PORT_W'(port);
        txspec_commit[port].session   = GY_SESS_W'(session);
        txspec_commit[port].kind      = kind;
        txspec_commit[port].seq       = seq;
        txspec_commit[port].len       = GY_LEN_W'(len);
        txspec_commit[port].syn       = (kind == GY_TXK_SYN);
        txspec_commit[port].ack_num   = (kind == GY_TXK_SYN) ? '0 : model_rcv[session];
        txspec_commit[port].sequenced = (kind == GY_TXK_ORDER);
        if (kind != GY_TXK_SYN) model_ack[session] = 0;
        @(negedge clk);
        txspec_commit[port] = '0;
      end
    join_none
  endtask

  task automatic note_sent(input int unsigned session, input logic [31:0] nxt);
    model_sent[session]     = nxt;
    model_sent_new[session] = 1;
  endtask

  // session_hot takes the committed frames, as gy_session does some cycles
  // after each commit
  task automatic catch_up(input int unsigned session);
    session_hot[session].snd_nxt = model_sent[session];
    model_sent_new[session]      = 0;
  endtask

  task automatic check_ack(input int unsigned session, input bit want, input string what);
    if (tcprx_txsched_ack_req[session] != want) begin
      fail($sformatf("%s: ACK request %0d want %0d", what, tcprx_txsched_ack_req[session], want));
    end
  endtask

  task automatic open_session(input int unsigned port, input int unsigned session,
                              input logic [31:0] irs, input bit opt_wscale = 0);
    configure(session, model_cfg_scale[session], model_mss[session], port);
    session_hot[session].tcp_state = GY_TCP_SYN_SENT;
    segment(port, session, irs, 0, .syn(1), .ack(1), .opt_wscale(opt_wscale));
    session_hot[session].tcp_state = GY_TCP_ESTABLISHED;
    tx_ack(port, session, irs + 1);
    check_ack(session, 0, "after the handshake ACK");
  endtask

  // Session reset outside a frame, leaving the session CLOSED
  task automatic close_session(input int unsigned session);
    @(negedge clk);
    session_tcprx_reset_valid      = 1'b1;
    session_tcprx_reset_session    = GY_SESS_W'(session);
    session_hot[session].tcp_state = GY_TCP_CLOSED;
    step(3);
    model_rcv[session]   = '0;
    model_held[session] = 0;
    model_ack[session]   = 0;
    model_scale[session] = 0;
    void'(clears.pop_back());
  endtask

  task automatic set_room(input int unsigned port, input int unsigned app, input int unsigned ses);
    frame_tcprx_room[port].app = GY_ROOM_APP_W'(app);
    frame_tcprx_room[port].ses = 4'(ses);
  endtask

  // Segment A and then segment B with its header pulse in the cycle after A's
  // verdict, so A's last beats are still inside the room lag at B's header.
  // Returns the number of bytes of B sent to the deframer.
  task automatic back_to_back(input int unsigned port, input int unsigned session,
                              input int unsigned len_a, input int unsigned len_b,
                              output int unsigned sent_b, output int unsigned lag_b);
    logic [31:0] seq;
    int unsigned nout;
    int unsigned hdr_b;
    seq = model_rcv[session];
    for (int n = 0; n < 2; n++) begin
      int unsigned len;
      int unsigned beats;
      len   = (n == 0) ? len_a : len_b;
      beats = (len + 7) / 8;
      @(negedge clk);
      rxparse_verdict[port]           = '0;
      rxparse_tcprx_hdr[port]         = '0;
      rxparse_tcprx_hdr[port].valid   = 1'b1;
      rxparse_tcprx_hdr[port].hit     = 1'b1;
      rxparse_tcprx_hdr[port].session = GY_SESS_W'(session);
      rxparse_tcprx_hdr[port].ack     = 1'b1;
      rxparse_tcprx_hdr[port].seq     = seq;
      rxparse_tcprx_hdr[port].pay_len = GY_LEN_W'(len);
      if (n == 1) begin
        hdr_b = cycle;
        nout  = out_beats[port].size();
      end
      for (int unsigned b = 0; b < beats; b++) begin
        @(negedge clk);
        rxparse_tcprx_hdr[port].valid      = 1'b0;
        rxparse_tcprx_beat[port]           = '0;
        rxparse_tcprx_beat[port].valid     = 1'b1;
        rxparse_tcprx_beat[port].pay_first = (b == 0);
        rxparse_tcprx_beat[port].pay_last  = (b == beats - 1);
        for (int unsigned l = 0; l < 8; l++) begin
          if (b * 8 + l < len) begin
            rxparse_tcprx_beat[port].pay_keep[l]  = 1'b1;
            rxparse_tcprx_beat[port].data[8*l+:8] = pay_byte(b * 8 + l, 40 + n);
          end
        end
      end
      @(negedge clk);
      rxparse_tcprx_beat[port]      = '0;
      rxparse_verdict[port].valid   = 1'b1;
      rxparse_verdict[port].good    = 1'b1;
      rxparse_verdict[port].hit     = 1'b1;
      rxparse_verdict[port].session = GY_SESS_W'(session);
      seq                           = seq + len;
    end
    step(3);
    sent_b = 0;
    lag_b  = 0;
    for (int i = 0; i < out_beats[port].size(); i++) begin
      if (i >= int'(nout)) begin
        sent_b += $countones(out_beats[port][i].keep);
      end else if (out_beats[port][i].keep != '0 && out_beats[port][i].cyc + ROOM_LAG > hdr_b
                   && out_beats[port][i].cyc <= hdr_b) begin
        lag_b++;
      end
    end
    if (lag_b != (len_a + 7) / 8 && lag_b != 3) begin
      fail($sformatf("A was not delivered before B (%0d beats in the lag)", lag_b));
    end
    model_rcv[session] = model_rcv[session] + len_a + ((sent_b != 0) ? len_b : 0);
    step(6);
  endtask

  // ---- Watchdog --------------------------------------------------------------
  // The count restarts whenever test_name changes, so every test of a whole
  // run gets a budget of its own. +max_cycles=N raises the budget.

  localparam int unsigned MAX_CYCLES = 4000;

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
  int    total_failures;

  function automatic bit want(input string name);
    return (only == "") || (only == name);
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    errors    = 0;
  endtask

  task automatic end_test();
    $display("INFO: %s: %0d cycles", test_name, cycle - test_start);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s", test_name);
      total_failures++;
    end
  endtask

  // ---- Tests -----------------------------------------------------------------
  // Each test opens its own session, so any one can run alone with +test=NAME.

  initial begin
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    rst_n          = 1'b0;
    cycle          = 0;
    total_failures = 0;
    idle_inputs();
    session_hot              = '0;
    txspec_tcprx_rcv_session = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      session_hot[s].snd_una = SND_UNA;
      session_hot[s].snd_nxt = SND_NXT;
    end
    for (int s = 0; s < SESSIONS; s++) begin
      model_rcv[s]       = '0;
      model_held[s] = 0;
      model_ack[s]       = 0;
      model_scale[s]     = 0;
      model_cfg_scale[s] = 0;
      model_mss[s]       = FULL_SEG;
      model_sent[s]      = SND_NXT;
      model_sent_new[s]  = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step(2);

    if (want("tcprx_synack")) begin
      begin_test("tcprx_synack");
      if (!tcprx_init_done) begin
        fail("init not done");
      end
      open_session(0, 1, 32'h1000_0000);
      open_session(1, 6, 32'h7FFF_FFFF);
      end_test();
    end

    if (want("tcprx_in_order")) begin
      begin_test("tcprx_in_order");
      open_session(0, 1, 32'h2000_0000);
      segment(0, 1, model_rcv[1], 100, .salt(1));
      check_ack(1, 0, "short in-order segment");
      segment(0, 1, model_rcv[1], 37, .lane0(2), .salt(2));
      segment(0, 1, model_rcv[1], 1, .lane0(7), .salt(3));
      segment(0, 1, model_rcv[1], 0);
      segment(0, 1, model_rcv[1], 1460, .lane0(6), .salt(4));
      end_test();
    end

    if (want("tcprx_delayed_ack")) begin
      begin_test("tcprx_delayed_ack");
      open_session(0, 2, 32'h3000_0000);
      segment(0, 2, model_rcv[2], 20, .salt(4));
      check_ack(2, 0, "before the timer");
      // 20 us ticks per epoch, the request comes at the second epoch boundary
      for (int t = 0; t < 45; t++) begin
        @(negedge clk);
        time_us_tick = 1'b1;
        @(negedge clk);
        time_us_tick = 1'b0;
        if (t < 19 && tcprx_txsched_ack_req[2]) begin
          fail("delayed ACK before 20 us");
        end
      end
      check_ack(2, 1, "after 40 us");
      model_ack[2] = 1;
      tx_ack(0, 2, model_rcv[2] - 1);
      check_ack(2, 1, "stale ACK number");
      tx_ack(0, 2, model_rcv[2]);
      check_ack(2, 0, "current ACK number");
      end_test();
    end

    if (want("tcprx_full_size")) begin
      begin_test("tcprx_full_size");
      open_session(0, 3, 32'h4000_0000);
      segment(0, 3, model_rcv[3], FULL_SEG, .salt(5));
      check_ack(3, 0, "first full-size segment");
      segment(0, 3, model_rcv[3], FULL_SEG + 100, .lane0(3), .salt(6));
      check_ack(3, 1, "second full-size segment");
      model_ack[3] = 1;
      tx_ack(0, 3, model_rcv[3]);
      end_test();
    end

    if (want("tcprx_overlap_trim")) begin
      begin_test("tcprx_overlap_trim");
      open_session(0, 4, 32'h5000_0000);
      segment(0, 4, model_rcv[4], 100, .salt(7));
      // 13 bytes already delivered, across the first two beats
      segment(0, 4, model_rcv[4] - 13, 40, .salt(7));
      // trim of exactly one beat
      segment(0, 4, model_rcv[4] - 8, 30, .lane0(0), .salt(8));
      // trim of all but the last byte
      segment(0, 4, model_rcv[4] - 59, 60, .lane0(5), .salt(9));
      tx_ack(0, 4, model_rcv[4]);
      end_test();
    end

    if (want("tcprx_duplicate")) begin
      begin_test("tcprx_duplicate");
      open_session(1, 5, 32'h6000_0000);
      segment(1, 5, model_rcv[5], 100, .salt(10));
      segment(1, 5, model_rcv[5] - 50, 30, .salt(10));
      check_ack(5, 1, "duplicate");
      segment(1, 5, model_rcv[5] - 30, 30, .salt(11));
      tx_ack(1, 5, model_rcv[5]);
      // keepalive: zero length one below RCV.NXT
      segment(1, 5, model_rcv[5] - 1, 0);
      check_ack(5, 1, "keepalive");
      tx_ack(1, 5, model_rcv[5]);
      end_test();
    end

    if (want("tcprx_out_of_window")) begin
      begin_test("tcprx_out_of_window");
      open_session(1, 6, 32'h7000_0000);
      segment(1, 6, model_rcv[6] + 100000, 64, .salt(12));
      check_ack(6, 1, "out of window");
      tx_ack(1, 6, model_rcv[6]);
      segment(1, 6, model_rcv[6] + 32'h8000_0000, 64, .salt(13));
      tx_ack(1, 6, model_rcv[6]);
      // above RCV.NXT inside the window: stored and acknowledged
      segment(1, 6, model_rcv[6] + 10, 64, .salt(14));
      check_ack(6, 1, "gap");
      tx_ack(1, 6, model_rcv[6]);
      // RSTs: out of the window, and from below RCV.NXT with payload past it,
      // neither in the window nor acknowledged
      segment(1, 6, model_rcv[6] + 100000, 0, .rst(1), .salt(17));
      segment(1, 6, model_rcv[6] - 40, 80, .rst(1), .salt(18));
      segment(1, 6, model_rcv[6] + 20, 0, .rst(1), .salt(19));
      end_test();
    end

    if (want("tcprx_kill")) begin
      begin_test("tcprx_kill");
      open_session(0, 7, 32'h8000_0000);
      segment(0, 7, model_rcv[7], 80, .good(0), .salt(15));
      segment(0, 7, model_rcv[7], 80, .salt(15));
      segment(0, 7, model_rcv[7] - 40, 80, .good(0), .salt(16));
      segment(0, 7, model_rcv[7] - 40, 80, .lane0(1), .salt(16));
      tx_ack(0, 7, model_rcv[7]);
      end_test();
    end

    if (want("tcprx_wraparound")) begin
      begin_test("tcprx_wraparound");
      open_session(1, 5, 32'hFFFF_FF80);
      segment(1, 5, model_rcv[5], 200, .salt(17));
      if (model_rcv[5] != 32'h0000_0049) begin
        fail("reference wrap");
      end
      segment(1, 5, model_rcv[5] - 100, 150, .lane0(4), .salt(18));
      segment(1, 5, 32'hFFFF_FFF0, 20, .salt(19));
      segment(1, 5, model_rcv[5] + 32'hFFFF_0000, 20, .salt(20));
      tx_ack(1, 5, model_rcv[5]);
      end_test();
    end

    if (want("tcprx_fin")) begin
      begin_test("tcprx_fin");
      open_session(1, 3, 32'hA000_0000);
      segment(1, 3, model_rcv[3], 25, .fin(1), .salt(21));
      check_ack(3, 1, "FIN");
      tx_ack(1, 3, model_rcv[3]);
      session_hot[3].tcp_state = GY_TCP_CLOSE_WAIT;
      segment(1, 3, model_rcv[3] - 1, 0, .fin(1));
      check_ack(3, 1, "retransmitted FIN");
      if (out_segs[1][out_segs[1].size()-1].seg.fin) fail("old FIN passed on in CLOSE-WAIT");
      tx_ack(1, 3, model_rcv[3]);
      session_hot[3].tcp_state = GY_TCP_TIME_WAIT;
      segment(1, 3, model_rcv[3] - 1, 0, .fin(1));
      check_ack(3, 1, "FIN sent again in TIME-WAIT");
      if (!out_segs[1][out_segs[1].size()-1].seg.fin) fail("FIN sent again in TIME-WAIT not passed on");
      tx_ack(1, 3, model_rcv[3]);
      end_test();
    end

    if (want("tcprx_truncated")) begin
      begin_test("tcprx_truncated");
      // the frame ends before its IP length, so the payload runs to lane 7
      // and its end is marked on a beat without payload lanes
      open_session(1, 4, 32'hC000_0000);
      segment(1, 4, model_rcv[4], 42, .trunc(1), .salt(23));
      segment(1, 4, model_rcv[4] - 5, 46, .trunc(1), .lane0(2), .salt(24));
      segment(1, 4, model_rcv[4] - 10, 18, .trunc(1), .salt(25));
      tx_ack(1, 4, model_rcv[4]);
      end_test();
    end

    if (want("tcprx_reset")) begin
      begin_test("tcprx_reset");
      open_session(0, 1, 32'hB000_0000);
      segment(0, 1, model_rcv[1] + 7, 10, .salt(22));
      check_ack(1, 1, "gap before reset");
      @(negedge clk);
      session_tcprx_reset_valid   = 1'b1;
      session_tcprx_reset_session = GY_SESS_W'(1);
      step(2);
      model_rcv[1] = '0;
      model_held[1] = 0;
      model_ack[1] = 0;
      check_ack(1, 0, "after reset");
      begin
        logic [31:0] value;
        read_rcv(0, 1, value);
        if (value != 32'd0) begin
          fail("RCV.NXT after reset");
        end
      end
      session_hot[1].tcp_state = GY_TCP_CLOSED;
      segment(0, 1, 32'd0, 50, .salt(22));
      check_ack(1, 0, "closed session");
      end_test();
    end

    if (want("tcprx_room_need")) begin
      begin_test("tcprx_room_need");
      // every 11-bit payload length against division
      for (int unsigned len = 0; len < 2048; len++) begin
        int unsigned app;
        int unsigned ses;
        app = (len + 11) / 12;
        ses = (len + 2) / 3;
        if (ses > SES_SEG) ses = SES_SEG;
        if (int'(gy_trx_app_need(GY_LEN_W'(len))) != int'(app)) begin
          fail($sformatf(
               "application records for %0d bytes: %0d want %0d",
               len,
               gy_trx_app_need(
                   GY_LEN_W'(len)
               ),
               app
               ));
        end
        if (int'(gy_trx_ses_need(GY_LEN_W'(len))) != int'(ses)) begin
          fail($sformatf(
               "session records for %0d bytes: %0d want %0d",
               len,
               gy_trx_ses_need(
                   GY_LEN_W'(len)
               ),
               ses
               ));
        end
      end
      end_test();
    end

    if (want("tcprx_room_refuse")) begin
      logic [31:0] seq;
      begin_test("tcprx_room_refuse");
      close_session(0);
      open_session(0, 0, 32'h0C00_0000);
      // 118 application records held: 200 bytes may make 17, so it is refused
      set_room(0, 10, SES_RECS);
      seq = model_rcv[0];
      segment(0, 0, seq, 200, .salt(30));
      check_ack(0, 1, "refused for room");
      tx_ack(0, 0, model_rcv[0]);
      // a FIN behind refused data is not taken either
      segment(0, 0, seq, 200, .fin(1), .salt(30));
      tx_ack(0, 0, model_rcv[0]);
      // the reader drains, and the retransmission is delivered once
      set_room(0, APP_RECS, SES_RECS);
      segment(0, 0, seq, 200, .salt(30));
      segment(0, 0, seq, 200, .salt(30));
      check_ack(0, 1, "duplicate after the delivery");
      tx_ack(0, 0, model_rcv[0]);
      // exact boundaries of both counts
      set_room(0, 16, SES_RECS);
      segment(0, 0, model_rcv[0], 193, .lane0(0), .salt(31));
      segment(0, 0, model_rcv[0], 192, .lane0(0), .salt(31));
      set_room(0, APP_RECS, 3);
      segment(0, 0, model_rcv[0], 10, .salt(32));
      segment(0, 0, model_rcv[0], 9, .salt(32));
      segment(0, 0, model_rcv[0], 1460, .salt(33));
      set_room(0, APP_RECS, 4);
      segment(0, 0, model_rcv[0], 1460, .salt(33));
      set_room(0, 122, 4);
      segment(0, 0, model_rcv[0], 1460, .salt(34));
      set_room(0, 0, 0);
      segment(0, 0, model_rcv[0], 1, .salt(35));
      segment(0, 0, model_rcv[0], 0);
      set_room(0, APP_RECS, SES_RECS);
      tx_ack(0, 0, model_rcv[0]);
      end_test();
    end

    if (want("tcprx_room_lag")) begin
      int unsigned sent;
      int unsigned lag;
      begin_test("tcprx_room_lag");
      close_session(2);
      open_session(1, 2, 32'h0D00_0000);
      // B's header follows A's verdict at once, so A's last beats still count
      set_room(1, APP_RECS, 7);
      back_to_back(1, 2, 64, 24, sent, lag);
      if (lag != 3) fail($sformatf("lag of %0d beats, want 3", lag));
      if (sent != (room_fits(APP_RECS, 7, lag, 24) ? 24 : 0)) begin
        fail($sformatf("%0d bytes of B sent with 7 session entries free", sent));
      end
      if (sent != 0) fail("B taken although A's last beats hold four session entries");
      set_room(1, APP_RECS, SES_RECS);
      back_to_back(1, 2, 64, 24, sent, lag);
      if (sent != (room_fits(APP_RECS, SES_RECS, lag, 24) ? 24 : 0)) begin
        fail($sformatf("%0d bytes of B sent with the session FIFO empty", sent));
      end
      if (sent != 24) fail("B refused with the FIFOs empty");
      set_room(1, 4, SES_RECS);
      back_to_back(1, 2, 24, 24, sent, lag);
      if (sent != (room_fits(4, SES_RECS, lag, 24) ? 24 : 0)) begin
        fail($sformatf("%0d bytes of B sent with 4 application entries free", sent));
      end
      if (sent != 0) fail("B taken although A's last beats hold three application entries");
      set_room(1, 5, SES_RECS);
      back_to_back(1, 2, 24, 24, sent, lag);
      if (sent != (room_fits(5, SES_RECS, lag, 24) ? 24 : 0)) begin
        fail($sformatf("%0d bytes of B sent with 5 application entries free", sent));
      end
      if (sent != 24) fail("B refused with room for A's last beats and B");
      set_room(1, APP_RECS, SES_RECS);
      // with a gap, the same room takes B
      set_room(1, APP_RECS, 7);
      segment(1, 2, model_rcv[2], 24, .salt(36));
      set_room(1, APP_RECS, SES_RECS);
      read_rcv(1, 2, model_rcv[2]);
      tx_ack(1, 2, model_rcv[2]);
      end_test();
    end

    if (want("tcprx_wscale")) begin
      begin_test("tcprx_wscale");
      close_session(0);
      configure(0, 3, 1000);
      open_session(0, 0, 32'h0E00_0000, .opt_wscale(1));
      // the window is 0xFFFF << 3 = 524280 bytes
      segment(0, 0, model_rcv[0] + 100000, 40, .salt(37));
      segment(0, 0, model_rcv[0] + 524279, 40, .salt(37));
      segment(0, 0, model_rcv[0] + 524280, 40, .salt(37));
      tx_ack(0, 0, model_rcv[0]);
      // full size is the configured MSS of 1000
      segment(0, 0, model_rcv[0], 600, .salt(38));
      segment(0, 0, model_rcv[0], model_mss[0] - 1, .salt(38));
      check_ack(0, 0, "two segments below the MSS");
      tx_ack(0, 0, model_rcv[0]);
      segment(0, 0, model_rcv[0], model_mss[0], .salt(39));
      check_ack(0, 0, "first full-size segment");
      segment(0, 0, model_rcv[0], model_mss[0] + 200, .salt(39));
      check_ack(0, 1, "second full-size segment");
      model_ack[0] = 1;
      tx_ack(0, 0, model_rcv[0]);
      // a commit to an open session leaves scale and MSS alone
      configure(0, 0, 536);
      segment(0, 0, model_rcv[0] + 300000, 40, .salt(40));
      tx_ack(0, 0, model_rcv[0]);
      // without the option in the SYN-ACK the scale is 0
      close_session(0);
      configure(0, 5, 1460);
      open_session(0, 0, 32'h0F00_0000, .opt_wscale(0));
      segment(0, 0, model_rcv[0] + 65534, 40, .salt(41));
      segment(0, 0, model_rcv[0] + 65535, 40, .salt(41));
      tx_ack(0, 0, model_rcv[0]);
      // a scale above 14 counts as 14
      close_session(0);
      configure(0, 15, 1460);
      open_session(0, 0, 32'hFFF0_0000, .opt_wscale(1));
      segment(0, 0, model_rcv[0] + 32'h3FFF_BFFF, 40, .salt(42));
      segment(0, 0, model_rcv[0] + 32'h3FFF_C000, 40, .salt(42));
      tx_ack(0, 0, model_rcv[0]);
      close_session(0);
      configure(0, 0, FULL_SEG);
      end_test();
    end

    if (want("tcprx_reset_frame")) begin
      begin_test("tcprx_reset_frame");
      // a reset after the first beat is sent: the beats go on, nothing commits
      close_session(3);
      open_session(0, 3, 32'h1100_0000);
      segment(0, 3, model_rcv[3], 100, .salt(43), .reset_at(3));
      // a reset in the header cycle and in the first beat's cycle: no beat
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      open_session(0, 3, 32'h1200_0000);
      segment(0, 3, model_rcv[3], 100, .salt(44), .reset_at(0));
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      open_session(0, 3, 32'h1300_0000);
      segment(0, 3, model_rcv[3], 100, .salt(45), .reset_at(1));
      // the first two beats are trimmed, so a reset in the second is early
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      open_session(0, 3, 32'h1400_0000);
      segment(0, 3, model_rcv[3], 40, .salt(46));
      segment(0, 3, model_rcv[3] - 13, 60, .salt(46), .reset_at(2));
      // a reset in the verdict cycle comes after the frame
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      open_session(0, 3, 32'h1500_0000);
      segment(0, 3, model_rcv[3], 30, .lane0(0), .salt(47), .reset_at(5));
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      // a reset during a SYN-ACK leaves the session closed
      session_hot[3].tcp_state = GY_TCP_SYN_SENT;
      segment(0, 3, 32'h1600_0000, 0, .syn(1), .ack(1), .reset_at(0));
      session_hot[3].tcp_state = GY_TCP_CLOSED;
      end_test();
    end

    if (want("tcprx_clear_wait")) begin
      logic [31:0] irs;
      int unsigned nclear;
      int unsigned nout;
      begin_test("tcprx_clear_wait");
      // resets of session 7 hold back the SYN-ACK clear of session 5, and
      // new data of session 5 is refused until that clear has gone out
      close_session(5);
      configure(5, model_cfg_scale[5], model_mss[5], 1);
      irs                      = 32'h1700_0000;
      nclear                   = clears.size();
      session_hot[5].tcp_state = GY_TCP_SYN_SENT;
      @(negedge clk);
      rxparse_tcprx_hdr[1]         = '0;
      rxparse_tcprx_hdr[1].valid   = 1'b1;
      rxparse_tcprx_hdr[1].hit     = 1'b1;
      rxparse_tcprx_hdr[1].session = GY_SESS_W'(5);
      rxparse_tcprx_hdr[1].syn     = 1'b1;
      rxparse_tcprx_hdr[1].ack     = 1'b1;
      rxparse_tcprx_hdr[1].ack_num = SND_NXT;
      rxparse_tcprx_hdr[1].seq     = irs;
      @(negedge clk);
      rxparse_tcprx_hdr[1].valid = 1'b0;
      rxparse_verdict[1].valid   = 1'b1;
      rxparse_verdict[1].good    = 1'b1;
      rxparse_verdict[1].hit     = 1'b1;
      rxparse_verdict[1].session = GY_SESS_W'(5);
      for (int c = 0; c < 12; c++) begin
        @(negedge clk);
        rxparse_verdict[1]           = '0;
        session_tcprx_reset_valid    = (c < 10);
        session_tcprx_reset_session  = GY_SESS_W'(7);
        rxparse_tcprx_hdr[1].valid   = (c == 1);
        rxparse_tcprx_hdr[1].syn     = 1'b0;
        rxparse_tcprx_hdr[1].seq     = irs + 1;
        rxparse_tcprx_hdr[1].pay_len = GY_LEN_W'(8);
        if (c == 1) begin
          session_hot[5].tcp_state = GY_TCP_ESTABLISHED;
          nout = out_beats[1].size();
        end
        rxparse_tcprx_beat[1] = '0;
        if (c == 2) begin
          rxparse_tcprx_beat[1].valid     = 1'b1;
          rxparse_tcprx_beat[1].pay_first = 1'b1;
          rxparse_tcprx_beat[1].pay_last  = 1'b1;
          rxparse_tcprx_beat[1].pay_keep  = 8'hFF;
        end
        if (c == 3) begin
          rxparse_verdict[1].valid   = 1'b1;
          rxparse_verdict[1].good    = 1'b1;
          rxparse_verdict[1].hit     = 1'b1;
          rxparse_verdict[1].session = GY_SESS_W'(5);
        end
      end
      step(4);
      if (out_beats[1].size() != nout) fail("data sent while the SYN-ACK clear waited");
      if (clears.size() != nclear + 11) begin
        fail($sformatf("%0d clears, want 11", clears.size() - nclear));
      end else if (clears[nclear+10] != 5 || clears[nclear+9] != 7) begin
        fail("SYN-ACK clear not after the resets");
      end
      model_rcv[5] = irs + 1;
      model_ack[5] = 1;
      check_ack(5, 1, "refused while the clear waited");
      tx_ack(1, 5, model_rcv[5]);
      segment(1, 5, model_rcv[5], 8, .salt(48));
      tx_ack(1, 5, model_rcv[5]);
      end_test();
    end

    if (want("tcprx_foreign_port")) begin
      logic [31:0] rcv;
      logic [31:0] now;
      int unsigned nout;
      int unsigned nseg;
      int unsigned ndrop;
      begin_test("tcprx_foreign_port");
      // session 2 is configured on port 1, so its data and FIN on port 0 are
      // dropped, counted and not acknowledged
      close_session(2);
      open_session(1, 2, 32'h1800_0000);
      segment(1, 2, model_rcv[2], 40, .salt(49));
      tx_ack(1, 2, model_rcv[2]);
      rcv   = model_rcv[2];
      nout  = out_beats[0].size();
      nseg  = out_segs[0].size();
      ndrop = drops[0];
      for (int n = 0; n < 2; n++) begin
        @(negedge clk);
        rxparse_tcprx_hdr[0]         = '0;
        rxparse_tcprx_hdr[0].valid   = 1'b1;
        rxparse_tcprx_hdr[0].hit     = 1'b1;
        rxparse_tcprx_hdr[0].session = GY_SESS_W'(2);
        rxparse_tcprx_hdr[0].ack     = 1'b1;
        rxparse_tcprx_hdr[0].fin     = (n == 1);
        rxparse_tcprx_hdr[0].seq     = rcv;
        rxparse_tcprx_hdr[0].pay_len = GY_LEN_W'(8);
        @(negedge clk);
        rxparse_tcprx_hdr[0].valid      = 1'b0;
        rxparse_tcprx_beat[0]           = '0;
        rxparse_tcprx_beat[0].valid     = 1'b1;
        rxparse_tcprx_beat[0].pay_first = 1'b1;
        rxparse_tcprx_beat[0].pay_last  = 1'b1;
        rxparse_tcprx_beat[0].pay_keep  = 8'hFF;
        rxparse_tcprx_beat[0].data      = 64'h0102_0304_0506_0708;
        @(negedge clk);
        rxparse_tcprx_beat[0]         = '0;
        rxparse_verdict[0]            = '0;
        rxparse_verdict[0].valid      = 1'b1;
        rxparse_verdict[0].good       = 1'b1;
        rxparse_verdict[0].hit        = 1'b1;
        rxparse_verdict[0].session    = GY_SESS_W'(2);
        step(8);
      end
      if (out_beats[0].size() != nout) fail("foreign segment delivered");
      if (out_segs[0].size() != nseg) fail("foreign segment reported to the session");
      if (drops[0] != ndrop + 2) fail($sformatf("%0d drops counted, want 2", drops[0] - ndrop));
      check_ack(2, 0, "foreign segments");
      read_rcv(1, 2, now);
      if (now != rcv) fail("RCV.NXT moved by a foreign segment");
      // the same bytes on the session's own port are taken
      segment(1, 2, model_rcv[2], 8, .salt(50));
      tx_ack(1, 2, model_rcv[2]);
      end_test();
    end

    if (want("tcprx_synack_unacked")) begin
      begin_test("tcprx_synack_unacked");
      // SYN-ACKs in SYN-SENT whose SEG.ACK is not ISS + 1 are discarded with
      // nothing sent, RCV.NXT unchanged and no deframer clear
      close_session(6);
      configure(6, model_cfg_scale[6], model_mss[6], 0);
      session_hot[6].tcp_state = GY_TCP_SYN_SENT;
      segment(0, 6, 32'h8100_0000, 0, .syn(1), .ack(1), .ack_num(SND_NXT + 32'h1_0000));
      check_ack(6, 0, "SYN-ACK above SND.NXT");
      segment(0, 6, 32'h8100_0000, 0, .syn(1), .ack(1), .ack_num(SND_UNA));
      check_ack(6, 0, "SYN-ACK of ISS");
      segment(0, 6, 32'h8100_0000, 0, .syn(1), .ack(1), .ack_num(SND_UNA - 32'd7));
      check_ack(6, 0, "SYN-ACK below ISS");
      // before the SYN is sent no SEG.ACK acknowledges it
      session_hot[6].snd_nxt = SND_UNA;
      segment(0, 6, 32'h8100_0000, 0, .syn(1), .ack(1), .ack_num(SND_UNA));
      check_ack(6, 0, "SYN-ACK before the SYN");
      session_hot[6].snd_nxt = SND_NXT;
      // the SYN-ACK of the SYN opens the session
      segment(0, 6, 32'h8100_0000, 0, .syn(1), .ack(1), .ack_num(SND_NXT));
      check_ack(6, 1, "SYN-ACK of the SYN");
      session_hot[6].tcp_state = GY_TCP_ESTABLISHED;
      tx_ack(0, 6, model_rcv[6]);
      segment(0, 6, model_rcv[6], 30, .salt(51));
      tx_ack(0, 6, model_rcv[6]);
      end_test();
    end

    if (want("tcprx_ack_check")) begin
      begin_test("tcprx_ack_check");
      // Data without the ACK flag is dropped with no ACK, and data whose
      // SEG.ACK is above SND.NXT is dropped and answered, at RCV.NXT and
      // above it alike. Neither delivers, stores or moves RCV.NXT.
      open_session(1, 4, 32'h2400_0000);
      segment(1, 4, model_rcv[4], 3, .ack(0), .salt(52));
      check_ack(4, 0, "heartbeat without the ACK flag");
      segment(1, 4, model_rcv[4], 3, .ack_num(SND_NXT + 32'd1), .salt(53));
      check_ack(4, 1, "heartbeat acknowledging SND.NXT + 1");
      tx_ack(1, 4, model_rcv[4]);
      segment(1, 4, model_rcv[4], 3, .lane0(2), .ack_num(SND_NXT + 32'd5000), .salt(54));
      check_ack(4, 1, "heartbeat acknowledging SND.NXT + 5000");
      tx_ack(1, 4, model_rcv[4]);
      segment(1, 4, model_rcv[4] - 10, 40, .ack(0), .salt(55));
      segment(1, 4, model_rcv[4] + 100, 40, .ack(0), .salt(56));
      check_ack(4, 0, "gap without the ACK flag");
      segment(1, 4, model_rcv[4] + 100, 40, .ack_num(SND_NXT + 32'd2), .salt(57));
      check_ack(4, 1, "gap acknowledging beyond SND.NXT");
      tx_ack(1, 4, model_rcv[4]);
      if (u_dut.ooo_runs[4][0].valid) fail("segment held in the store");
      segment(1, 4, model_rcv[4], 0, .fin(1), .ack(0));
      if (out_segs[1][out_segs[1].size()-1].seg.fin) fail("FIN without the ACK flag passed on");
      check_ack(4, 0, "FIN without the ACK flag");
      // an old SEG.ACK is no reason to drop
      segment(1, 4, model_rcv[4], 3, .ack_num(SND_UNA - 32'd100), .salt(58));
      segment(1, 4, model_rcv[4], 3, .salt(59));
      tx_ack(1, 4, model_rcv[4]);
      end_test();
    end

    if (want("tcprx_ack_sent")) begin
      logic [31:0] cancel_end;
      logic [31:0] beat_end;
      logic [31:0] hb_end;
      begin_test("tcprx_ack_sent");
      // SEG.ACK is checked against every byte committed on the port before
      // the header, although session_hot shows SND.NXT without those frames
      open_session(0, 3, 32'h3300_0000);
      cancel_end = SND_NXT + 32'd19;
      beat_end   = cancel_end + 32'd3;
      hb_end     = beat_end + 32'd3;

      // a cancel committed in the cycle before the header, and the answer
      // that acknowledges it
      tx_commit(0, 3, GY_TXK_ORDER, SND_NXT, 19);
      note_sent(3, cancel_end);
      segment(0, 3, model_rcv[3], 19, .ack_num(cancel_end), .salt(60));
      if (model_rcv[3] != 32'h3300_0001 + 32'd19) fail("answer to the cancel not taken");
      // one byte beyond what was sent is dropped and acknowledged
      segment(0, 3, model_rcv[3], 19, .ack_num(cancel_end + 32'd1), .salt(61));
      check_ack(3, 1, "SEG.ACK above the cancel's end");
      tx_ack(0, 3, model_rcv[3]);

      // a heartbeat committed three cycles before the header
      tx_commit(0, 3, GY_TXK_HEARTBEAT, cancel_end, 3);
      note_sent(3, beat_end);
      step(3);
      segment(0, 3, model_rcv[3], 3, .ack_num(beat_end), .salt(62));
      segment(0, 3, model_rcv[3], 3, .ack_num(beat_end + 32'd1000), .salt(63));
      check_ack(3, 1, "SEG.ACK above the heartbeat's end");
      tx_ack(0, 3, model_rcv[3]);

      // a frame committed in the header's own cycle is not yet counted
      tx_commit(0, 3, GY_TXK_HEARTBEAT, beat_end, 3, .later(1));
      segment(0, 3, model_rcv[3], 3, .ack_num(hb_end), .salt(64));
      check_ack(3, 1, "SEG.ACK of a frame committed with the header");
      note_sent(3, hb_end);
      tx_ack(0, 3, model_rcv[3]);
      segment(0, 3, model_rcv[3], 3, .ack_num(hb_end), .salt(65));

      // once session_hot shows the frames the same rule holds
      catch_up(3);
      step(8);
      segment(0, 3, model_rcv[3], 3, .ack_num(hb_end), .salt(66));
      segment(0, 3, model_rcv[3], 3, .ack_num(hb_end + 32'd1), .salt(67));
      check_ack(3, 1, "SEG.ACK above SND.NXT once shown");
      tx_ack(0, 3, model_rcv[3]);
      session_hot[3].snd_nxt = SND_NXT;
      end_test();
    end

    if (want("tcprx_synack_sent")) begin
      logic [31:0] iss;
      begin_test("tcprx_synack_sent");
      // A SYN-ACK of ISS + 1 is taken when the SYN committed on the port
      // before its header, although session_hot still shows SND.NXT = ISS
      iss = 32'h5500_0000;
      close_session(7);
      configure(7, model_cfg_scale[7], model_mss[7], 1);
      session_hot[7].tcp_state = GY_TCP_SYN_SENT;
      session_hot[7].snd_una   = iss;
      session_hot[7].snd_nxt   = iss;

      // a SYN committed in the header's own cycle is not yet sent for it
      tx_commit(1, 7, GY_TXK_SYN, iss, 0, .later(1));
      segment(1, 7, 32'h9100_0000, 0, .syn(1), .ack(1), .ack_num(iss + 32'd1));
      check_ack(7, 0, "SYN-ACK with the SYN's commit");
      note_sent(7, iss + 32'd1);
      segment(1, 7, 32'h9100_0000, 0, .syn(1), .ack(1), .ack_num(iss + 32'd2));
      check_ack(7, 0, "SYN-ACK above ISS + 1");

      // the next connection's SYN commits in the cycle before the header
      close_session(7);
      iss = iss + 32'h0100_0000;
      session_hot[7].tcp_state = GY_TCP_SYN_SENT;
      session_hot[7].snd_una   = iss;
      session_hot[7].snd_nxt   = iss;
      model_sent_new[7]        = 0;
      tx_commit(1, 7, GY_TXK_SYN, iss, 0);
      note_sent(7, iss + 32'd1);
      segment(1, 7, 32'h9200_0000, 0, .syn(1), .ack(1), .ack_num(iss + 32'd1));
      check_ack(7, 1, "SYN-ACK of the SYN");
      if (model_rcv[7] != 32'h9200_0001) fail("SYN-ACK of the SYN not taken");
      catch_up(7);
      session_hot[7].tcp_state = GY_TCP_ESTABLISHED;
      session_hot[7].snd_una   = iss + 32'd1;
      tx_ack(1, 7, model_rcv[7]);
      segment(1, 7, model_rcv[7], 30, .ack_num(iss + 32'd1), .salt(68));
      tx_ack(1, 7, model_rcv[7]);
      session_hot[7].snd_una = SND_UNA;
      session_hot[7].snd_nxt = SND_NXT;
      end_test();
    end

    if (want("tcprx_synack_stale")) begin
      logic [31:0] old_end;
      logic [31:0] iss;
      bit          held;
      begin_test("tcprx_synack_stale");
      // The old connection's last commit is still held after a session
      // reset, ahead of the new ISS. A SYN-ACK acknowledging its end is
      // discarded until the new SYN commits, and then ISS + 1 is taken.
      close_session(1);
      open_session(0, 1, 32'h5600_0000);
      old_end = SND_NXT + 32'd19;
      tx_commit(0, 1, GY_TXK_ORDER, SND_NXT, 19);
      note_sent(1, old_end);
      step(2);

      // reset, and a new ISS with the old end above it
      close_session(1);
      iss = old_end - 32'd1000;
      configure(1, model_cfg_scale[1], model_mss[1], 0);
      session_hot[1].tcp_state = GY_TCP_SYN_SENT;
      session_hot[1].snd_una   = iss;
      session_hot[1].snd_nxt   = iss;
      model_sent_new[1]        = 0;

      // the old end is held, and a SYN-ACK of it is no SYN-ACK of this SYN
      held = 0;
      for (int e = 0; e < $size(u_dut.g_recent[0].u_recent.entry_q); e++) begin
        if (u_dut.g_recent[0].u_recent.entry_q[e].valid
            && int'(u_dut.g_recent[0].u_recent.entry_q[e].session) == 1
            && u_dut.g_recent[0].u_recent.entry_q[e].end_seq == old_end) begin
          held = 1;
        end
      end
      if (!held) fail("old connection's commit not held at the SYN-ACK");
      segment(0, 1, 32'h9300_0000, 0, .syn(1), .ack(1), .ack_num(old_end));
      check_ack(1, 0, "SYN-ACK of the old connection's end");
      if (model_rcv[1] != '0) fail("SYN-ACK of the old connection's end taken");

      // the new SYN commits, and the SYN-ACK of ISS + 1 opens the session
      tx_commit(0, 1, GY_TXK_SYN, iss, 0);
      note_sent(1, iss + 32'd1);
      segment(0, 1, 32'h9400_0000, 0, .syn(1), .ack(1), .ack_num(iss + 32'd1));
      check_ack(1, 1, "SYN-ACK of the new SYN");
      if (model_rcv[1] != 32'h9400_0001) fail("SYN-ACK of the new SYN not taken");
      catch_up(1);
      session_hot[1].tcp_state = GY_TCP_ESTABLISHED;
      session_hot[1].snd_una   = iss + 32'd1;
      tx_ack(0, 1, model_rcv[1]);
      segment(0, 1, model_rcv[1], 30, .ack_num(iss + 32'd1), .salt(69));
      tx_ack(0, 1, model_rcv[1]);
      session_hot[1].snd_una = SND_UNA;
      session_hot[1].snd_nxt = SND_NXT;
      model_sent[1]          = SND_NXT;
      end_test();
    end

    step(4);
    $finish;
  end

endmodule
