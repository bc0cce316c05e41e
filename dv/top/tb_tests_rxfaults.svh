// =============================================================================
// tb_tests_rxfaults.svh : Receive timestamp, acceptance and drain edge tests
// =============================================================================

  // ---- Helpers -------------------------------------------------------------------------

  localparam logic [7:0] TCP_FLAG_PSH = 8'h08;
  localparam logic [7:0] TCP_FLAG_ACK = 8'h10;
  localparam logic [7:0] TCP_FLAG_RST = 8'h04;

  // Frame byte 47 is the TCP flags byte of an untagged frame, and the start
  // character and preamble come before frame byte 0.
  localparam int TX_FLAGS_INDEX = 8 + 47;

  // Waits for the engine's next RST on a port and returns its start cycle
  task automatic wait_tx_rst(input int port, input int limit, output longint start);
    /*verilator no_inline_task*/
    longint frame_start = -1;
    int     start_lane = 0;
    start = -1;
    for (int n = 0; n < limit && start < 0; n++) begin
      @(posedge clk);
      for (int lane = 0; lane < 8; lane++) begin
        int index;
        if (xgmii_tx_ctrl[port][lane] && xgmii_tx_data[port][8*lane+:8] == GY_XGMII_START) begin
          frame_start = cycle;
          start_lane = lane;
        end
        if (frame_start < 0) continue;
        index = int'(cycle - frame_start) * 8 + lane - start_lane;
        if (index == TX_FLAGS_INDEX && !xgmii_tx_ctrl[port][lane] &&
            (xgmii_tx_data[port][8*lane+:8] & TCP_FLAG_RST) != 0)
          start = frame_start;
      end
    end
  endtask

  // Venue RCV.NXT as the engine's ACK of a duplicate byte shows it
  task automatic rx_probe_nxt(input int s, output int unsigned nxt);
    /*verilator no_inline_task*/
    longint acks = gy_env_peer_query(s, PEER_ENG_ACKS);
    void'(gy_env_peer_range(s, 0, 1, SEG_GOOD));
    wait_cycles(RX_SETTLE);
    if (gy_env_peer_query(s, PEER_ENG_ACKS) == acks)
      fail($sformatf("session %0d: no immediate ACK for a duplicate byte", s));
    nxt = 32'(gy_env_peer_query(s, PEER_SND_UNA));
  endtask

  // ---- Timestamp of a segment whose new bytes come late in its frame ----------------------

  // Bytes [off, off + L + k) are lost, [off, off + L) is delivered, and then
  // [off + k, off + L + k) arrives with only its last k bytes new and a new
  // segment behind it at the shortest gap. The segment delivered from the
  // overlap carries the stamp of its own start character, which the
  // environment checks on every first transfer.
  task automatic t_rx_stamp_overlap();
    /*verilator no_inline_task*/
    int lengths[8] = '{60, 120, 180, 233, 256, 290, 400, 700};
    int checked = 0;
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 32);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, 500);
    for (int round = 0; round < 2; round++)
      foreach (lengths[i])
        for (int k = 1; k <= 2; k++) begin
          int off = rx_next_off(0);
          int len = lengths[i] + round;
          longint first = gy_env_model_query(0, MODEL_COMMITTED);
          void'(gy_env_peer_segment(0, len + k, SEG_BAD_FCS));
          wait_cycles(RX_SETTLE);
          rx_again(0, off, len);
          if (gy_env_peer_range(0, off + k, len, SEG_GOOD) != len)
            fail($sformatf("venue could not send offsets %0d to %0d", off + k, off + k + len));
          if (gy_env_peer_segment(0, 40, SEG_GOOD) != 40)
            fail("venue could not send the segment behind the overlap");
          wait_cycles(RX_SETTLE);
          if (gy_env_model_query(0, MODEL_COMMITTED) != first + len + k + 40)
            fail($sformatf("length %0d overlap %0d: %0d bytes committed, %0d sent", len, k,
                           gy_env_model_query(0, MODEL_COMMITTED) - first, len + k + 40));
          checked++;
        end
    $display("MEASURE %s overlap_cases=%0d", run_name, checked);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Data that fails the ACK check ------------------------------------------------------------

  // A 3-byte HEARTBEAT at RCV.NXT with the given flags and Ack field must be
  // dropped: nothing committed on the stream, RCV.NXT unchanged and, when
  // want_ack is set, an ACK of RCV.NXT. The venue's retransmission with a
  // good ACK is then delivered.
  task automatic rx_bad_ack_case(input int s, input logic [7:0] flags, input int ack_off,
                                 input bit want_ack);
    /*verilator no_inline_task*/
    int          port = session_port[s];
    int          off = rx_next_off(s);
    int unsigned base = rx_viss[s] + 32'd1;
    int unsigned nxt;
    longint      acks = gy_env_peer_query(s, PEER_ENG_ACKS);
    longint      commit_at = -1;
    string       what = $sformatf("HEARTBEAT at RCV.NXT with flags %02h and Ack SND.NXT + %0d",
                                  flags, ack_off);
    gy_env_peer(s, PEER_SEND_HEARTBEAT, 0, 0, 0);
    gy_env_peer(s, PEER_PUSH_FLAGS, 3, longint'(flags), longint'(ack_off));
    if (rx_next_off(s) != off + 3) fail($sformatf("venue could not send the %s", what));
    for (int n = 0; n < RX_SETTLE; n++) begin
      @(posedge clk);
      if (dec_tvalid[port] && dec_tlast[port] && dec_tuser[port].session == 6'(s) &&
          dec_tuser[port].commit && commit_at < 0)
        commit_at = cycle;
    end
    if (commit_at >= 0)
      fail($sformatf("session %0d: %s committed on the decoded stream in cycle %0d, expected dropped",
                     s, what, commit_at));
    if (want_ack) begin
      for (int n = 0; n < 20000 && gy_env_peer_query(s, PEER_ENG_ACKS) == acks; n += 50)
        wait_cycles(50);
      if (gy_env_peer_query(s, PEER_ENG_ACKS) == acks)
        fail($sformatf("session %0d: no ACK after the %s", s, what));
      else if (32'(gy_env_peer_query(s, PEER_SND_UNA)) != base + 32'(off))
        fail($sformatf("session %0d: ACK %h after the %s, expected RCV.NXT %h", s,
                       32'(gy_env_peer_query(s, PEER_SND_UNA)), what, base + 32'(off)));
    end
    rx_probe_nxt(s, nxt);
    if (nxt != base + 32'(off))
      fail($sformatf("session %0d: RCV.NXT %h after the %s, expected %h", s, nxt, what,
                     base + 32'(off)));
    rx_again(s, off, 3);
    if (gy_env_model_query(s, MODEL_COMMITTED) != off + 3)
      fail($sformatf("session %0d: retransmission after the %s not delivered", s, what));
  endtask

  task automatic rx_bad_ack_open();
    /*verilator no_inline_task*/
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 0);
    gy_env_peer(0, PEER_SEND_HEARTBEAT, 0, 0, 0);
    rx_new(0, 3, SEG_GOOD, 1'b0);
    quiesce(0, 200000, 1'b1);
  endtask

  // RFC 9293, section 3.10.7.4: if the ACK bit is off, drop the segment
  task automatic t_rx_no_ack_bit();
    /*verilator no_inline_task*/
    rx_bad_ack_open();
    rx_bad_ack_case(0, TCP_FLAG_PSH, 0, 1'b0);
    rx_bad_ack_case(0, 8'h00, 0, 1'b0);
    rx_finish(0, 1'b0);
    finish_test(RX_ALLOW);
  endtask

  // RFC 9293, section 3.10.7.4: SEG.ACK above SND.NXT draws an ACK and the
  // segment is dropped
  task automatic t_rx_ack_above_nxt();
    /*verilator no_inline_task*/
    int offsets[4] = '{1, 2, 1460, 5000};
    rx_bad_ack_open();
    foreach (offsets[i]) rx_bad_ack_case(0, TCP_FLAG_ACK | TCP_FLAG_PSH, offsets[i], 1'b1);
    rx_finish(0, 1'b0);
    finish_test(RX_ALLOW);
  endtask

  // ---- LOGIN_ACCEPT before a framing error in one segment ------------------------------------

  // A first connection leaves an order the venue never answers, and a
  // session reset ends it. In the next connection one venue segment holds
  // the LOGIN_ACCEPT and four LOGOUTs, the last of which is the fifth
  // session message, a framing error at its last byte. The accept ends
  // before the error lane, so its record is taken when the segment commits
  // (section 4.4): SESSION_OUT_VSEQ takes its figure and the sweep reports
  // the order lost. The first LOGOUT's record is taken before the error, so
  // the venue has logged out and the session resets the connection with an
  // RST and sends no LOGOUT of its own.
  task automatic t_login_accept_framing_error();
    /*verilator no_inline_task*/
    localparam int unsigned ACCEPT_NEXT = 1;
    localparam longint unsigned ORDER_ID = 64'h0174;
    ord_req_t    r;
    ord_res_t    res;
    logic [31:0] vseq;
    int          n;
    longint      rst_before;
    reset_and_wait();
    note_session(0, 0, 1'b0);
    rx_viss[0] = 32'h7000_0000;
    setup_session(0, 0, 1'b0, 32'h1000_0000, 32'h7000_0000);
    quiesce(0);
    gy_env_peer(0, PEER_SET_AUTO_REPLY, 0, 0, 0);
    r = new_order(0, ORDER_ID);
    do_order(r, res);
    wait_cycles(2000);
    csr_write(R_SESSION_CMD, 32'd0 | (32'd3 << 8));
    gy_env_set_live(0, 0);
    gy_env_recon_disarm(0);
    for (n = 0; n < 20000 && gy_env_peer_query(0, PEER_RST_RX) == 0; n += 20) wait_cycles(20);
    if (gy_env_peer_query(0, PEER_RST_RX) == 0) fail("no RST after the session reset");
    wait_cycles(400);

    gy_env_peer(0, PEER_SET_SEGMENTATION, 0, 1, 1460);
    gy_env_peer(0, PEER_SET_ACCEPT_FIGURE, ACCEPT_NEXT, 0, 0);
    csr_write(R_SESSION_CMD, 32'd0 | (32'd1 << 8));
    gy_env_recon_open(0);
    for (n = 0; n < 40000 && gy_env_peer_query(0, PEER_LOGINS) < 2; n += 20) wait_cycles(20);
    if (gy_env_peer_query(0, PEER_LOGINS) < 2) begin
      fail("no LOGIN from the engine in the second connection");
      finish_test("");
    end
    rst_before = gy_env_peer_query(0, PEER_RST_RX);
    for (int i = 0; i < 4; i++) gy_env_peer(0, PEER_SEND_LOGOUT, 0, 0, 0);
    if (gy_env_peer_segment(0, 11 + 4 * 3, SEG_GOOD) != 11 + 4 * 3)
      fail("venue could not send the LOGIN_ACCEPT and four LOGOUTs in one segment");
    wait_cycles(RX_SETTLE);
    if (gy_env_model_query(0, MODEL_FRAME_ERR) == 0)
      fail("the model finds no framing error in the segment");
    csr_write(R_SESSION_SELECT, 32'd0);
    csr_read(R_OUT_VSEQ, vseq);
    if (vseq != ACCEPT_NEXT || gy_env_model_query(0, MODEL_OUT_VSEQ) != ACCEPT_NEXT)
      fail($sformatf({"SESSION_OUT_VSEQ %0d after a LOGIN_ACCEPT naming %0d before a framing ",
                      "error in its segment, model %0d"}, vseq, ACCEPT_NEXT,
                     gy_env_model_query(0, MODEL_OUT_VSEQ)));
    for (n = 0; n < 20000 && gy_env_model_query(0, MODEL_EVT_PENDING) != 0; n += 50)
      wait_cycles(50);
    if (gy_env_model_query(0, MODEL_EVT_PENDING) != 0)
      fail($sformatf("no lost-order sweep after the LOGIN_ACCEPT: order %0d not reported LOST",
                     ORDER_ID));
    for (n = 0; n < 40000 && gy_env_peer_query(0, PEER_RST_RX) == rst_before; n += 50)
      wait_cycles(50);
    if (gy_env_peer_query(0, PEER_RST_RX) == rst_before)
      fail("no RST from the engine after the committed framing error");
    wait_cycles(2000);
    if (gy_env_peer_query(0, PEER_LOGOUTS_RX) != 0)
      fail("the engine sent a LOGOUT to a venue that had logged out before the framing error");
    finish_test({RX_ALLOW, ",same ports,reset"});
  endtask

  // ---- Session reset at the first beat of a drained segment ------------------------------------

  // Four runs above a lost segment of 186 bytes, across the venue's 2^32
  // wrap, the first 15 bytes long. The lost segment arrives again and the
  // first run drains behind it. SESSION_CMD reset is written around that
  // segment's terminate, stepped one cycle at a time from its verdict to
  // past the drain, and the runs are moved over the lanes by a short
  // segment first. The reset precedes the engine's RST (section 5.2), and a
  // drained segment commits only when the reset comes in d - 1 or later, d
  // being the cycle of its last transfer, so a commit after the RST's start
  // character is a fault.
  // The write starts this many cycles after the start character of the
  // segment ahead of the drain, and later by one cycle per step. An earlier
  // reset cancels that segment (section 4.5), which the environment would
  // take for a good frame killed.
  localparam int FIRST_BEAT_WRITE = 22;
  localparam int FIRST_BEAT_STEPS = 16;

  task automatic t_rx_ooo_reset_first_beat();
    /*verilator no_inline_task*/
    int lost[4] = '{186, 20, 20, 20};
    int held[4] = '{15, 30, 30, 30};
    bit ok;
    reset_and_wait();
    rx_open(0, 0, 32'hFFFF_FF33);
    for (int shift = 0; shift < 4; shift++)
      for (int delay = 0; delay < FIRST_BEAT_STEPS; delay++) begin
        int     h;
        longint term;
        longint written;
        longint rst_start;
        longint commit_at;
        int     commits;
        int     kills;
        rx_manual(0, 1);
        if (shift > 0) rx_new(0, shift, SEG_GOOD, 1'b0);
        h = rx_next_off(0);
        for (int run = 0; run < 4; run++) begin
          void'(gy_env_peer_segment(0, lost[run], SEG_BAD_FCS));
          void'(gy_env_peer_segment(0, held[run], SEG_GOOD));
        end
        wait_cycles(1200);
        if (gy_env_model_query(0, MODEL_RX_RUNS) != 4)
          fail($sformatf("shift %0d delay %0d: the model holds %0d runs, 4 intended", shift,
                         delay, gy_env_model_query(0, MODEL_RX_RUNS)));
        term = gy_env_model_query(0, MODEL_SEG_TERM_AT);
        written = -1;
        rst_start = -1;
        commit_at = -1;
        commits = 0;
        kills = 0;
        fork
          begin
            longint start = gy_env_peer_query(0, PEER_SEG_START_AT);
            void'(gy_env_peer_range(0, h, lost[0], SEG_GOOD));
            while (gy_env_peer_query(0, PEER_SEG_START_AT) == start) @(posedge clk);
            start = gy_env_peer_query(0, PEER_SEG_START_AT);
            wait_until(start + FIRST_BEAT_WRITE + delay);
            csr_write(R_SESSION_CMD, 32'd0 | (32'd3 << 8));
            written = cycle;
          end
          wait_tx_rst(0, 1000, rst_start);
          for (int n = 0; n < 1000; n++) begin
            @(posedge clk);
            if (dec_tvalid[0] && dec_tlast[0] && dec_tuser[0].drained &&
                dec_tuser[0].session == 6'd0) begin
              if (dec_tuser[0].commit) begin
                commits++;
                commit_at = cycle;
              end
              if (dec_tuser[0].kill) kills++;
            end
          end
        join
        term = gy_env_model_query(0, MODEL_SEG_TERM_AT);
        gy_env_set_live(0, 0);
        $display("MEASURE %s shift %0d delay %0d response %0d rst %0d commits %0d kills %0d at %0d",
                 run_name, shift, delay, written - term, rst_start - term, commits, kills,
                 commit_at - term);
        if (rst_start < 0)
          fail($sformatf("shift %0d delay %0d: no RST after the session reset", shift, delay));
        else if (commit_at > rst_start)
          fail($sformatf({"shift %0d delay %0d: drained segment committed in cycle %0d, after ",
                          "the RST started in cycle %0d, expected a kill mark"}, shift, delay,
                         commit_at, rst_start));
        wait_cycles(100);
        gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
        open_session(0, ok);
        if (!ok) finish_test("");
        quiesce(0);
      end
    rx_manual(0, 2);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test({RX_ALLOW, ",same ports,reset"});
  endtask

  // ---- Merge checks and drain ends of three sessions ---------------------------------------------

  // Three sessions of one port under heavy loss, duplication and
  // reordering, so that merges and drained run ends of different sessions
  // crowd the run read port. Every venue byte must reach the stream once
  // and in order.
  task automatic t_rx_ooo_merge_drain();
    /*verilator no_inline_task*/
    max_cycles = 8_000_000;
    reset_and_wait();
    for (int s = 0; s < 3; s++)
      rx_open(s, 0, s == 1 ? 32'hFFFF_E000 : 32'h7000_0000 + 32'(s) * 32'h0100_0000);
    gy_env_peer(0, PEER_SET_RTO, 50000, 0, 0);
    gy_env_peer(0, PEER_SET_REORDER_DEPTH, 4, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, 50, 50, 300);
    for (int s = 0; s < 3; s++) begin
      gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, 400);
      venue_mix(s, 100, 1'b1);
    end
    for (int s = 0; s < 3; s++) quiesce(s, 1500000);
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    for (int s = 0; s < 3; s++) begin
      rx_finish(s, 1'b0);
      check_tcp_registers(s);
    end
    $display("MEASURE %s drained_bytes=%0d drained_runs=%0d", run_name,
             gy_env_model_query(0, MODEL_DRAINED_BYTES), gy_env_model_query(0, MODEL_DRAINED_RUNS));
    if (gy_env_model_query(0, MODEL_DRAINED_BYTES) == 0)
      fail("no byte came from the out-of-order store");
    finish_test({RX_ALLOW, ",partial acknowledgement"});
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------

  task automatic run_rxfault_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "rx_stamp_overlap":            t_rx_stamp_overlap();
      "rx_no_ack_bit":               t_rx_no_ack_bit();
      "rx_ack_above_nxt":            t_rx_ack_above_nxt();
      "login_accept_framing_error":  t_login_accept_framing_error();
      "rx_ooo_reset_first_beat":     t_rx_ooo_reset_first_beat();
      "rx_ooo_merge_drain":          t_rx_ooo_merge_drain();
      default:                       found = 1'b0;
    endcase
  endtask
