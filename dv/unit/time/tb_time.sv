// =============================================================================
// tb_time.sv : gy_time testbench
// =============================================================================

module tb_time;
  import gy_pkg::*;

  localparam int Ports = 2;
  localparam int OffW = GY_NS_W + GY_FRAC_W;
  localparam int MaxErrors = 20;
  localparam longint FracPerNs = 65536;
  localparam longint FracPerSec = 64'd1_000_000_000 * FracPerNs;
  localparam longint Lane4Frac = FracPerNs + 18350;
  // 2.56 ns per cycle in 2^-16 ns, 167772.16 rounded down
  localparam longint StepFrac = 167772;
  localparam longint UsCycles = 3125;

  typedef enum int {
    TimeStamps,
    TimeBases,
    TimeBasesFast,
    TimeBasesChange
  } test_e;

  string test_name;
  test_e test_id;
  int    errors;
  int    cycle;
  int    run_cycles;
  // Accumulator gain from reset, and the gain after the end of cycle
  // change_cycle
  int    tick_step;
  int    new_step;
  int    change_cycle;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR: cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---- Unit under test -----------------------------------------------------------

  logic                                clk;
  logic                                rst_n;
  gy_ts_t                              time_in;
  logic          [Ports-1:0][OffW-1:0] csr_time_rx_offset;
  logic          [Ports-1:0][OffW-1:0] csr_time_tx_offset;
  gy_tick_step_t                       csr_time_tick_step;
  logic          [Ports-1:0]           mac_time_rx_start;
  logic          [Ports-1:0]           mac_time_rx_lane4;
  logic          [Ports-1:0]           mac_time_tx_start;
  logic          [Ports-1:0]           mac_time_tx_lane4;
  gy_ts_t        [Ports-1:0]           time_frame_rx_ts;
  gy_ts_t        [Ports-1:0]           time_txsched_tx_ts;
  gy_cyc_t                             time_cycle;
  logic                                time_us_tick;
  logic                                time_ms_tick;

  gy_time #(
      .PORTS(Ports)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_in           (time_in),
      .csr_time_rx_offset(csr_time_rx_offset),
      .csr_time_tx_offset(csr_time_tx_offset),
      .csr_time_tick_step(csr_time_tick_step),
      .mac_time_rx_start (mac_time_rx_start),
      .mac_time_rx_lane4 (mac_time_rx_lane4),
      .mac_time_tx_start (mac_time_tx_start),
      .mac_time_tx_lane4 (mac_time_tx_lane4),
      .time_frame_rx_ts  (time_frame_rx_ts),
      .time_txsched_tx_ts(time_txsched_tx_ts),
      .time_cycle        (time_cycle),
      .time_us_tick      (time_us_tick),
      .time_ms_tick      (time_ms_tick)
  );

  // ---- Reference -----------------------------------------------------------------
  // A stamp is the time of the start-character cycle plus the lane offset and
  // the port offset, with nanoseconds wrapped into seconds at 10^9.

  function automatic gy_ts_t reference_stamp(input gy_ts_t now, input bit lane4,
                                             input logic [OffW-1:0] offset);
    longint total;
    gy_ts_t result;
    total = longint'(now.ns) * FracPerNs + longint'(now.frac)
          + (lane4 ? Lane4Frac : 0)
          + longint'(offset[OffW-1:GY_FRAC_W]) * FracPerNs + longint'(offset[GY_FRAC_W-1:0]);
    result.sec = now.sec;
    while (total >= FracPerSec) begin
      total      = total - FracPerSec;
      result.sec = result.sec + 1;
    end
    result.ns   = GY_NS_W'(total / FracPerNs);
    result.frac = GY_FRAC_W'(total % FracPerNs);
    return result;
  endfunction

  function automatic logic [OffW-1:0] random_offset();
    logic [GY_NS_W-1:0] ns;
    unique case ($urandom_range(
        0, 5
    ))
      0:       ns = '0;
      1:       ns = GY_NS_W'(999_999_999);
      2:       ns = GY_NS_W'(999_999_999 - $urandom_range(0, 100));
      3:       ns = GY_NS_W'($urandom_range(0, 1000));
      default: ns = GY_NS_W'($urandom_range(0, 999_999_999));
    endcase
    return {ns, GY_FRAC_W'($urandom)};
  endfunction

  // ---- Time source ---------------------------------------------------------------

  longint sec_now;
  longint frac_now;
  gy_ts_t time_prev;
  int     offset_quiet;

  task automatic advance_time();
    longint step;
    step = StepFrac + ((cycle % 25 == 0) ? 4 : 0);
    if (test_id == TimeStamps && $urandom_range(0, 199) == 0) begin
      step = longint'($urandom_range(0, 1_000_000)) * FracPerNs;
    end
    frac_now = frac_now + step;
    while (frac_now >= FracPerSec) begin
      frac_now = frac_now - FracPerSec;
      sec_now++;
    end
    time_in.sec  = GY_SEC_W'(sec_now);
    time_in.ns   = GY_NS_W'(frac_now / FracPerNs);
    time_in.frac = GY_FRAC_W'(frac_now % FracPerNs);
  endtask

  // ---- Stamp checks ----------------------------------------------------------------

  gy_ts_t rx_expect[Ports];
  gy_ts_t tx_expect[Ports];
  int     rx_count;
  int     tx_count;

  task automatic check_stamps();
    for (int p = 0; p < Ports; p++) begin
      if (time_frame_rx_ts[p] != rx_expect[p]) begin
        error($sformatf(
              "port %0d receive stamp %0d.%09d+%0d, expected %0d.%09d+%0d",
              p,
              time_frame_rx_ts[p].sec,
              time_frame_rx_ts[p].ns,
              time_frame_rx_ts[p].frac,
              rx_expect[p].sec,
              rx_expect[p].ns,
              rx_expect[p].frac
              ));
      end
      if (time_txsched_tx_ts[p] != tx_expect[p]) begin
        error($sformatf(
              "port %0d transmit stamp %0d.%09d+%0d, expected %0d.%09d+%0d",
              p,
              time_txsched_tx_ts[p].sec,
              time_txsched_tx_ts[p].ns,
              time_txsched_tx_ts[p].frac,
              tx_expect[p].sec,
              tx_expect[p].ns,
              tx_expect[p].frac
              ));
      end
    end
  endtask

  // Time of this cycle that puts a stamp at one second, less `below` units
  function automatic longint edge_time(input bit lane4, input logic [OffW-1:0] offset,
                                       input longint below);
    longint total;
    total = FracPerSec - below - (lane4 ? Lane4Frac : 0)
          - longint'(offset[OffW-1:GY_FRAC_W]) * FracPerNs - longint'(offset[GY_FRAC_W-1:0]);
    if (total < 0) begin
      return 0;
    end
    return (total >= FracPerSec) ? FracPerSec - 1 : total;
  endfunction

  // Every so often the time is moved so that a stamp lands on the second, or
  // one unit either side of it.
  int edge_port;
  bit edge_rx_due;
  bit edge_lane4;

  task automatic drive_edge();
    longint below;
    if (edge_rx_due || test_id != TimeStamps || offset_quiet > 0 || cycle < 4 || $urandom_range(
            0, 39
        ) != 0) begin
      return;
    end
    edge_port  = int'($urandom_range(0, Ports - 1));
    edge_lane4 = 1'($urandom);
    below      = longint'($urandom_range(0, 2)) - 1;
    if ($urandom_range(0, 1) == 0) begin
      frac_now    = edge_time(edge_lane4, csr_time_rx_offset[edge_port], below);
      edge_rx_due = 1'b1;
    end else begin
      frac_now = edge_time(edge_lane4, csr_time_tx_offset[edge_port], below);
      mac_time_tx_start[edge_port] = 1'b1;
      mac_time_tx_lane4[edge_port] = edge_lane4;
    end
    // A time just short of the second, so that a large offset wraps twice
    if ($urandom_range(0, 2) == 0) begin
      frac_now = FracPerSec - 1 - longint'($urandom_range(0, 30000));
    end
    time_in.ns   = GY_NS_W'(frac_now / FracPerNs);
    time_in.frac = GY_FRAC_W'(frac_now % FracPerNs);
  endtask

  // Pulses of this cycle; receive uses the time of the cycle before
  task automatic drive_pulses();
    mac_time_rx_start = '0;
    mac_time_rx_lane4 = '0;
    mac_time_tx_start = '0;
    mac_time_tx_lane4 = '0;
    if (edge_rx_due) begin
      mac_time_rx_start[edge_port] = 1'b1;
      mac_time_rx_lane4[edge_port] = edge_lane4;
      edge_rx_due = 1'b0;
      return;
    end
    if (test_id != TimeStamps || offset_quiet > 0 || cycle < 4) begin
      return;
    end
    for (int p = 0; p < Ports; p++) begin
      if ($urandom_range(0, 5) == 0) begin
        mac_time_rx_start[p] = 1'b1;
        mac_time_rx_lane4[p] = 1'($urandom);
      end
      if ($urandom_range(0, 5) == 0) begin
        mac_time_tx_start[p] = 1'b1;
        mac_time_tx_lane4[p] = 1'($urandom);
      end
    end
  endtask

  // Expected stamps appear one cycle after their pulse
  gy_ts_t rx_next[Ports];
  gy_ts_t tx_next[Ports];
  logic [Ports-1:0] rx_due;
  logic [Ports-1:0] tx_due;

  task automatic plan_stamps();
    for (int p = 0; p < Ports; p++) begin
      rx_due[p] = mac_time_rx_start[p];
      tx_due[p] = mac_time_tx_start[p];
      if (mac_time_rx_start[p]) begin
        rx_next[p] = reference_stamp(time_prev, mac_time_rx_lane4[p], csr_time_rx_offset[p]);
        rx_count++;
      end
      if (mac_time_tx_start[p]) begin
        tx_next[p] = reference_stamp(time_in, mac_time_tx_lane4[p], csr_time_tx_offset[p]);
        tx_count++;
      end
    end
  endtask

  task automatic apply_due();
    for (int p = 0; p < Ports; p++) begin
      if (rx_due[p]) begin
        rx_expect[p] = rx_next[p];
      end
      if (tx_due[p]) begin
        tx_expect[p] = tx_next[p];
      end
    end
  endtask

  // Offsets change only with no pulse near, and take effect after one cycle
  task automatic drive_offsets();
    if (offset_quiet > 0) begin
      offset_quiet--;
    end else if (test_id == TimeStamps && !edge_rx_due && $urandom_range(0, 299) == 0) begin
      for (int p = 0; p < Ports; p++) begin
        csr_time_rx_offset[p] = random_offset();
        csr_time_tx_offset[p] = random_offset();
      end
      offset_quiet = 2;
    end
  endtask

  // ---- Time bases -------------------------------------------------------------------

  int us_count;
  int ms_count;

  // Tick k is due in the first cycle by which the summed steps reach k x 3125
  function automatic longint tick_due(input longint k);
    longint need;
    longint summed;
    need   = k * UsCycles;
    summed = longint'(change_cycle) * longint'(tick_step);
    if (need <= summed) begin
      return (need + longint'(tick_step) - 1) / longint'(tick_step);
    end
    return longint'(change_cycle) + (need - summed + longint'(new_step) - 1) / longint'(new_step);
  endfunction

  task automatic check_bases();
    longint next_us;
    longint tick_index;
    if (time_cycle != gy_cyc_t'(cycle)) begin
      error($sformatf("cycle counter %0d", time_cycle));
    end
    tick_index = longint'(us_count);
    next_us    = tick_due(tick_index + 1);
    if (time_us_tick != (longint'(cycle) == next_us)) begin
      error($sformatf(
            "microsecond tick %0d, tick %0d due in cycle %0d", time_us_tick, us_count + 1, next_us
            ));
    end
    if (time_us_tick) begin
      us_count++;
    end
    if (time_ms_tick != (time_us_tick && us_count % 1000 == 0)) begin
      error("millisecond tick");
    end
    if (time_ms_tick) begin
      ms_count++;
    end
  endtask

  // ---- Watchdog ----------------------------------------------------------------------
  // Counts every clock from the start of reset. +max_cycles=N raises the budget.

  localparam int MaxCycles = 3200000;

  int max_cycles;
  int clocks;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = MaxCycles;
    end
    clocks = 0;
  end

  always @(negedge clk) begin
    clocks <= clocks + 1;
    if (clocks >= max_cycles) begin
      $display("FAIL: %s (watchdog at cycle %0d)", test_name, clocks);
      $finish;
    end
  end

  // ---- Sequencing --------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "time_stamps";
    end
    unique case (test_name)
      "time_stamps": test_id = TimeStamps;
      "time_bases": test_id = TimeBases;
      "time_bases_fast": test_id = TimeBasesFast;
      "time_bases_change": test_id = TimeBasesChange;
      default: begin
        $display("FAIL: %s (unknown test)", test_name);
        $finish;
      end
    endcase
    tick_step = (test_id == TimeBasesFast) ? 64 : 8;
    csr_time_tick_step = gy_tick_step_t'(tick_step);
    run_cycles   = (test_id == TimeStamps) ? 50000 : int'(2000 * UsCycles / longint'(tick_step)) + 1000;
    new_step = tick_step;
    change_cycle = run_cycles + 1;
    if (test_id == TimeBasesChange) begin
      new_step     = 64;
      change_cycle = 200000;
      run_cycles   = 300000;
    end

    errors = 0;
    cycle = 0;
    rx_count = 0;
    tx_count = 0;
    us_count = 0;
    ms_count = 0;
    offset_quiet = 0;
    sec_now = 64'h0000_7FFF_FFFF_FFF0;
    frac_now = (64'd1_000_000_000 - 2000) * FracPerNs;
    for (int p = 0; p < Ports; p++) begin
      rx_expect[p] = '0;
      tx_expect[p] = '0;
      csr_time_rx_offset[p] = random_offset();
      csr_time_tx_offset[p] = random_offset();
    end
    rx_due            = '0;
    tx_due            = '0;
    edge_rx_due       = 1'b0;

    rst_n             = 1'b0;
    mac_time_rx_start = '0;
    mac_time_rx_lane4 = '0;
    mac_time_tx_start = '0;
    mac_time_tx_lane4 = '0;
    reset_count       = 0;
    advance_time();
  end

  // Reset is released at a falling edge, and cycle 1 follows the first rising
  // edge out of reset
  int reset_count;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_count++;
      rst_n = (reset_count == 3);
    end else begin
      cycle++;
      apply_due();
      check_stamps();
      check_bases();
      if (cycle == change_cycle) begin
        csr_time_tick_step = gy_tick_step_t'(new_step);
      end
      time_prev = time_in;
      advance_time();
      drive_offsets();
      drive_pulses();
      drive_edge();
      plan_stamps();
      if (cycle == run_cycles) begin
        $display("INFO: %0d receive and %0d transmit stamps, %0d us and %0d ms ticks", rx_count,
                 tx_count, us_count, ms_count);
        $display("INFO: %s: %0d cycles", test_name, clocks);
        if (test_id != TimeStamps && ms_count != 2) begin
          error($sformatf("%0d millisecond ticks in two milliseconds", ms_count));
        end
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
