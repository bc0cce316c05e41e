// =============================================================================
// tb_txsched_report.sv : Start and status reports of both ports
// =============================================================================

// The testbench drives with blocking assignments and mixes int and longint
// cycle arithmetic.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */

module tb_txsched_report;

  import gy_pkg::*;

  parameter int PORTS = 2;

  localparam int MaxCycles = 200000;
  localparam int Second = PORTS - 1;

  // ---- Clock and reset ------------------------------------------------------------

  logic   clk;
  logic   rst_n;
  longint cyc;
  int     errors;
  string  test_name;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // ---- Unit under test --------------------------------------------------------------

  logic           [PORTS-1:0] arm_report_start;
  gy_sess_t       [PORTS-1:0] arm_report_session;
  logic           [PORTS-1:0] arm_report_vlan;
  logic           [PORTS-1:0] mac_time_tx_lane4;
  gy_ts_t         [PORTS-1:0] time_txsched_tx_ts;
  gy_tx_commit_t  [PORTS-1:0] txspec_commit;
  logic                       ord_start_valid;
  gy_ord_start_t              ord_start;
  logic                       ord_status_valid;
  gy_ord_status_t             ord_status;

  gy_txsched_report #(
      .PORTS(PORTS)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .arm_report_start  (arm_report_start),
      .arm_report_session(arm_report_session),
      .arm_report_vlan   (arm_report_vlan),
      .mac_time_tx_lane4 (mac_time_tx_lane4),
      .time_txsched_tx_ts(time_txsched_tx_ts),
      .txspec_commit     (txspec_commit),
      .ord_start_valid   (ord_start_valid),
      .ord_start         (ord_start),
      .ord_status_valid  (ord_status_valid),
      .ord_status        (ord_status)
  );

  // ---- Time stamps --------------------------------------------------------------------
  // Loaded by every start of the port, as gy_time does, so the stamp of a
  // start is the value seen in the cycle after it.

  for (genvar p = 0; p < PORTS; p++) begin : g_time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_txsched_tx_ts[p] <= '0;
      end else if (arm_report_start[p]) begin
        time_txsched_tx_ts[p].sec  <= GY_SEC_W'(p);
        time_txsched_tx_ts[p].ns   <= GY_NS_W'(cyc);
        time_txsched_tx_ts[p].frac <= 16'(cyc * 7 + p);
      end
    end
  end

  // ---- Event schedule ------------------------------------------------------------------
  // A test fills the cycles of starts and decisions per port and runs them.

  typedef struct {
    longint cycle;
    int     port;
  } event_t;

  bit     start_at    [PORTS][longint];
  bit     decide_at   [PORTS][longint];
  longint last_cycle;

  event_t start_due   [$];
  event_t status_due  [$];
  int     starts_seen;
  int     statuses_seen;
  int     starts_late;
  int     statuses_late;
  int     starts_total;
  int     statuses_total;

  function automatic gy_sess_t session_of(int port, longint id);
    return gy_sess_t'((id * PORTS + port) % 64);
  endfunction

  function automatic gy_clid_t clid_of(int port, longint id);
    return gy_clid_t'(64'h1000_0000 * (port + 1) + id);
  endfunction

  // Drive on the falling edge
  task automatic run_schedule();
    while (cyc <= last_cycle + 4) begin
      @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        arm_report_start[p]   = start_at[p].exists(cyc);
        arm_report_session[p] = session_of(p, cyc);
        arm_report_vlan[p]    = cyc[0] ^ p[0];
        mac_time_tx_lane4[p]  = cyc[1];
        txspec_commit[p]      = '0;
        if (decide_at[p].exists(cyc)) begin
          txspec_commit[p].valid   = 1'b1;
          txspec_commit[p].commit  = cyc[2];
          txspec_commit[p].port    = gy_port_t'(p);
          txspec_commit[p].session = session_of(p, cyc);
          txspec_commit[p].kind    = GY_TXK_ORDER;
          txspec_commit[p].clid    = clid_of(p, cyc);
          txspec_commit[p].vseq    = gy_vseq_t'(cyc);
          txspec_commit[p].status  = cyc[2] ? GY_OSTAT_SENT : GY_OSTAT_ABORT_GO;
          txspec_commit[p].ts      = '{sec: GY_SEC_W'(p + 2), ns: GY_NS_W'(cyc), frac: 16'(p)};
        end else if (cyc % 5 == 2) begin
          // A non-order commit between decisions
          txspec_commit[p].valid   = 1'b1;
          txspec_commit[p].commit  = 1'b1;
          txspec_commit[p].session = session_of(p, cyc);
          txspec_commit[p].kind    = GY_TXK_ACK;
        end
        if (arm_report_start[p]) begin
          start_due.push_back('{cycle: cyc, port: p});
          starts_total++;
        end
        if (decide_at[p].exists(cyc)) begin
          status_due.push_back('{cycle: cyc, port: p});
          statuses_total++;
        end
      end
    end
  endtask

  // ---- Scoreboard ------------------------------------------------------------------------
  // Each report must match exactly one event not yet reported. Port 0 is
  // reported in the cycle after its event. Port 1 is reported one cycle
  // later only when port 0 had an event of the same kind in the same cycle.

  function automatic bit lower_port_met(ref bit at[PORTS][longint], input event_t e);
    for (int p = 0; p < e.port; p++) begin
      if (at[p].exists(e.cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Starts
      if (ord_start_valid) begin
        automatic int found = -1;
        foreach (start_due[i]) begin
          if ((found < 0) && (int'(ord_start.port) == start_due[i].port)) found = i;
        end
        if (found < 0) begin
          error($sformatf("ord_start for port %0d with no start due", ord_start.port));
        end else begin
          automatic event_t e = start_due[found];
          automatic longint delay = cyc - e.cycle;
          if (ord_start.session != session_of(e.port, e.cycle) || ord_start.vlan != (e.cycle[0] ^ e.port[0])
              || ord_start.lane4 != e.cycle[1] || ord_start.ts.sec != GY_SEC_W'(e.port)
              || ord_start.ts.ns != GY_NS_W'(e.cycle) || ord_start.ts.frac != 16'(e.cycle * 7 + e.port))
            error($sformatf("ord_start of port %0d from cycle %0d has wrong fields", e.port, e.cycle));
          check_delay("ord_start", e, delay, lower_port_met(start_at, e));
          if (delay == 2) starts_late++;
          start_due.delete(found);
          starts_seen++;
        end
      end

      // Statuses
      if (ord_status_valid) begin
        automatic int found = -1;
        foreach (status_due[i]) begin
          if ((found < 0) && (ord_status.clid == clid_of(status_due[i].port, status_due[i].cycle)))
            found = i;
        end
        if (found < 0) begin
          error($sformatf("ord_status for clid %h with no decision due", ord_status.clid));
        end else begin
          automatic event_t e = status_due[found];
          automatic longint delay = cyc - e.cycle;
          if (ord_status.session != session_of(e.port, e.cycle) || ord_status.vseq != gy_vseq_t'(e.cycle)
              || ord_status.ts.sec != GY_SEC_W'(e.port + 2) || ord_status.ts.ns != GY_NS_W'(e.cycle)
              || ord_status.status != (e.cycle[2] ? GY_OSTAT_SENT : GY_OSTAT_ABORT_GO))
            error($sformatf("ord_status of port %0d from cycle %0d has wrong fields", e.port, e.cycle));
          check_delay("ord_status", e, delay, lower_port_met(decide_at, e));
          if (delay == 2) statuses_late++;
          status_due.delete(found);
          statuses_seen++;
        end
      end

      // Nothing may be older than two cycles
      foreach (start_due[i])
        if (cyc - start_due[i].cycle > 2)
          error($sformatf("start of port %0d in cycle %0d never reported", start_due[i].port,
                          start_due[i].cycle));
      foreach (status_due[i])
        if (cyc - status_due[i].cycle > 2)
          error($sformatf("decision of port %0d in cycle %0d never reported", status_due[i].port,
                          status_due[i].cycle));
      start_due  = start_due.find(x) with (cyc - x.cycle <= 2);
      status_due = status_due.find(x) with (cyc - x.cycle <= 2);
    end
  end

  function automatic void check_delay(string what, event_t e, longint delay, bit met);
    if (!((delay == 1) || ((delay == 2) && met)))
      error($sformatf("%s of port %0d from cycle %0d reported after %0d cycles", what, e.port,
                      e.cycle, delay));
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR [cycle %0d] %s", cyc, text);
  endfunction

  // ---- Tests -------------------------------------------------------------------------------

  // Two events of every kind and port, the second port offset by -6 to +6
  // cycles, and the start of one port next to the decision of the other
  task automatic t_offsets();
    longint base = 20;
    for (int offset = -6; offset <= 6; offset++) begin
      for (int mix = 0; mix < 2; mix++) begin
        start_at[0][base] = 1'b1;
        decide_at[0][base + 3 * mix] = 1'b1;
        if (PORTS > 1) begin
          start_at[Second][base + offset] = 1'b1;
          decide_at[Second][base + offset + 3 * mix] = 1'b1;
        end
        base += 24;
      end
    end
    // Both ports at the shortest spacing of a port, every phase
    for (int phase = 0; phase < 8; phase++) begin
      for (int k = 0; k < 6; k++) begin
        start_at[0][base + 8 * k] = 1'b1;
        decide_at[0][base + 8 * k + 4] = 1'b1;
        if (PORTS > 1) begin
          start_at[Second][base + 8 * k + phase] = 1'b1;
          decide_at[Second][base + 8 * k + 4 + phase] = 1'b1;
        end
      end
      base += 72;
    end
    // Port 1 one cycle ahead of port 0 in both kinds, then a collision of
    // the decisions right after a collision of the starts
    start_at[0][base + 1] = 1'b1;
    decide_at[0][base + 1] = 1'b1;
    if (PORTS > 1) begin
      start_at[Second][base] = 1'b1;
      decide_at[Second][base] = 1'b1;
      start_at[Second][base + 9] = 1'b1;
      decide_at[Second][base + 10] = 1'b1;
    end
    start_at[0][base + 9] = 1'b1;
    decide_at[0][base + 10] = 1'b1;
    last_cycle = base + 12;
    run_schedule();
  endtask

  // Random events at two or more cycles apart per port, tighter than any
  // frame allows
  task automatic t_random();
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int p = 0; p < PORTS; p++) begin
      longint next_start = 10 + p;
      longint next_decide = 12;
      while (next_start < 60000) begin
        start_at[p][next_start] = 1'b1;
        next_start += 2 + $urandom_range(0, 3);
      end
      while (next_decide < 60000) begin
        decide_at[p][next_decide] = 1'b1;
        next_decide += 2 + $urandom_range(0, 3);
      end
    end
    last_cycle = 60000;
    run_schedule();
  endtask

  // ---- Main ----------------------------------------------------------------------------------

  initial begin
    cyc                = 0;
    errors             = 0;
    rst_n              = 1'b0;
    arm_report_start   = '0;
    arm_report_session = '0;
    arm_report_vlan    = '0;
    mac_time_tx_lane4  = '0;
    txspec_commit      = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "txsched_report_offsets";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "txsched_report_offsets":      t_offsets();
      "txsched_report_random":       t_random();
      "txsched_report_random_small": t_random();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(negedge clk);
    if (start_due.size() != 0 || status_due.size() != 0) error("reports still due at the end");
    if (starts_seen != starts_total || statuses_seen != statuses_total)
      error($sformatf("%0d of %0d starts and %0d of %0d statuses reported", starts_seen,
                      starts_total, statuses_seen, statuses_total));
    $display("MEASURE %s starts=%0d statuses=%0d starts_one_late=%0d statuses_one_late=%0d",
             test_name, starts_total, statuses_total, starts_late, statuses_late);
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    wait (cyc > MaxCycles);
    $display("FAIL: %s (cycle limit)", test_name);
    $finish;
  end

endmodule
