// =============================================================================
// tb_rxparse.sv : gy_rxparse testbench driven by generated frames
// =============================================================================

module tb_rxparse;
  import gy_pkg::*;

  localparam int Ports = 2;
  localparam int Sessions = 64;
  localparam int MaxCycles = 400000;
  localparam int MaxErrors = 20;

  string test_name;
  string vector_file;
  int    errors;
  int    cycle;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---- Unit under test -----------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  gy_rx_beat_t    [Ports-1:0] mac_rxparse_beat;
  gy_rx_end_t     [Ports-1:0] mac_rxparse_end;
  gy_cam_wr_t                 csr_rxparse_cam_wr;
  gy_rxp_beat_t   [Ports-1:0] rxparse_tcprx_beat;
  gy_rx_hdr_t     [Ports-1:0] rxparse_tcprx_hdr;
  gy_rx_verdict_t [Ports-1:0] rxparse_verdict;

  gy_rxparse #(
      .PORTS   (Ports),
      .SESSIONS(Sessions)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mac_rxparse_beat  (mac_rxparse_beat),
      .mac_rxparse_end   (mac_rxparse_end),
      .csr_rxparse_cam_wr(csr_rxparse_cam_wr),
      .rxparse_tcprx_beat(rxparse_tcprx_beat),
      .rxparse_tcprx_hdr (rxparse_tcprx_hdr),
      .rxparse_verdict   (rxparse_verdict)
  );

  // ---- Vectors -------------------------------------------------------------------

  class frame_c;
    int           port;
    int           lane4;
    int           gap;
    int           fcs_good;
    int           drop;
    byte unsigned lanes        [$];
    int           total;
    // expected
    int           host;
    int           hit;
    int           session;
    int           good;
    int           ip_bad;
    int           tcp_bad;
    int           full;
    int           flags;
    int unsigned  seq;
    int unsigned  ack;
    int           window_valid;
    int           window;
    int           pay_len;
    int           mss_valid;
    int           mss;
    int           ws_valid;
    int           ws;
    int           vlan;
    byte unsigned payload      [$];
    // observed
    int           eof_cycle;
    int           hdr_cycle;
    int           pay_cycle;
    int           firsts;
    int           lasts;
    byte unsigned got          [$];
  endclass

  class phase_c;
    gy_cam_wr_t writes[    $];
    frame_c     frames[Ports] [$];
  endclass

  phase_c phases[$];

  function automatic void read_vectors();
    int          fd;
    string       token;
    int          code;
    phase_c      phase;
    frame_c      frame;
    int          value;
    int          count;
    gy_cam_wr_t  write;
    int unsigned word;

    fd = $fopen(vector_file, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", vector_file));
      return;
    end
    phase = new();
    frame = null;
    value = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", token);
      if (code != 1) begin
        break;
      end
      if (token == "B") begin
        if (phase.writes.size() != 0 || phase.frames[0].size() != 0
            || phase.frames[1].size() != 0) begin
          phases.push_back(phase);
        end
        phase = new();
      end else if (token == "C") begin
        write = '0;
        write.valid = 1'b1;
        code = $fscanf(fd, "%d", value);
        write.session = gy_sess_t'(value);
        code = $fscanf(fd, "%d", value);
        write.enable = 1'(value);
        code = $fscanf(fd, "%d", value);
        write.port = gy_port_t'(value);
        code = $fscanf(fd, "%h", word);
        write.remote_ip = word;
        code = $fscanf(fd, "%h", word);
        write.local_ip = word;
        code = $fscanf(fd, "%h", word);
        write.remote_port = 16'(word);
        code = $fscanf(fd, "%h", word);
        write.local_port = 16'(word);
        phase.writes.push_back(write);
      end else if (token == "F") begin
        frame = new();
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            frame.port,
            frame.lane4,
            frame.gap,
            frame.fcs_good,
            frame.drop,
            count
        );
        frame.total = count;
        if (frame.lane4 != 0) begin
          frame.lanes = '{8'h55, 8'h55, 8'h55, 8'hD5};
        end
        for (int i = 0; i < count; i++) begin
          code = $fscanf(fd, "%h", value);
          frame.lanes.push_back(8'(value));
        end
        frame.lanes.push_back(GY_XGMII_TERM);
        while (frame.lanes.size() % 8 != 0) begin
          frame.lanes.push_back(GY_XGMII_IDLE);
        end
        phase.frames[frame.port].push_back(frame);
      end else if (token == "X") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            frame.host,
            frame.hit,
            frame.session,
            frame.good,
            frame.ip_bad,
            frame.tcp_bad,
            frame.full,
            frame.flags
        );
        code = $fscanf(fd, "%h %h", frame.seq, frame.ack);
        code = $fscanf(
            fd,
            "%d %h %d %d %h %d %d %d %d",
            frame.window_valid,
            frame.window,
            frame.pay_len,
            frame.mss_valid,
            frame.mss,
            frame.ws_valid,
            frame.ws,
            frame.vlan,
            count
        );
        for (int i = 0; i < count; i++) begin
          code = $fscanf(fd, "%h", value);
          frame.payload.push_back(8'(value));
        end
      end else begin
        error($sformatf("unknown record %s", token));
        break;
      end
      if (value < 0) begin
        error("negative field in the vector file");
      end
    end
    if (phase.writes.size() != 0 || phase.frames[0].size() != 0
        || phase.frames[1].size() != 0) begin
      phases.push_back(phase);
    end
    $fclose(fd);
  endfunction

  // ---- Drivers -----------------------------------------------------------------------

  phase_c phase_now;
  int     phase_index;
  int     write_index;
  int     settle;
  frame_c drive_frame    [Ports];
  int     drive_beat     [Ports];
  int     drive_gap      [Ports];
  bit     end_due        [Ports];
  frame_c end_frame      [Ports];
  frame_c expect_hdr     [Ports] [$];
  frame_c expect_out     [Ports] [$];
  frame_c expect_verdict [Ports] [$];
  frame_c out_frame      [Ports];
  int     frames_done;
  int     frames_total;
  int     min_lead_plain;
  int     min_lead;

  task automatic drive_port(input int p);
    frame_c frame;
    int     base;
    int     last_beat;

    mac_rxparse_beat[p]      = '0;
    mac_rxparse_beat[p].data = {8{GY_XGMII_IDLE}};
    mac_rxparse_end[p]       = '0;

    if (end_due[p]) begin
      mac_rxparse_end[p].valid = 1'b1;
      mac_rxparse_end[p].good = (end_frame[p].fcs_good != 0);
      mac_rxparse_end[p].drop = gy_rxdrop_e'(end_frame[p].drop);
      end_due[p] = 1'b0;
    end

    if (drive_frame[p] == null) begin
      if (drive_gap[p] > 0) begin
        drive_gap[p]--;
        return;
      end
      if (phase_now == null || settle > 0 || phase_now.frames[p].size() == 0) begin
        return;
      end
      drive_frame[p] = phase_now.frames[p].pop_front();
      drive_beat[p]  = 0;
      expect_hdr[p].push_back(drive_frame[p]);
      expect_out[p].push_back(drive_frame[p]);
      expect_verdict[p].push_back(drive_frame[p]);
    end

    frame                     = drive_frame[p];
    base                      = 8 * drive_beat[p];
    last_beat                 = frame.lanes.size() / 8 - 1;
    mac_rxparse_beat[p].valid = 1'b1;
    mac_rxparse_beat[p].sof   = (drive_beat[p] == 0);
    mac_rxparse_beat[p].eof   = (drive_beat[p] == last_beat);
    mac_rxparse_beat[p].lane4 = (frame.lane4 != 0);
    for (int i = 0; i < 8; i++) begin
      mac_rxparse_beat[p].data[8*i+:8] = frame.lanes[base+i];
      mac_rxparse_beat[p].keep[i] = (base + i >= 4 * frame.lane4)
                                 && (base + i < 4 * frame.lane4 + frame.total);
    end
    if (drive_beat[p] == last_beat) begin
      frame.eof_cycle = cycle;
      end_due[p]      = 1'b1;
      end_frame[p]    = frame;
      drive_frame[p]  = null;
      drive_gap[p]    = frame.gap;
    end else begin
      drive_beat[p]++;
    end
  endtask

  task automatic drive_cam();
    csr_rxparse_cam_wr = '0;
    if (phase_now != null && write_index < phase_now.writes.size()) begin
      csr_rxparse_cam_wr = phase_now.writes[write_index];
      write_index++;
      settle = 2;
    end else if (settle > 0) begin
      settle--;
    end
  endtask

  // ---- Monitors ----------------------------------------------------------------------

  task automatic monitor_port(input int p);
    gy_rxp_beat_t   out;
    gy_rx_hdr_t     hdr;
    gy_rx_verdict_t verdict;
    frame_c         frame;
    int             lead;

    out     = rxparse_tcprx_beat[p];
    hdr     = rxparse_tcprx_hdr[p];
    verdict = rxparse_verdict[p];

    if (out.valid && out.sof) begin
      if (expect_out[p].size() == 0) begin
        error($sformatf("port %0d output frame without input", p));
      end else begin
        out_frame[p] = expect_out[p].pop_front();
        out_frame[p].pay_cycle = -1;
      end
    end
    if (out.valid && out_frame[p] != null) begin
      for (int i = 0; i < 8; i++) begin
        if (out.pay_keep[i]) begin
          out_frame[p].got.push_back(out.data[8*i+:8]);
        end
      end
      if (out.pay_keep != '0 && out_frame[p].pay_cycle < 0) begin
        out_frame[p].pay_cycle = cycle;
      end
      out_frame[p].firsts += int'(out.pay_first);
      out_frame[p].lasts += int'(out.pay_last);
      if (out.eof) begin
        out_frame[p] = null;
      end
    end

    if (hdr.valid) begin
      if (expect_hdr[p].size() == 0) begin
        error($sformatf("port %0d header without a frame", p));
      end else begin
        frame = expect_hdr[p].pop_front();
        frame.hdr_cycle = cycle;
        if (hdr.host != gy_host_e'(frame.host) || hdr.hit != (frame.hit != 0)) begin
          error($sformatf(
                "port %0d header host %s hit %0d, expected %0d %0d",
                p,
                hdr.host.name(),
                hdr.hit,
                frame.host,
                frame.hit
                ));
        end
        if (frame.full != 0) begin
          if (frame.hit != 0 && hdr.session != gy_sess_t'(frame.session)) begin
            error($sformatf("port %0d session %0d, expected %0d", p, hdr.session, frame.session));
          end
          if ({hdr.ack, hdr.rst, hdr.syn, hdr.fin} != 4'(frame.flags)
              || hdr.seq != frame.seq || hdr.ack_num != frame.ack
              || hdr.vlan != (frame.vlan != 0)) begin
            error($sformatf("port %0d header fields", p));
          end
          if (hdr.pay_len != gy_len_t'(frame.pay_len)) begin
            error($sformatf(
                  "port %0d payload length %0d, expected %0d", p, hdr.pay_len, frame.pay_len));
          end
        end
      end
    end

    if (verdict.valid) begin
      if (expect_verdict[p].size() == 0) begin
        error($sformatf("port %0d verdict without a frame", p));
        return;
      end
      frame = expect_verdict[p].pop_front();
      frames_done++;
      if (cycle != frame.eof_cycle + 2) begin
        error($sformatf(
              "port %0d verdict in cycle %0d, terminate beat in %0d", p, cycle, frame.eof_cycle));
      end
      if (verdict.good != (frame.good != 0) || verdict.hit != (frame.hit != 0)
          || verdict.host != gy_host_e'(frame.host)
          || verdict.ip_csum_bad != (frame.ip_bad != 0)
          || verdict.tcp_csum_bad != (frame.tcp_bad != 0)
          || verdict.drop != gy_rxdrop_e'(frame.drop)
          || (frame.hit != 0 && verdict.session != gy_sess_t'(frame.session))) begin
        error($sformatf(
              {
                "port %0d verdict good %0d hit %0d host %s ip %0d tcp %0d drop %s,",
                " expected %0d %0d %0d %0d %0d %0d"
              },
              p,
              verdict.good,
              verdict.hit,
              verdict.host.name(),
              verdict.ip_csum_bad,
              verdict.tcp_csum_bad,
              verdict.drop.name(),
              frame.good,
              frame.hit,
              frame.host,
              frame.ip_bad,
              frame.tcp_bad,
              frame.drop
              ));
      end
      if (frame.got != frame.payload) begin
        error(
            $sformatf(
            "port %0d payload of %0d bytes, expected %0d", p, frame.got.size(), frame.payload.size()
            ));
      end
      if (frame.payload.size() != 0) begin
        if (frame.firsts != 1 || frame.lasts != 1) begin
          error($sformatf("port %0d %0d first and %0d last marks", p, frame.firsts, frame.lasts));
        end
        lead = frame.pay_cycle - frame.hdr_cycle;
        if (lead < 1) begin
          error($sformatf("port %0d header %0d cycles before payload", p, lead));
        end
        if (lead < min_lead) begin
          min_lead = lead;
        end
        if (frame.lane4 == 0 && frame.vlan == 0 && lead < min_lead_plain) begin
          min_lead_plain = lead;
        end
      end else if (frame.firsts != 0) begin
        error($sformatf("port %0d first mark without payload", p));
      end
      if (frame.full != 0) begin
        if (frame.window_valid != 0 && hdr.window != 16'(frame.window)) begin
          error($sformatf("port %0d window %04x, expected %04x", p, hdr.window, frame.window));
        end
        if (hdr.mss_valid != (frame.mss_valid != 0)
            || (frame.mss_valid != 0 && hdr.mss != 16'(frame.mss))
            || hdr.wscale_valid != (frame.ws_valid != 0)
            || (frame.ws_valid != 0 && hdr.wscale != GY_WSCALE_W'(frame.ws))) begin
          error($sformatf(
                "port %0d options mss %0d/%0d wscale %0d/%0d, expected %0d/%0d %0d/%0d",
                p,
                hdr.mss_valid,
                hdr.mss,
                hdr.wscale_valid,
                hdr.wscale,
                frame.mss_valid,
                frame.mss,
                frame.ws_valid,
                frame.ws
                ));
        end
      end
    end
  endtask

  // ---- Sequencing --------------------------------------------------------------------

  function automatic bit phase_finished();
    for (int p = 0; p < Ports; p++) begin
      if (phase_now.frames[p].size() != 0 || drive_frame[p] != null
          || expect_verdict[p].size() != 0 || end_due[p]) begin
        return 1'b0;
      end
    end
    return write_index >= phase_now.writes.size();
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int reset_count;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "rxparse_frames";
    end
    if (!$value$plusargs("vectors=%s", vector_file)) begin
      vector_file = "rxparse.vec";
    end
    errors         = 0;
    cycle          = 0;
    reset_count    = 0;
    frames_done    = 0;
    phase_index    = 0;
    write_index    = 0;
    settle         = 0;
    min_lead       = 1000;
    min_lead_plain = 1000;
    read_vectors();
    frames_total = 0;
    foreach (phases[i]) begin
      frames_total += phases[i].frames[0].size() + phases[i].frames[1].size();
    end
    phase_now = (phases.size() != 0) ? phases[0] : null;
    for (int p = 0; p < Ports; p++) begin
      drive_frame[p] = null;
      out_frame[p]   = null;
      drive_gap[p]   = 0;
      end_due[p]     = 1'b0;
    end
    rst_n              = 1'b0;
    mac_rxparse_beat   = '0;
    mac_rxparse_end    = '0;
    csr_rxparse_cam_wr = '0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_count++;
      rst_n = (reset_count == 3);
    end else begin
      cycle++;
      for (int p = 0; p < Ports; p++) begin
        monitor_port(p);
      end
      if (phase_now != null && phase_finished()) begin
        phase_index++;
        write_index = 0;
        phase_now   = (phase_index < phases.size()) ? phases[phase_index] : null;
      end
      drive_cam();
      for (int p = 0; p < Ports; p++) begin
        drive_port(p);
      end
      if (phase_now == null || cycle >= MaxCycles) begin
        if (phase_now != null) begin
          error("watchdog: test did not finish");
        end
        if (frames_done != frames_total || frames_total == 0) begin
          error($sformatf("%0d of %0d frames finished", frames_done, frames_total));
        end
        $display(
            "INFO: %0d frames, header lead at least %0d cycles, %0d for untagged lane-0 frames",
            frames_done, min_lead, min_lead_plain);
        if (errors == 0) begin
          $display("PASS: %s", test_name);
        end else begin
          $display("FAIL: %s (%0d errors)", test_name, errors);
        end
        $finish;
      end
    end
  end

endmodule
