// =============================================================================
// gy_rxparse.sv : receive header parse, checksums and session lookup
// =============================================================================

module gy_rxparse
  import gy_pkg::*;
#(
    parameter int unsigned PORTS    = 2,
    parameter int unsigned SESSIONS = 64
) (
    input logic clk,
    input logic rst_n,

    input gy_rx_beat_t [PORTS-1:0] mac_rxparse_beat,
    input gy_rx_end_t  [PORTS-1:0] mac_rxparse_end,
    input gy_cam_wr_t              csr_rxparse_cam_wr,

    output gy_rxp_beat_t   [PORTS-1:0] rxparse_tcprx_beat,
    output gy_rx_hdr_t     [PORTS-1:0] rxparse_tcprx_hdr,
    output gy_rx_verdict_t [PORTS-1:0] rxparse_verdict
);

  logic     [PORTS-1:0]       lane_cam_search;
  logic     [PORTS-1:0][31:0] lane_cam_remote_ip;
  logic     [PORTS-1:0][31:0] lane_cam_local_ip;
  logic     [PORTS-1:0][15:0] lane_cam_remote_port;
  logic     [PORTS-1:0][15:0] lane_cam_local_port;
  logic     [PORTS-1:0]       cam_lane_hit;
  gy_sess_t [PORTS-1:0]       cam_lane_session;

  // ---- Port lanes ------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_lane
    gy_rxparse_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .mac_rxparse_beat    (mac_rxparse_beat[p]),
        .mac_rxparse_end     (mac_rxparse_end[p]),
        .lane_cam_search     (lane_cam_search[p]),
        .lane_cam_remote_ip  (lane_cam_remote_ip[p]),
        .lane_cam_local_ip   (lane_cam_local_ip[p]),
        .lane_cam_remote_port(lane_cam_remote_port[p]),
        .lane_cam_local_port (lane_cam_local_port[p]),
        .cam_lane_hit        (cam_lane_hit[p]),
        .cam_lane_session    (cam_lane_session[p]),
        .rxparse_tcprx_beat  (rxparse_tcprx_beat[p]),
        .rxparse_tcprx_hdr   (rxparse_tcprx_hdr[p]),
        .rxparse_verdict     (rxparse_verdict[p])
    );
  end

  // ---- Session CAM -----------------------------------------------------------

  gy_rxcam #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_cam (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_rxparse_cam_wr  (csr_rxparse_cam_wr),
      .lane_cam_search     (lane_cam_search),
      .lane_cam_remote_ip  (lane_cam_remote_ip),
      .lane_cam_local_ip   (lane_cam_local_ip),
      .lane_cam_remote_port(lane_cam_remote_port),
      .lane_cam_local_port (lane_cam_local_port),
      .cam_lane_hit        (cam_lane_hit),
      .cam_lane_session    (cam_lane_session)
  );

endmodule
