// =============================================================================
// tb_mac.sv : gy_mac receive and transmit testbench
// =============================================================================

module tb_mac;
  import gy_pkg::*;

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int MaxCycles = 300000;
  localparam int MaxErrors = 20;
  localparam int StreamStart = 16;

  // ---- Test selection ----------------------------------------------------------

  typedef enum int {
    RxRandom,
    RxErrors,
    RxMinIpg,
    RxReady,
    TxRandom,
    TxKill,
    TxDic
  } test_e;

  string test_name;
  test_e test_id;
  int    errors;
  int    cycle;
  bit    done;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---- Unit under test -----------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic               top_ready;
  logic        [63:0] xgmii_rx_data;
  logic        [ 7:0] xgmii_rx_ctrl;
  logic        [63:0] xgmii_tx_data;
  logic        [ 7:0] xgmii_tx_ctrl;
  gy_rx_beat_t        mac_rxparse_beat;
  gy_rx_end_t         mac_rxparse_end;
  logic               mac_time_rx_start;
  logic               mac_time_rx_lane4;
  logic               mac_time_tx_start;
  logic               mac_time_tx_lane4;
  logic               txspec_mac_start;
  gy_tx_beat_t        txspec_mac_beat;
  logic               mac_txspec_ready;
  logic               mac_txspec_lane4;
  logic               mac_csr_rx_good;
  logic               mac_csr_rx_drop_valid;
  gy_rxdrop_e         mac_csr_rx_drop;
  logic               mac_csr_tx_frame;
  logic               mac_csr_tx_killed;

  gy_mac u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_ready            (top_ready),
      .xgmii_rx_data        (xgmii_rx_data),
      .xgmii_rx_ctrl        (xgmii_rx_ctrl),
      .xgmii_tx_data        (xgmii_tx_data),
      .xgmii_tx_ctrl        (xgmii_tx_ctrl),
      .mac_rxparse_beat     (mac_rxparse_beat),
      .mac_rxparse_end      (mac_rxparse_end),
      .mac_time_rx_start    (mac_time_rx_start),
      .mac_time_rx_lane4    (mac_time_rx_lane4),
      .mac_time_tx_start    (mac_time_tx_start),
      .mac_time_tx_lane4    (mac_time_tx_lane4),
      .txspec_mac_start     (txspec_mac_start),
      .txspec_mac_beat      (txspec_mac_beat),
      .mac_txspec_ready     (mac_txspec_ready),
      .mac_txspec_lane4     (mac_txspec_lane4),
      .mac_csr_rx_good      (mac_csr_rx_good),
      .mac_csr_rx_drop_valid(mac_csr_rx_drop_valid),
      .mac_csr_rx_drop      (mac_csr_rx_drop),
      .mac_csr_tx_frame     (mac_csr_tx_frame),
      .mac_csr_tx_killed    (mac_csr_tx_killed)
  );

  // ---- Helpers ---------------------------------------------------------------------

  function automatic int unsigned crc32_of(input byte unsigned bytes[$]);
    int unsigned crc;
    crc = 0;
    foreach (bytes[i]) begin
      crc = tb_crc32_byte(crc, bytes[i]);
    end
    return crc;
  endfunction

  function automatic int pick_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // =================================================================================
  // Receive
  // =================================================================================

  class rx_frame_c;
    byte unsigned bytes     [$];
    int           start_pos;
    int           term_pos;
    bit           lane4;
    gy_rxdrop_e   drop;
  endclass

  byte unsigned rx_lane_data   [$];
  bit           rx_lane_ctrl   [$];
  rx_frame_c    rx_expect_start[$];
  rx_frame_c    rx_expect_beats[$];
  rx_frame_c    rx_expect_end  [$];
  rx_frame_c    rx_current;
  int           rx_last_term;
  int           rx_ready_cycle;
  int           rx_frames;
  int           rx_good_count;
  int           rx_drop_count;
  int           rx_csr_good;
  int           rx_csr_drop;

  function automatic void rx_push(input byte unsigned value, input bit ctrl);
    rx_lane_data.push_back(value);
    rx_lane_ctrl.push_back(ctrl);
  endfunction

  // Appends one frame after at least `gap` bytes, terminate included
  function automatic void rx_add_frame(input int len, input bit with_tag, input bit lane4,
                                       input int gap, input bit bad_fcs, input bit error_char);
    rx_frame_c    frame;
    byte unsigned body        [$];
    int unsigned  fcs;
    int           start;
    int           error_index;
    int           total;
    bit           vlan;

    frame = new();
    start = rx_last_term + gap;
    if (start < rx_lane_data.size()) begin
      start = rx_lane_data.size();
    end
    while ((start % 8) != (lane4 ? 4 : 0)) begin
      start++;
    end
    while (rx_lane_data.size() < start) begin
      rx_push(GY_XGMII_IDLE, 1'b1);
    end

    rx_push(GY_XGMII_START, 1'b1);
    repeat (6) rx_push(GY_PREAMBLE, 1'b0);
    rx_push(GY_SFD, 1'b0);

    for (int i = 0; i < len; i++) begin
      body.push_back(8'($urandom));
    end
    if (with_tag && len >= 14) begin
      body[12] = 8'h81;
      body[13] = 8'h00;
    end else if (len >= 13 && body[12] == 8'h81) begin
      body[12] = 8'h08;
    end
    fcs = crc32_of(body);
    if (bad_fcs) begin
      fcs = fcs ^ (32'h1 << $urandom_range(0, 31));
    end
    for (int i = 0; i < 4; i++) begin
      body.push_back(fcs[8*i+:8]);
    end

    error_index = error_char ? pick_range(0, body.size() - 1) : -1;
    foreach (body[i]) begin
      if (i == error_index) begin
        rx_push(GY_XGMII_ERROR, 1'b1);
        frame.bytes.push_back(GY_XGMII_ERROR);
      end else begin
        rx_push(body[i], 1'b0);
        frame.bytes.push_back(body[i]);
      end
    end
    frame.term_pos = rx_lane_data.size();
    rx_push(GY_XGMII_TERM, 1'b1);
    rx_last_term = frame.term_pos;

    // Expected outcome, error characters first
    total = body.size();
    vlan = with_tag && len >= 14 && error_index != 12 && error_index != 13;
    if (error_char) begin
      frame.drop = GY_RXDROP_ERROR;
    end else if (total < 64) begin
      frame.drop = GY_RXDROP_RUNT;
    end else if (total > (vlan ? 1522 : 1518)) begin
      frame.drop = GY_RXDROP_OVERSIZE;
    end else if (bad_fcs) begin
      frame.drop = GY_RXDROP_FCS;
    end else begin
      frame.drop = GY_RXDROP_NONE;
    end
    frame.start_pos = start;
    frame.lane4     = lane4;
    rx_frames++;
    if (start / 8 >= rx_ready_cycle) begin
      rx_expect_start.push_back(frame);
      rx_expect_beats.push_back(frame);
      if (frame.drop == GY_RXDROP_NONE) begin
        rx_good_count++;
      end else begin
        rx_drop_count++;
      end
    end
  endfunction

  function automatic int rx_random_len();
    int pick;
    pick = int'($urandom_range(0, 9));
    if (pick < 3) begin
      return pick_range(60, 80);
    end else if (pick < 8) begin
      return pick_range(60, 400);
    end
    return pick_range(60, 1514);
  endfunction

  function automatic void rx_build(input test_e id);
    int gap;
    rx_last_term = StreamStart - 20;
    while (rx_lane_data.size() < 8 * StreamStart) begin
      rx_push(GY_XGMII_IDLE, 1'b1);
    end
    unique case (id)
      RxRandom: begin
        for (int n = 0; n < 500; n++) begin
          gap = ($urandom_range(0, 3) == 0) ? pick_range(5, 8) : pick_range(5, 60);
          rx_add_frame(rx_random_len(), $urandom_range(0, 3) == 0, 1'($urandom), gap,
                       $urandom_range(0, 7) == 0, 1'b0);
        end
      end
      RxErrors: begin
        int lengths[$] = '{
            1,
            2,
            7,
            13,
            14,
            20,
            56,
            59,
            60,
            61,
            1514,
            1515,
            1518,
            1519,
            1520,
            1530,
            1600
        };
        foreach (lengths[i]) begin
          for (int t = 0; t < 2; t++) begin
            for (int l = 0; l < 2; l++) begin
              rx_add_frame(lengths[i], 1'(t), 1'(l), pick_range(5, 20), 1'b0, 1'b0);
              rx_add_frame(lengths[i], 1'(t), 1'(l), pick_range(5, 20), 1'b1, 1'b0);
            end
          end
        end
        for (int n = 0; n < 300; n++) begin
          rx_add_frame(($urandom_range(0, 2) == 0) ? pick_range(1, 70) : rx_random_len(),
                       $urandom_range(0, 2) == 0, 1'($urandom), pick_range(5, 16), $urandom_range(
                       0, 3) == 0, $urandom_range(0, 2) == 0);
        end
      end
      RxMinIpg: begin
        for (int n = 0; n < 800; n++) begin
          rx_add_frame(($urandom_range(0, 3) == 0) ? pick_range(40, 70) : pick_range(60, 200),
                       $urandom_range(0, 3) == 0, 1'($urandom), 5, $urandom_range(0, 7) == 0,
                       $urandom_range(0, 15) == 0);
        end
      end
      RxReady: begin
        for (int n = 0; n < 300; n++) begin
          rx_add_frame(rx_random_len(), $urandom_range(0, 3) == 0, 1'($urandom), pick_range(5, 30),
                       $urandom_range(0, 7) == 0, 1'b0);
        end
      end
      default: begin
      end
    endcase
  endfunction

  // Drives beat `cycle` of the lane stream, idles past its end
  task automatic rx_drive();
    int base;
    base = 8 * cycle;
    for (int i = 0; i < 8; i++) begin
      if (base + i < rx_lane_data.size()) begin
        xgmii_rx_data[8*i+:8] = rx_lane_data[base+i];
        xgmii_rx_ctrl[i]      = rx_lane_ctrl[base+i];
      end else begin
        xgmii_rx_data[8*i+:8] = GY_XGMII_IDLE;
        xgmii_rx_ctrl[i]      = 1'b1;
      end
    end
  endtask

  task automatic rx_monitor();
    rx_frame_c frame;

    if (mac_time_rx_start) begin
      if (rx_expect_start.size() == 0) begin
        error("receive start pulse without a frame");
      end else begin
        frame = rx_expect_start.pop_front();
        if (cycle != frame.start_pos / 8 + 1) begin
          error(
              $sformatf(
              "receive start pulse in cycle %0d, start character in %0d", cycle, frame.start_pos / 8
              ));
        end
        if (mac_time_rx_lane4 != frame.lane4) begin
          error("receive start lane");
        end
      end
    end

    if (mac_rxparse_beat.valid) begin
      if (mac_rxparse_beat.sof) begin
        if (rx_expect_beats.size() == 0) begin
          error("sof without a frame");
          rx_current = null;
        end else begin
          rx_current = rx_expect_beats.pop_front();
          rx_current.bytes.reverse();
          if (cycle != rx_current.start_pos / 8 + 2) begin
            error($sformatf("sof in cycle %0d for start in %0d", cycle, rx_current.start_pos / 8));
          end
          if (mac_rxparse_beat.lane4 != rx_current.lane4) begin
            error("sof lane");
          end
        end
      end
      if (rx_current != null) begin
        for (int i = 0; i < 8; i++) begin
          if (mac_rxparse_beat.keep[i]) begin
            if (rx_current.bytes.size() == 0) begin
              error("receive byte beyond the frame");
            end else if (rx_current.bytes.pop_back() != mac_rxparse_beat.data[8*i+:8]) begin
              error($sformatf("receive byte mismatch in lane %0d", i));
            end
          end
        end
        if (mac_rxparse_beat.eof) begin
          if (rx_current.bytes.size() != 0) begin
            error($sformatf("receive frame ended %0d bytes short", rx_current.bytes.size()));
          end
          if (cycle != rx_current.term_pos / 8 + 1) begin
            error($sformatf("eof in cycle %0d for terminate in %0d", cycle, rx_current.term_pos / 8
                  ));
          end
          rx_expect_end.push_back(rx_current);
          rx_current = null;
        end
      end
    end

    if (mac_rxparse_end.valid) begin
      if (rx_expect_end.size() == 0) begin
        error("frame status without a frame");
      end else begin
        frame = rx_expect_end.pop_front();
        if (cycle != frame.term_pos / 8 + 2) begin
          error($sformatf(
                "frame status in cycle %0d for terminate in %0d", cycle, frame.term_pos / 8));
        end
        if (mac_rxparse_end.drop != frame.drop
            || mac_rxparse_end.good != (frame.drop == GY_RXDROP_NONE)) begin
          error($sformatf(
                "frame status %s, expected %s (length %0d)",
                mac_rxparse_end.drop.name(),
                frame.drop.name(),
                frame.bytes.size()
                ));
        end
      end
    end

    rx_csr_good += int'(mac_csr_rx_good);
    rx_csr_drop += int'(mac_csr_rx_drop_valid);
    if (mac_csr_rx_drop_valid && mac_csr_rx_drop != mac_rxparse_end.drop) begin
      error("drop counter cause differs from the frame status");
    end
  endtask

  function automatic bit rx_finished();
    return rx_expect_start.size() == 0 && rx_expect_beats.size() == 0
        && rx_expect_end.size() == 0 && 8 * cycle > rx_lane_data.size() + 32;
  endfunction

  // =================================================================================
  // Transmit
  // =================================================================================

  typedef enum int {
    KillNone,
    KillInside,
    KillFirst,
    KillLast,
    KillBefore,
    KillAfter,
    KillHeld
  } kill_e;

  class tx_frame_c;
    byte unsigned data        [$];
    int           wait_cycles;
    kill_e        kill_mode;
    int           grant;
    bit           lane4;
    int           eof_cycle;
    int           fcs_cycle;
  endclass

  tx_frame_c    tx_pending      [           $];
  tx_frame_c    tx_sent         [           $];
  tx_frame_c    tx_active;
  int           tx_beat_index;
  bit           tx_kill_at      [MaxCycles+64];
  int           tx_frames;
  int           tx_good_count;
  int           tx_killed_count;
  int           tx_csr_frame;
  int           tx_csr_killed;
  bit           tx_asap;

  // Wire monitor state
  bit           mon_in_frame;
  int           mon_preamble;
  int           mon_start_pos;
  bit           mon_lane4;
  byte unsigned mon_bytes       [           $];
  int           mon_last_term;
  int           mon_deficit;
  longint       mon_gap_sum;
  int           mon_gap_count;

  function automatic void tx_build(input test_e id);
    tx_frame_c frame;
    int        count;
    int        len;
    count   = (id == TxDic) ? 1500 : 600;
    tx_asap = (id == TxDic);
    for (int n = 0; n < count; n++) begin
      frame = new();
      unique case ($urandom_range(
          0, 9
      ))
        0, 1:    len = pick_range(1, 60);
        2, 3, 4: len = pick_range(54, 120);
        5, 6, 7: len = pick_range(54, 300);
        default: len = pick_range(60, 1514);
      endcase
      for (int i = 0; i < len; i++) begin
        frame.data.push_back(8'($urandom));
      end
      frame.wait_cycles = tx_asap ?
          0 : ($urandom_range(0, 2) == 0) ? pick_range(3, 12) : pick_range(0, 2);
      if (id == TxKill) begin
        frame.kill_mode = kill_e'($urandom_range(0, 6));
      end else begin
        frame.kill_mode = KillNone;
      end
      tx_pending.push_back(frame);
    end
  endfunction

  // Marks the kill cycles of a frame once its start is known
  function automatic void tx_plan_kill(input tx_frame_c frame);
    int first;
    int last;
    first = frame.eof_cycle;
    last  = frame.fcs_cycle - 1;
    unique case (frame.kill_mode)
      KillInside: tx_kill_at[pick_range(first, last)] = 1'b1;
      KillFirst:  tx_kill_at[first] = 1'b1;
      KillLast:   tx_kill_at[last] = 1'b1;
      KillBefore: begin
        if (first > frame.grant + 1) begin
          tx_kill_at[pick_range(frame.grant+1, first-1)] = 1'b1;
        end
      end
      KillAfter:  tx_kill_at[last+1] = 1'b1;
      KillHeld: begin
        for (int c = frame.grant + 1; c <= last; c++) begin
          tx_kill_at[c] = 1'b1;
        end
      end
      default: begin
      end
    endcase
  endfunction

  task automatic tx_drive();
    int nbeats;
    int len;
    int body;

    txspec_mac_start = 1'b0;
    txspec_mac_beat = '0;
    txspec_mac_beat.data = {$urandom, $urandom};

    if (tx_active != null) begin
      len    = tx_active.data.size();
      nbeats = (len + 7) / 8;
      txspec_mac_beat.valid = 1'b1;
      txspec_mac_beat.sof   = (tx_beat_index == 0);
      txspec_mac_beat.eof   = (tx_beat_index == nbeats - 1);
      txspec_mac_beat.bytes = txspec_mac_beat.eof ? 4'(len - 8 * (nbeats - 1)) : 4'd8;
      for (int i = 0; i < 8; i++) begin
        if (8 * tx_beat_index + i < len) begin
          txspec_mac_beat.data[8*i+:8] = tx_active.data[8*tx_beat_index+i];
        end
      end
      tx_beat_index++;
      if (tx_beat_index == nbeats) begin
        tx_active = null;
      end
    end else if (tx_pending.size() != 0 && top_ready) begin
      if (tx_pending[0].wait_cycles > 0) begin
        tx_pending[0].wait_cycles--;
      end else if (mac_txspec_ready) begin
        tx_active           = tx_pending.pop_front();
        txspec_mac_start    = 1'b1;
        tx_active.grant     = cycle;
        tx_active.lane4     = mac_txspec_lane4;
        len                 = tx_active.data.size();
        body                = (len < 60) ? 60 : len;
        tx_active.eof_cycle = cycle + (len + 7) / 8;
        tx_active.fcs_cycle = cycle + 2 + (body + (tx_active.lane4 ? 4 : 0)) / 8;
        tx_beat_index       = 0;
        tx_plan_kill(tx_active);
        tx_sent.push_back(tx_active);
      end
    end
    txspec_mac_beat.kill = tx_kill_at[cycle];
  endtask

  // Checks one frame taken off the wire against zlib
  function automatic void tx_check_frame(input bit killed_char, input int term_pos);
    tx_frame_c    frame;
    byte unsigned body        [$];
    int unsigned  fcs;
    int unsigned  wire_fcs;
    bit           expect_kill;
    int           gap;
    int           gap_min;

    if (tx_sent.size() == 0) begin
      error("transmit frame without a start");
      return;
    end
    frame = tx_sent.pop_front();
    tx_frames++;

    if (mon_start_pos / 8 != frame.grant + 1) begin
      error($sformatf("start character in cycle %0d, grant in %0d", mon_start_pos / 8, frame.grant
            ));
    end
    if (mon_lane4 != frame.lane4) begin
      error("start lane differs from the offered lane");
    end

    body = frame.data;
    while (body.size() < 60) begin
      body.push_back(8'h00);
    end
    fcs = crc32_of(body);

    expect_kill = 1'b0;
    for (int c = frame.eof_cycle; c < frame.fcs_cycle; c++) begin
      expect_kill |= tx_kill_at[c];
    end

    if (mon_bytes.size() != body.size() + 4) begin
      error($sformatf("transmit frame of %0d bytes, expected %0d", mon_bytes.size(), body.size() + 4
            ));
    end else begin
      foreach (body[i]) begin
        if (mon_bytes[i] != body[i]) begin
          error($sformatf("transmit byte %0d mismatch", i));
          break;
        end
      end
      wire_fcs = {
        mon_bytes[body.size()+3],
        mon_bytes[body.size()+2],
        mon_bytes[body.size()+1],
        mon_bytes[body.size()]
      };
      if (expect_kill) begin
        if (wire_fcs == fcs) begin
          error("killed frame carries a good FCS");
        end
      end else if (wire_fcs != fcs) begin
        error($sformatf("FCS %08x, zlib %08x", wire_fcs, fcs));
      end
    end
    if (killed_char != expect_kill) begin
      error($sformatf(
            "frame end %s, expected %s (kill mode %s, %0d bytes, lane4 %0d, grant %0d, window %0d to %0d)",
            killed_char ? "error" : "terminate",
            expect_kill ? "error" : "terminate",
            frame.kill_mode.name(),
            frame.data.size(),
            frame.lane4,
            frame.grant,
            frame.eof_cycle,
            frame.fcs_cycle - 1
            ));
    end
    if (expect_kill) begin
      tx_killed_count++;
    end else begin
      tx_good_count++;
    end

    // Deficit idle rule, and in back-to-back mode the earliest start it allows
    if (mon_last_term >= 0) begin
      gap = mon_start_pos - mon_last_term;
      gap_min = 9 + mon_deficit;
      while (((mon_last_term + gap_min) % 4) != 0) begin
        gap_min++;
      end
      if (gap < 9 + mon_deficit) begin
        error($sformatf("gap %0d with deficit %0d", gap, mon_deficit));
      end
      if (tx_asap && gap != gap_min) begin
        error($sformatf("back-to-back gap %0d, the idle rule allows %0d", gap, gap_min));
      end
      mon_deficit = mon_deficit + 12 - gap;
      if (mon_deficit < 0) begin
        mon_deficit = 0;
      end
      if (tx_asap) begin
        mon_gap_sum += longint'(gap);
        mon_gap_count++;
      end
    end
    mon_last_term = term_pos;
  endfunction

  task automatic tx_monitor();
    byte unsigned value;
    bit           ctrl;
    int           pos;

    for (int i = 0; i < 8; i++) begin
      value = xgmii_tx_data[8*i+:8];
      ctrl  = xgmii_tx_ctrl[i];
      pos   = 8 * cycle + i;
      if (!mon_in_frame) begin
        if (ctrl && value == GY_XGMII_START) begin
          if (i != 0 && i != 4) begin
            error("start character outside lanes 0 and 4");
          end
          if (!mac_time_tx_start || mac_time_tx_lane4 != (i == 4)) begin
            error("start character without its time pulse");
          end
          mon_in_frame  = 1'b1;
          mon_preamble  = 0;
          mon_start_pos = pos;
          mon_lane4     = (i == 4);
          mon_bytes.delete();
        end else if (!(ctrl && value == GY_XGMII_IDLE)) begin
          error($sformatf("lane %0d is %02x between frames", i, value));
        end
      end else if (mon_preamble < 7) begin
        if (ctrl || value != ((mon_preamble == 6) ? GY_SFD : GY_PREAMBLE)) begin
          error("bad preamble");
        end
        mon_preamble++;
      end else if (ctrl) begin
        if (value != GY_XGMII_TERM && value != GY_XGMII_ERROR) begin
          error($sformatf("control %02x inside a frame", value));
        end
        tx_check_frame(value == GY_XGMII_ERROR, pos);
        mon_in_frame = 1'b0;
      end else begin
        mon_bytes.push_back(value);
      end
    end
    if (mac_time_tx_start && !(xgmii_tx_ctrl[0] || xgmii_tx_ctrl[4])) begin
      error("time pulse without a start character");
    end
    tx_csr_frame += int'(mac_csr_tx_frame);
    tx_csr_killed += int'(mac_csr_tx_killed);
  endtask

  function automatic bit tx_finished();
    return tx_pending.size() == 0 && tx_sent.size() == 0 && tx_active == null && !mon_in_frame;
  endfunction

  // =================================================================================
  // Sequencing
  // =================================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "mac_rx_random";
    end
    unique case (test_name)
      "mac_rx_random":  test_id = RxRandom;
      "mac_rx_errors":  test_id = RxErrors;
      "mac_rx_min_ipg": test_id = RxMinIpg;
      "mac_rx_ready":   test_id = RxReady;
      "mac_tx_random":  test_id = TxRandom;
      "mac_tx_kill":    test_id = TxKill;
      "mac_tx_dic":     test_id = TxDic;
      default: begin
        $display("FAIL: %s (unknown test)", test_name);
        $finish;
      end
    endcase

    errors         = 0;
    cycle          = 0;
    drain          = 0;
    done           = 1'b0;
    rx_ready_cycle = (test_id == RxReady) ? 600 : 8;
    mon_last_term  = -1;
    mon_deficit    = 0;
    rx_build(test_id);
    if (test_id inside {TxRandom, TxKill, TxDic}) begin
      tx_build(test_id);
    end

    rst_n            = 1'b0;
    top_ready        = 1'b0;
    txspec_mac_start = 1'b0;
    txspec_mac_beat  = '0;
    xgmii_rx_data    = {8{GY_XGMII_IDLE}};
    xgmii_rx_ctrl    = '1;
    reset_count      = 0;
  end

  // Reset is released at a falling edge, and cycle 1 follows the first rising
  // edge out of reset
  int reset_count;


  // Outputs of a cycle are sampled, and inputs for it driven, at its falling edge
  int drain;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_count++;
      rst_n = (reset_count == 3);
    end else if (done) begin
      drain++;
      if (drain == 8) begin
        report();
      end
    end else begin
      cycle++;
      top_ready = (cycle >= rx_ready_cycle);
      rx_monitor();
      tx_monitor();
      rx_drive();
      tx_drive();
      if (rx_finished() && tx_finished()) begin
        done = 1'b1;
      end else if (cycle >= MaxCycles) begin
        error("watchdog: test did not finish");
        done = 1'b1;
      end
    end
  end

  task automatic report();
    if (rx_csr_good != rx_good_count || rx_csr_drop != rx_drop_count) begin
      error($sformatf(
            "receive counters %0d good %0d dropped, expected %0d and %0d",
            rx_csr_good,
            rx_csr_drop,
            rx_good_count,
            rx_drop_count
            ));
    end
    if (tx_csr_frame != tx_good_count || tx_csr_killed != tx_killed_count) begin
      error($sformatf(
            "transmit counters %0d sent %0d killed, expected %0d and %0d",
            tx_csr_frame,
            tx_csr_killed,
            tx_good_count,
            tx_killed_count
            ));
    end
    if (tx_asap) begin
      if (mon_gap_sum > 12 * longint'(mon_gap_count)
          || mon_gap_sum < 12 * longint'(mon_gap_count) - 3) begin
        error($sformatf("average gap %0d bytes over %0d gaps", mon_gap_sum, mon_gap_count));
      end
      $display("INFO: %0d back-to-back gaps, %0d bytes, average %f", mon_gap_count, mon_gap_sum,
               real'(mon_gap_sum) / real'(mon_gap_count));
    end
    $display("INFO: %0d receive frames (%0d to the parser), %0d transmit frames (%0d killed)",
             rx_frames, rx_good_count + rx_drop_count, tx_frames, tx_killed_count);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, errors);
    end
    $finish;
  endtask

endmodule
