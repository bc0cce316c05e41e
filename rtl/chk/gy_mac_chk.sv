// =============================================================================
// gy_mac_chk.sv : bound assertions for gy_mac
// =============================================================================

module gy_mac_chk
  import gy_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               top_ready,
    input logic        [63:0] xgmii_rx_data,
    input logic        [ 7:0] xgmii_rx_ctrl,
    input logic        [63:0] xgmii_tx_data,
    input logic        [ 7:0] xgmii_tx_ctrl,
    input gy_rx_beat_t        mac_rxparse_beat,
    input gy_rx_end_t         mac_rxparse_end,
    input logic               mac_time_rx_start,
    input logic               mac_time_rx_lane4,
    input logic               mac_time_tx_start,
    input logic               mac_time_tx_lane4,
    input logic               txspec_mac_start,
    input gy_tx_beat_t        txspec_mac_beat,
    input logic               mac_txspec_ready,
    input logic               mac_txspec_lane4,
    input logic               mac_csr_rx_good,
    input logic               mac_csr_rx_drop_valid,
    input gy_rxdrop_e         mac_csr_rx_drop,
    input logic               mac_csr_tx_frame,
    input logic               mac_csr_tx_killed
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned GapMin = 9;
  localparam int unsigned GapNom = 12;
  localparam int unsigned IdleLane0 = 12;
  localparam int unsigned CountMax = 63;

  gy_rx_beat_t rx;

  assign rx = mac_rxparse_beat;

  // ---- Receive beats ---------------------------------------------------------

  logic rx_in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame_q <= 1'b0;
    end else if (rx.valid) begin
      rx_in_frame_q <= !rx.eof;
    end
  end

  a_rx_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rx.valid |-> (rx.keep == '0 && !rx.sof && !rx.eof));

  a_rx_sof_opens :
  assert property (@(posedge clk) disable iff (!rst_n) rx.valid |-> (rx.sof == !rx_in_frame_q));

  a_rx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rx_in_frame_q |-> rx.valid);

  a_rx_sof_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rx.sof && !rx.eof) |-> (rx.keep == (rx.lane4 ? 8'hF0 : 8'hFF)));

  a_rx_body_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rx.valid && !rx.sof && !rx.eof) |-> (rx.keep == 8'hFF));

  a_rx_eof_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rx.eof && !rx.sof) |-> ((rx.keep & (rx.keep + 8'd1)) == '0));

  a_rx_lane4_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rx.valid && !rx.sof) |-> (rx.lane4 == $past(
      rx.lane4
  )));

  // ---- Receive start and end ---------------------------------------------------

  a_rx_time_then_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_time_rx_start |=> (rx.valid && rx.sof && rx.lane4 == $past(
      mac_time_rx_lane4
  )));

  a_rx_sof_after_time :
  assert property (@(posedge clk) disable iff (!rst_n) (rx.valid && rx.sof) |-> $past(
      mac_time_rx_start
  ));

  a_rx_time_lane :
  assert property (@(posedge clk) disable iff (!rst_n) mac_time_rx_lane4 |-> mac_time_rx_start);

  a_rx_closed_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mac_time_rx_start |-> $past(top_ready));

  a_rx_end_timing :
  assert property (@(posedge clk) disable iff (!rst_n) mac_rxparse_end.valid == $past(
      rx.valid && rx.eof
  ));

  a_rx_end_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_rxparse_end.valid |-> (mac_rxparse_end.good == (mac_rxparse_end.drop == GY_RXDROP_NONE)));

  a_rx_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mac_rxparse_end.valid |-> !mac_rxparse_end.good);

  a_rx_csr_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_csr_rx_good == (mac_rxparse_end.valid && mac_rxparse_end.good));

  a_rx_csr_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_csr_rx_drop_valid == (mac_rxparse_end.valid && !mac_rxparse_end.good));

  a_rx_csr_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_csr_rx_drop_valid |-> (mac_csr_rx_drop == mac_rxparse_end.drop));

  // ---- Transmit request side -------------------------------------------------------

  logic tx_take;
  logic tx_beats_q;
  logic tx_first_q;

  assign tx_take = txspec_mac_start && mac_txspec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beats_q <= 1'b0;
      tx_first_q <= 1'b0;
    end else begin
      tx_first_q <= tx_take;
      if (tx_take) begin
        tx_beats_q <= 1'b1;
      end else if (txspec_mac_beat.valid && txspec_mac_beat.eof) begin
        tx_beats_q <= 1'b0;
      end
    end
  end

  a_tx_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) txspec_mac_start |-> mac_txspec_ready);

  a_tx_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) mac_txspec_ready |-> $past(top_ready));

  a_tx_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n) tx_take |=> !mac_txspec_ready);

  a_tx_beats_follow :
  assert property (@(posedge clk) disable iff (!rst_n) tx_beats_q |-> txspec_mac_beat.valid);

  a_tx_beats_inside :
  assert property (@(posedge clk) disable iff (!rst_n) txspec_mac_beat.valid |-> tx_beats_q);

  a_tx_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    txspec_mac_beat.valid |-> (txspec_mac_beat.sof == tx_first_q));

  a_tx_eof_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_mac_beat.valid && txspec_mac_beat.eof)
    |-> (txspec_mac_beat.bytes >= 4'd1 && txspec_mac_beat.bytes <= 4'd8));

  // ---- Transmit wire ----------------------------------------------------------------

  logic [Lanes-1:0] tx_start_char;
  logic [Lanes-1:0] tx_end_char;

  for (genvar i = 0; i < Lanes; i++) begin : g_tx_lane
    assign tx_start_char[i] = xgmii_tx_ctrl[i] && (xgmii_tx_data[8*i+:8] == GY_XGMII_START);
    assign tx_end_char[i]   = xgmii_tx_ctrl[i] && (xgmii_tx_data[8*i+:8] == GY_XGMII_TERM
                                                 || xgmii_tx_data[8*i+:8] == GY_XGMII_ERROR);
  end

  a_tx_start_timing :
  assert property (@(posedge clk) disable iff (!rst_n) mac_time_tx_start == $past(tx_take));

  a_tx_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_time_tx_start |-> (mac_time_tx_lane4 == $past(
      mac_txspec_lane4
  )));

  a_tx_start_char :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_start_char == (!mac_time_tx_start ? 8'h00 : mac_time_tx_lane4 ? 8'h10 : 8'h01));

  a_tx_lane4_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mac_time_tx_start && mac_time_tx_lane4)
    |-> (xgmii_tx_ctrl[3:0] == 4'hF && xgmii_tx_data[31:0] == {4{GY_XGMII_IDLE}}));

  // Gap model: the deficit never leaves 0..3 when the nominal gap is 12
  logic              tx_in_flight_q;
  logic        [5:0] tx_since_q;
  logic        [5:0] tx_idle_q;
  logic        [1:0] tx_deficit_q;
  logic        [2:0] tx_end_lane;
  logic        [5:0] tx_gap;
  logic signed [7:0] tx_deficit_sum;

  always_comb begin
    tx_end_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (tx_end_char[i]) begin
        tx_end_lane = 3'(i);
      end
    end
  end

  assign tx_gap         = tx_since_q + (mac_time_tx_lane4 ? 6'd4 : 6'd0);
  assign tx_deficit_sum = 8'(GapNom) + 8'(tx_deficit_q) - 8'(tx_gap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_in_flight_q <= 1'b0;
      tx_since_q     <= 6'(CountMax);
      tx_idle_q      <= 6'(CountMax);
      tx_deficit_q   <= '0;
    end else begin
      if (mac_time_tx_start) begin
        tx_in_flight_q <= 1'b1;
        tx_deficit_q   <= (tx_deficit_sum < 0) ? 2'd0 : tx_deficit_sum[1:0];
      end else if (tx_in_flight_q && tx_end_char != '0) begin
        tx_in_flight_q <= 1'b0;
      end
      if (tx_end_char != '0) begin
        tx_since_q <= 6'(Lanes) - 6'(tx_end_lane);
        tx_idle_q  <= 6'(Lanes - 1) - 6'(tx_end_lane);
      end else if (!mac_time_tx_start && !tx_in_flight_q) begin
        tx_since_q <= (tx_since_q > 6'(CountMax - Lanes)) ? 6'(CountMax) : tx_since_q + 6'(Lanes);
        tx_idle_q  <= (tx_idle_q > 6'(CountMax - Lanes)) ? 6'(CountMax) : tx_idle_q + 6'(Lanes);
      end
    end
  end

  a_tx_gap_min :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_time_tx_start |-> (tx_gap >= 6'(GapMin)));

  a_tx_deficit :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_time_tx_start |-> (tx_deficit_sum <= 8'sd3));

  // An idle port always offers lane 0 for the next cycle
  a_tx_idle_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      top_ready
  ) && !tx_in_flight_q && !mac_time_tx_start && tx_idle_q >= 6'(IdleLane0)) |->
      (mac_txspec_ready && !mac_txspec_lane4));

  // ---- Transmit frame counts ------------------------------------------------------------

  logic [1:0] tx_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q <= '0;
    end else begin
      tx_open_q <= tx_open_q + 2'(mac_time_tx_start) - 2'(mac_csr_tx_frame || mac_csr_tx_killed);
    end
  end

  a_tx_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(mac_csr_tx_frame && mac_csr_tx_killed));

  a_tx_outcome_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_open_q <= 2'd1);

  a_tx_outcome_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mac_csr_tx_frame || mac_csr_tx_killed) |-> (tx_open_q == 2'd1 || mac_time_tx_start));

  // ---- Unused inputs ------------------------------------------------------------------

  logic unused_inputs;

  assign unused_inputs = ^{xgmii_rx_data, xgmii_rx_ctrl, txspec_mac_beat.kill,
                           txspec_mac_beat.data, rx.data};

endmodule

`ifndef SYNTHESIS
bind gy_mac gy_mac_chk u_mac_chk (.*);
`endif
