// =============================================================================
// gy_time.sv : frame timestamps, cycle counter and time bases
// =============================================================================

module gy_time
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS = 2,
    localparam int unsigned OffW  = GY_NS_W + GY_FRAC_W
) (
    input logic   clk,
    input logic   rst_n,
    input gy_ts_t time_in,

    input logic          [PORTS-1:0][OffW-1:0] csr_time_rx_offset,
    input logic          [PORTS-1:0][OffW-1:0] csr_time_tx_offset,
    input gy_tick_step_t                       csr_time_tick_step,

    input logic [PORTS-1:0] mac_time_rx_start,
    input logic [PORTS-1:0] mac_time_rx_lane4,
    input logic [PORTS-1:0] mac_time_tx_start,
    input logic [PORTS-1:0] mac_time_tx_lane4,

    output gy_ts_t  [PORTS-1:0] time_frame_rx_ts,
    output gy_ts_t  [PORTS-1:0] time_txsched_tx_ts,
    output gy_cyc_t             time_cycle,
    output logic                time_us_tick,
    output logic                time_ms_tick
);

  localparam int unsigned UsAccW = GY_TICK_STEP_W;
  localparam int unsigned UsPerMs = 1000;
  localparam int unsigned MsCountW = 10;

  // ---- Timestamp arithmetic ----------------------------------------------------
  // Each port offset is held for both start lanes, reduced below one second
  // with the carry kept apart, and also with one second taken off. A stamp is
  // then one add on each side and a select by the sign, since a time and a
  // reduced offset stay below two seconds.
  localparam int unsigned SumW = OffW + 2;

  typedef logic signed [SumW-1:0] fixed_t;

  localparam fixed_t Lane4Offset = fixed_t'({GY_LANE4_NS, GY_LANE4_FRAC});
  localparam fixed_t OneSecond = fixed_t'({GY_NS_PER_SEC, GY_FRAC_W'(0)});

  typedef struct packed {
    fixed_t lane0;
    fixed_t lane0_wrap;
    fixed_t lane4;
    fixed_t lane4_wrap;
    logic   lane4_carry;
  } offset_set_t;

  function automatic offset_set_t offset_set(input logic [OffW-1:0] offset);
    offset_set_t set_value;
    fixed_t      sum;
    fixed_t      sum_less_one;
    fixed_t      sum_less_two;
    sum                   = fixed_t'(offset) + Lane4Offset;
    sum_less_one          = fixed_t'(offset) + Lane4Offset - OneSecond;
    sum_less_two          = fixed_t'(offset) + Lane4Offset - OneSecond - OneSecond;
    set_value.lane0       = fixed_t'(offset);
    set_value.lane0_wrap  = fixed_t'(offset) - OneSecond;
    set_value.lane4_carry = (sum_less_one >= 0);
    set_value.lane4       = set_value.lane4_carry ? sum_less_one : sum;
    set_value.lane4_wrap  = set_value.lane4_carry ? sum_less_two : sum_less_one;
    return set_value;
  endfunction

  // Both lane sums and the second candidates are formed in parallel, so the
  // lane and the sign only steer the final select.
  function automatic gy_ts_t stamp(input gy_ts_t now, input offset_set_t offsets,
                                   input logic lane4);
    fixed_t                base;
    logic   [    OffW-1:0] plain0;
    fixed_t                wrapped0;
    logic   [    OffW-1:0] plain4;
    fixed_t                wrapped4;
    logic   [GY_SEC_W-1:0] sec_plus1;
    logic   [GY_SEC_W-1:0] sec_plus2;
    gy_ts_t                result;
    base      = fixed_t'({now.ns, now.frac});
    plain0    = OffW'(base + offsets.lane0);
    wrapped0  = base + offsets.lane0_wrap;
    plain4    = OffW'(base + offsets.lane4);
    wrapped4  = base + offsets.lane4_wrap;
    sec_plus1 = now.sec + GY_SEC_W'(1);
    sec_plus2 = now.sec + GY_SEC_W'(2);
    if (!lane4) begin
      if (wrapped0 < 0) begin
        result.sec = now.sec;
        {result.ns, result.frac} = plain0;
      end else begin
        result.sec = sec_plus1;
        {result.ns, result.frac} = wrapped0[OffW-1:0];
      end
    end else begin
      if (wrapped4 < 0) begin
        result.sec = offsets.lane4_carry ? sec_plus1 : now.sec;
        {result.ns, result.frac} = plain4;
      end else begin
        result.sec = offsets.lane4_carry ? sec_plus2 : sec_plus1;
        {result.ns, result.frac} = wrapped4[OffW-1:0];
      end
    end
    return result;
  endfunction

  // ---- Offsets ------------------------------------------------------------------
  // A changed offset applies to start pulses from the next cycle on.

  offset_set_t [PORTS-1:0] rx_offset_q;
  offset_set_t [PORTS-1:0] tx_offset_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_offset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_offset_q[p] <= offset_set('0);
        tx_offset_q[p] <= offset_set('0);
      end else begin
        rx_offset_q[p] <= offset_set(csr_time_rx_offset[p]);
        tx_offset_q[p] <= offset_set(csr_time_tx_offset[p]);
      end
    end
  end

  // ---- Receive stamps -------------------------------------------------------------
  // The start pulse follows its start character by one cycle, so the time of
  // that cycle is taken from a registered copy.

  gy_ts_t time_prev_q;

  always_ff @(posedge clk) begin
    time_prev_q <= time_in;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_rx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_frame_rx_ts[p] <= '0;
      end else if (mac_time_rx_start[p]) begin
        time_frame_rx_ts[p] <= stamp(time_prev_q, rx_offset_q[p], mac_time_rx_lane4[p]);
      end
    end
  end

  // ---- Transmit stamps --------------------------------------------------------------
  // The start pulse is in the cycle of its start character, so the stamp is
  // taken from time_in directly.

  for (genvar p = 0; p < PORTS; p++) begin : g_tx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_txsched_tx_ts[p] <= '0;
      end else if (mac_time_tx_start[p]) begin
        time_txsched_tx_ts[p] <= stamp(time_in, tx_offset_q[p], mac_time_tx_lane4[p]);
      end
    end
  end

  // ---- Cycle counter ------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_cycle <= '0;
    end else begin
      time_cycle <= time_cycle + GY_CYC_W'(1);
    end
  end

  // ---- Time bases -----------------------------------------------------------------------
  // The accumulator gains TIME_TICK_STEP per cycle and ticks on every 3125,
  // 390 or 391 cycles apart at the reset step of 8. The register holds the
  // step within 1 to 3125, so at most one tick falls in a cycle. A new step
  // applies from the next cycle and the accumulator keeps its phase.

  logic [  UsAccW-1:0] us_acc_q;
  logic [    UsAccW:0] us_acc_sum;
  logic                us_wrap;
  logic [MsCountW-1:0] ms_count_q;
  logic                ms_wrap;

  assign us_acc_sum = {1'b0, us_acc_q} + {1'b0, csr_time_tick_step};
  assign us_wrap    = us_acc_sum >= (UsAccW + 1)'(GY_TICK_PERIOD);
  assign ms_wrap    = us_wrap && (ms_count_q == MsCountW'(UsPerMs - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_acc_q     <= '0;
      ms_count_q   <= '0;
      time_us_tick <= 1'b0;
      time_ms_tick <= 1'b0;
    end else begin
      us_acc_q <= us_wrap ? UsAccW'(us_acc_sum - (UsAccW + 1)'(GY_TICK_PERIOD))
                          : us_acc_sum[UsAccW-1:0];
      time_us_tick <= us_wrap;
      time_ms_tick <= ms_wrap;
      if (us_wrap) begin
        ms_count_q <= ms_wrap ? '0 : ms_count_q + MsCountW'(1);
      end
    end
  end

endmodule
