// =============================================================================
// gy_mac_cov.sv : cover points of gy_mac
// =============================================================================

module gy_mac_cov (
    input logic clk,
    input logic rst_n,
    input logic mac_time_rx_start,
    input logic mac_time_rx_lane4,
    input logic mac_time_tx_start,
    input logic mac_time_tx_lane4
);

  // ---- Start lanes -----------------------------------------------------------

  c_rx_start_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) mac_time_rx_start && !mac_time_rx_lane4);

  c_rx_start_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n) mac_time_rx_start && mac_time_rx_lane4);

  c_tx_start_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) mac_time_tx_start && !mac_time_tx_lane4);

  c_tx_start_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n) mac_time_tx_start && mac_time_tx_lane4);

endmodule

bind gy_mac gy_mac_cov u_mac_cov (.*);
