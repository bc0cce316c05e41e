// =============================================================================
// gy_mac.sv : per-port XGMII MAC
// =============================================================================

module gy_mac
  import gy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- XGMII ---------------------------------------------------------------
    input  logic [63:0] xgmii_rx_data,
    input  logic [ 7:0] xgmii_rx_ctrl,
    output logic [63:0] xgmii_tx_data,
    output logic [ 7:0] xgmii_tx_ctrl,

    // ---- Receive -------------------------------------------------------------
    output gy_rx_beat_t mac_rxparse_beat,
    output gy_rx_end_t  mac_rxparse_end,
    output logic        mac_time_rx_start,
    output logic        mac_time_rx_lane4,

    // ---- Transmit ------------------------------------------------------------
    output logic        mac_time_tx_start,
    output logic        mac_time_tx_lane4,
    input  logic        txspec_mac_start,
    input  gy_tx_beat_t txspec_mac_beat,
    output logic        mac_txspec_ready,
    output logic        mac_txspec_lane4,

    // ---- Counters ------------------------------------------------------------
    output logic       mac_csr_rx_good,
    output logic       mac_csr_rx_drop_valid,
    output gy_rxdrop_e mac_csr_rx_drop,
    output logic       mac_csr_tx_frame,
    output logic       mac_csr_tx_killed
);

  gy_mac_rx u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_ready            (top_ready),
      .xgmii_rx_data        (xgmii_rx_data),
      .xgmii_rx_ctrl        (xgmii_rx_ctrl),
      .mac_rxparse_beat     (mac_rxparse_beat),
      .mac_rxparse_end      (mac_rxparse_end),
      .mac_time_rx_start    (mac_time_rx_start),
      .mac_time_rx_lane4    (mac_time_rx_lane4),
      .mac_csr_rx_good      (mac_csr_rx_good),
      .mac_csr_rx_drop_valid(mac_csr_rx_drop_valid),
      .mac_csr_rx_drop      (mac_csr_rx_drop)
  );

  gy_mac_tx u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_ready        (top_ready),
      .txspec_mac_start (txspec_mac_start),
      .txspec_mac_beat  (txspec_mac_beat),
      .mac_txspec_ready (mac_txspec_ready),
      .mac_txspec_lane4 (mac_txspec_lane4),
      .xgmii_tx_data    (xgmii_tx_data),
      .xgmii_tx_ctrl    (xgmii_tx_ctrl),
      .mac_time_tx_start(mac_time_tx_start),
      .mac_time_tx_lane4(mac_time_tx_lane4),
      .mac_csr_tx_frame (mac_csr_tx_frame),
      .mac_csr_tx_killed(mac_csr_tx_killed)
  );

endmodule
