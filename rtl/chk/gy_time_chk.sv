// =============================================================================
// gy_time_chk.sv : bound assertions for gy_time
// =============================================================================

module gy_time_chk
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS = 2,
    localparam int unsigned OffW  = GY_NS_W + GY_FRAC_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input gy_ts_t                              time_in,
    input logic          [PORTS-1:0][OffW-1:0] csr_time_rx_offset,
    input logic          [PORTS-1:0][OffW-1:0] csr_time_tx_offset,
    input gy_tick_step_t                       csr_time_tick_step,
    input logic          [PORTS-1:0]           mac_time_rx_start,
    input logic          [PORTS-1:0]           mac_time_rx_lane4,
    input logic          [PORTS-1:0]           mac_time_tx_start,
    input logic          [PORTS-1:0]           mac_time_tx_lane4,
    input gy_ts_t        [PORTS-1:0]           time_frame_rx_ts,
    input gy_ts_t        [PORTS-1:0]           time_txsched_tx_ts,
    input gy_cyc_t                             time_cycle,
    input logic                                time_us_tick,
    input logic                                time_ms_tick
);

  localparam longint MsPeriod = 1000 * longint'(GY_TICK_PERIOD);
  localparam int unsigned GapW = 22;

  // ---- Inputs ----------------------------------------------------------------

  a_time_in_ns :
  assert property (@(posedge clk) disable iff (!rst_n) time_in.ns < GY_NS_PER_SEC);

  logic unused_inputs;

  assign unused_inputs = ^{time_in.sec, time_in.frac};

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_rx_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
      csr_time_rx_offset[p][OffW-1:GY_FRAC_W] < GY_NS_PER_SEC);

    a_tx_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
      csr_time_tx_offset[p][OffW-1:GY_FRAC_W] < GY_NS_PER_SEC);

    // ---- Stamps ------------------------------------------------------------------
    // Registered copies stand in for $past, which Verilator was seen to share
    // between iterations of a generate loop.

    logic   rx_start_q;
    logic   tx_start_q;
    gy_ts_t rx_ts_q;
    gy_ts_t tx_ts_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_start_q <= 1'b1;
        tx_start_q <= 1'b1;
        rx_ts_q    <= '0;
        tx_ts_q    <= '0;
      end else begin
        rx_start_q <= mac_time_rx_start[p];
        tx_start_q <= mac_time_tx_start[p];
        rx_ts_q    <= time_frame_rx_ts[p];
        tx_ts_q    <= time_txsched_tx_ts[p];
      end
    end

    a_rx_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rx_start_q |-> (time_frame_rx_ts[p] == rx_ts_q));

    a_tx_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !tx_start_q |-> (time_txsched_tx_ts[p] == tx_ts_q));

    a_rx_wrapped :
    assert property (@(posedge clk) disable iff (!rst_n) time_frame_rx_ts[p].ns < GY_NS_PER_SEC);

    a_tx_wrapped :
    assert property (@(posedge clk) disable iff (!rst_n) time_txsched_tx_ts[p].ns < GY_NS_PER_SEC);

    a_rx_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      mac_time_rx_lane4[p] |-> mac_time_rx_start[p]);

    a_tx_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      mac_time_tx_lane4[p] |-> mac_time_tx_start[p]);
  end

  // ---- Cycle counter ------------------------------------------------------------

  a_cycle_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (time_cycle == $past(
      time_cycle
  ) + GY_CYC_W'(1)));

  // ---- Time bases ------------------------------------------------------------------
  // With a steady step S, a gap of G cycles between ticks meets
  // |G x S - period| < S, which at the reset step is 390 or 391 cycles a
  // microsecond and exactly 390,625 a millisecond. A gap in which the step
  // changed is not checked. The span takes the step of the previous cycle,
  // because a new step is visible in its first cycle while the gap so far
  // was built with the old one.

  logic          [GapW-1:0] us_gap_q;
  logic          [GapW-1:0] ms_gap_q;
  logic                     us_seen_q;
  logic                     ms_seen_q;
  logic                     us_steady_q;
  logic                     ms_steady_q;
  gy_tick_step_t            step_q;
  logic                     step_same;
  longint                   step;
  longint                   us_span;
  longint                   ms_span;

  assign step_same = (csr_time_tick_step == step_q);
  assign step      = longint'(step_q);
  assign us_span   = longint'(us_gap_q) * step;
  assign ms_span   = longint'(ms_gap_q) * step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_gap_q    <= '0;
      ms_gap_q    <= '0;
      us_seen_q   <= 1'b0;
      ms_seen_q   <= 1'b0;
      us_steady_q <= 1'b1;
      ms_steady_q <= 1'b1;
      step_q      <= GY_TICK_STEP_RESET;
    end else begin
      us_gap_q    <= time_us_tick ? GapW'(1) : us_gap_q + GapW'(1);
      ms_gap_q    <= time_ms_tick ? GapW'(1) : ms_gap_q + GapW'(1);
      us_seen_q   <= us_seen_q || time_us_tick;
      ms_seen_q   <= ms_seen_q || time_ms_tick;
      us_steady_q <= step_same && (us_steady_q || time_us_tick);
      ms_steady_q <= step_same && (ms_steady_q || time_ms_tick);
      step_q      <= csr_time_tick_step;
    end
  end

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (csr_time_tick_step != '0) && (32'(csr_time_tick_step) <= GY_TICK_PERIOD));

  a_us_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (time_us_tick && us_seen_q && us_steady_q) |->
      (us_span > longint'(GY_TICK_PERIOD) - step) && (us_span < longint'(GY_TICK_PERIOD) + step));

  a_us_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    us_steady_q |-> (us_span < longint'(GY_TICK_PERIOD) + step));

  a_ms_on_us :
  assert property (@(posedge clk) disable iff (!rst_n) time_ms_tick |-> time_us_tick);

  a_ms_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (time_ms_tick && ms_seen_q && ms_steady_q) |->
      (ms_span > MsPeriod - step) && (ms_span < MsPeriod + step));

  a_ms_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) ms_steady_q |-> (ms_span < MsPeriod + step));

endmodule

`ifndef SYNTHESIS
bind gy_time gy_time_chk #(.PORTS(PORTS)) u_time_chk (.*);
`endif
