// =============================================================================
// tb_tests_accept.svh : Segment acceptance and store read-port tests
// =============================================================================

  // ---- Heavy impairment on one port -----------------------------------------------------

  // Three sessions of port 0 under 5% loss, 5% duplication and 30%
  // reordering, so that merges, readiness checks and drained run ends of
  // different sessions crowd the run read port of the store.
  task automatic t_rx_ooo_impair();
    /*verilator no_inline_task*/
    localparam int SESSIONS_USED = 3;
    max_cycles = 8_000_000;
    reset_and_wait();
    for (int s = 0; s < SESSIONS_USED; s++)
      rx_open(s, 0, 32'h6000_0000 + 32'(s) * 32'h0100_0000);
    gy_env_peer(0, PEER_SET_RTO, 50000, 0, 0);
    gy_env_peer(0, PEER_SET_REORDER_DEPTH, 4, 0, 0);
    gy_env_peer(0, PEER_SET_IMPAIR, 50, 50, 300);
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < SESSIONS_USED; s++) begin
        gy_env_peer(s, PEER_SET_SEGMENTATION, 1, 1, round == 0 ? 400 : 60);
        venue_mix(s, 100, round == 0);
      end
      for (int s = 0; s < SESSIONS_USED; s++) quiesce(s, 1500000);
    end
    gy_env_peer(0, PEER_SET_IMPAIR, 0, 0, 0);
    for (int s = 0; s < SESSIONS_USED; s++) begin
      rx_finish(s, 1'b0);
      check_tcp_registers(s);
    end
    $display("MEASURE %s drained_bytes=%0d drained_runs=%0d", run_name,
             gy_env_model_query(0, MODEL_DRAINED_BYTES), gy_env_model_query(0, MODEL_DRAINED_RUNS));
    if (gy_env_model_query(0, MODEL_DRAINED_BYTES) == 0)
      fail("no byte came from the out-of-order store");
    finish_test({RX_ALLOW, ",partial acknowledgement"});
  endtask

  // ---- SYN-ACK in SYN-SENT that does not acknowledge the SYN ----------------------------

  // The venue leaves the SYN unanswered and then sends SYN-ACKs whose ACK is
  // ISS + 1 + 0x10000, ISS and ISS - 4. RFC 9293, section 3.10.7.3, discards
  // each, and the engine sends no RST (Interface Specification, section
  // 5.2), so nothing leaves the port and the session stays in SYN-SENT.
  task automatic t_accept_synack_unacked();
    /*verilator no_inline_task*/
    localparam int SYNACK_QUIET = 2000;
    longint offsets[3] = '{longint'(32'h0001_0000), -1, -5};
    bit     ok;
    max_cycles = 1_500_000;
    rst_session(32'h03E8_03E8, (32'd2 << 16) | 32'd1);
    gy_env_peer(0, PEER_SET_REFUSE_SYN, 2, 0, 0);
    session_cmd(0, 1);
    gy_env_recon_open(0);
    wait_peer_count(0, PEER_SYNS, 0, 5000, ok);
    if (!ok) fail("no SYN after the open command");
    rst_state(0, int'(GY_TCP_SYN_SENT), "syn_sent");
    foreach (offsets[i]) begin
      logic [31:0] state_now;
      longint      frames = gy_env_model_query(0, MODEL_TX_GOOD_0);
      longint      t0 = cycle;
      gy_env_peer(0, PEER_SEND_SYNACK_AT, offsets[i], 0, 0);
      wait_until(t0 + SYNACK_QUIET);
      if (gy_env_model_query(0, MODEL_TX_GOOD_0) != frames)
        fail($sformatf("SYN-ACK with ACK %0d from ISS + 1: the engine sent %0d frames",
                       offsets[i], gy_env_model_query(0, MODEL_TX_GOOD_0) - frames));
      session_state(0, state_now);
      if (state_now[3:0] != 4'(GY_TCP_SYN_SENT))
        fail($sformatf("SYN-ACK with ACK %0d from ISS + 1: state %h", offsets[i], state_now[9:0]));
      $display("MEASURE %s synack ack_offset=%0d frames_sent=%0d state=%h", run_name, offsets[i],
               gy_env_model_query(0, MODEL_TX_GOOD_0) - frames, state_now[9:0]);
    end
    // tshark reads a SYN-ACK whose ACK passes ISS + 1 as one that accepts
    // TCP Fast Open data
    finish_test({RST_ALLOW, ",SYN-ACK accepting TFO data"});
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------

  task automatic run_accept_test(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "rx_ooo_impair": t_rx_ooo_impair();
      "synack_unacked": t_accept_synack_unacked();
      default:         found = 1'b0;
    endcase
  endtask
