// =============================================================================
// tb_tests_stamp.svh : Late first transfers, stamps and session resets
// =============================================================================

  // ---- Start characters ahead of a first transfer ----------------------------------------

  // A live segment whose first byte is on xgmii_rx in cycle c has its first
  // transfer in c + 5. A start character in c + 1 or earlier is stamped in
  // time to replace the port's stamp before that byte reaches the deframer,
  // and a segment's own start lies at least 12 cycles before its first
  // transfer, so a start 4 to 11 cycles before it belongs to a later frame.
  localparam int STAMP_NEAR = 4;
  localparam int STAMP_FAR  = 11;

  longint stamp_starts[PORTS][$];
  int     stamp_late_first;

  always @(posedge clk) begin : stamp_monitor
    if (rst_n && !finished) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int lane = 0; lane < 8; lane += 4)
          if (xgmii_rx_ctrl[p][lane] && xgmii_rx_data[p][8*lane+:8] == GY_XGMII_START)
            stamp_starts[p].push_back(cycle);
        while (stamp_starts[p].size() != 0 && stamp_starts[p][0] + STAMP_FAR < cycle)
          void'(stamp_starts[p].pop_front());
        if (dec_tvalid[p] && dec_tuser[p].seg_first && !dec_tuser[p].drained &&
            dec_tkeep[p] != '0)
          foreach (stamp_starts[p][i])
            if (stamp_starts[p][i] + STAMP_NEAR <= cycle) begin
              stamp_late_first++;
              break;
            end
      end
    end
  end

  // ---- Retransmission with new bytes at its end ------------------------------------------

  // The venue sends len bytes at RCV.NXT, loses the next extra bytes, and
  // sends the len bytes again moved up by extra, so only the last extra bytes
  // are new. A frame of new bytes follows at the 5-byte gap. The delivered
  // segment of the retransmission carries its own frame's timestamp, which
  // the environment compares with the model's stamp of its start character.
  task automatic stamp_case(input int len, input int extra, input int behind);
    /*verilator no_inline_task*/
    int h = rx_next_off(0);
    rx_new(0, len, SEG_GOOD, 1'b0);
    rx_new(0, extra, SEG_BAD_FCS, 1'b0);
    if (gy_env_peer_range(0, h + extra, len, SEG_GOOD) != len)
      fail($sformatf("venue could not send offsets %0d to %0d again", h + extra,
                     h + extra + len));
    if (gy_env_peer_segment(0, behind, SEG_GOOD) != behind)
      fail($sformatf("venue could not send %0d bytes behind the retransmission", behind));
    wait_cycles(RX_SETTLE);
    if (gy_env_model_query(0, MODEL_COMMITTED) != rx_next_off(0))
      fail($sformatf("retransmission of %0d bytes with %0d new: %0d of %0d bytes delivered",
                     len, extra, gy_env_model_query(0, MODEL_COMMITTED), rx_next_off(0)));
  endtask

  // Lengths over eight lanes put the last new byte in every lane, for starts
  // in lane 0 and lane 4, so some first transfers follow the next frame's
  // start character by 4 cycles.
  task automatic t_rx_stamp_late();
    /*verilator no_inline_task*/
    reset_and_wait();
    rx_open(0);
    rx_manual(0, 12);
    gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, 500);
    stamp_late_first = 0;
    for (int extra = 1; extra <= 2; extra++)
      for (int len = 100; len < 116; len++) stamp_case(len, extra, 64);
    if (stamp_late_first == 0)
      fail("no delivered segment had its first transfer after the next frame's start");
    $display("MEASURE %s late_first_transfers=%0d", run_name, stamp_late_first);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test(RX_ALLOW);
  endtask

  // ---- Session reset at a drained first transfer -----------------------------------------

  // Cycles in which the deframer clear of a session reset reaches gy_frame
  // with the first beat of a segment of that session. That segment has its
  // first transfer on dec_tdata 2 cycles later and must end with a kill mark
  // (section 4.9.3).
  int     reset_first_meets;
  longint reset_first_out[PORTS];
  bit     reset_first_open[PORTS];

  always @(posedge clk) begin : reset_first_monitor
    if (rst_n && !finished)
      for (int p = 0; p < PORTS; p++) begin
        if (u_dut.tcprx_frame_clear_valid && u_dut.tcprx_frame_beat[p].valid &&
            u_dut.tcprx_frame_beat[p].first &&
            u_dut.tcprx_frame_beat[p].session == u_dut.tcprx_frame_clear_session) begin
          reset_first_meets++;
          reset_first_out[p] = cycle + 2;
        end
        if (dec_tvalid[p] && dec_tuser[p].seg_first && cycle == reset_first_out[p])
          reset_first_open[p] = 1'b1;
        if (dec_tvalid[p] && dec_tlast[p] && reset_first_open[p]) begin
          reset_first_open[p] = 1'b0;
          if (!dec_tuser[p].kill)
            fail($sformatf("port %0d: a segment whose first beat met its session's clear was not killed",
                           p));
        end
      end
  end

  // A live segment fills the hole below a held run of 15 bytes, so the run
  // drains right behind it, and SESSION_CMD resets the session offset cycles
  // after the venue sends it. Over the sweep one reset arrives in the cycle
  // after the drain selects the run's first transfer, which reaches the
  // deframer with the clear. Every drained segment must end as section 4.9.3
  // of the Interface Specification gives it, which the environment and the
  // bound checkers watch, and the session opens again after each reset.
  task automatic t_rx_reset_first();
    /*verilator no_inline_task*/
    int h;
    bit ok;
    reset_and_wait();
    rx_open(0);
    reset_first_meets = 0;
    for (int offset = 38; offset < 70; offset++) begin
      rx_manual(0, 2);
      gy_env_peer(0, PEER_SET_RX_GAP, 5, 5, 0);
      h = rx_next_off(0);
      rx_new(0, 186, SEG_BAD_FCS, 1'b0);
      rx_new(0, 15);
      void'(gy_env_peer_range(0, h, 186, SEG_GOOD));
      wait_cycles(offset);
      csr_write(R_SESSION_CMD, 32'd0 | (32'd3 << 8));
      gy_env_set_live(0, 0);
      wait_cycles(300);
      if (gy_env_peer_query(0, PEER_RST_RX) == 0)
        fail($sformatf("no RST after the session reset %0d cycles after the fill", offset));
      gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
      open_session(0, ok);
      if (!ok) finish_test("");
    end
    if (reset_first_meets == 0) fail("no session reset met a drained first transfer");
    $display("MEASURE %s resets_at_first_transfer=%0d", run_name, reset_first_meets);
    rx_manual(0, 2);
    rx_new(0, 700, SEG_GOOD, 1'b0);
    gy_env_peer(0, PEER_SET_SEGMENTATION, 1, 1, 1460);
    rx_finish(0);
    finish_test({RX_ALLOW, ",same ports,reset"});
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------

  task automatic run_stamp_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "rx_stamp_late": t_rx_stamp_late();
      "rx_reset_first": t_rx_reset_first();
      default:         found = 1'b0;
    endcase
  endtask
