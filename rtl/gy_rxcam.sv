// =============================================================================
// gy_rxcam.sv : 4-tuple session CAM with one search port per port
// =============================================================================

module gy_rxcam
  import gy_pkg::*;
#(
    parameter int unsigned PORTS    = 2,
    parameter int unsigned SESSIONS = 64
) (
    input logic clk,
    input logic rst_n,

    input gy_cam_wr_t csr_rxparse_cam_wr,

    input  logic     [PORTS-1:0]       lane_cam_search,
    input  logic     [PORTS-1:0][31:0] lane_cam_remote_ip,
    input  logic     [PORTS-1:0][31:0] lane_cam_local_ip,
    input  logic     [PORTS-1:0][15:0] lane_cam_remote_port,
    input  logic     [PORTS-1:0][15:0] lane_cam_local_port,
    output logic     [PORTS-1:0]       cam_lane_hit,
    output gy_sess_t [PORTS-1:0]       cam_lane_session
);

  localparam int unsigned IndexW = $clog2(SESSIONS);

  if (SESSIONS < 2 || SESSIONS > (1 << GY_SESS_W) || (SESSIONS & (SESSIONS - 1)) != 0)
  begin : g_bad_size
    $fatal(1, "gy_rxcam: SESSIONS %0d must be a power of two up to %0d", SESSIONS, 1 << GY_SESS_W);
  end

  typedef struct packed {
    gy_port_t    port;
    logic [31:0] remote_ip;
    logic [31:0] local_ip;
    logic [15:0] remote_port;
    logic [15:0] local_port;
  } tuple_t;

  // ---- Entries -----------------------------------------------------------------
  // Every entry is compared in every cycle, so the entries are flops. They are
  // packed to keep synthesis from inferring a memory of them.

  logic   [SESSIONS-1:0] enable_q;
  tuple_t [SESSIONS-1:0] tuple_q;
  logic                  write;
  logic   [  IndexW-1:0] write_index;
  tuple_t                write_tuple;

  // Writes to a session beyond the build are ignored
  if (SESSIONS < (1 << GY_SESS_W)) begin : g_partial
    assign write = csr_rxparse_cam_wr.valid
                && (csr_rxparse_cam_wr.session[GY_SESS_W-1:IndexW] == '0);
  end else begin : g_full
    assign write = csr_rxparse_cam_wr.valid;
  end

  assign write_index             = csr_rxparse_cam_wr.session[IndexW-1:0];

  assign write_tuple.port        = csr_rxparse_cam_wr.port;
  assign write_tuple.remote_ip   = csr_rxparse_cam_wr.remote_ip;
  assign write_tuple.local_ip    = csr_rxparse_cam_wr.local_ip;
  assign write_tuple.remote_port = csr_rxparse_cam_wr.remote_port;
  assign write_tuple.local_port  = csr_rxparse_cam_wr.local_port;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[s] <= 1'b0;
      end else if (write && write_index == IndexW'(s)) begin
        enable_q[s] <= csr_rxparse_cam_wr.enable;
      end
    end

    always_ff @(posedge clk) begin
      if (write && write_index == IndexW'(s)) begin
        tuple_q[s] <= write_tuple;
      end
    end
  end

  // ---- Priority encoder ------------------------------------------------------------
  // Entries are meant to be unique. Should two match, the lower session wins.

  function automatic logic [IndexW:0] lowest_match(input logic [SESSIONS-1:0] match);
    logic        [SESSIONS-1:0]             level_valid;
    logic        [SESSIONS-1:0][IndexW-1:0] level_index;
    int unsigned                            width;
    level_valid = match;
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      level_index[s] = IndexW'(s);
    end
    width = SESSIONS;
    for (int unsigned level = 0; level < IndexW; level++) begin
      width = width >> 1;
      for (int unsigned s = 0; s < SESSIONS / 2; s++) begin
        if (s < width) begin
          level_index[s] = level_valid[2*s] ? level_index[2*s] : level_index[2*s+1];
          level_valid[s] = level_valid[2*s] || level_valid[2*s+1];
        end
      end
    end
    return {level_valid[0], level_index[0]};
  endfunction

  // ---- Search ports -----------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_search
    tuple_t                key;
    logic   [SESSIONS-1:0] match;
    logic   [SESSIONS-1:0] match_q;
    logic   [    IndexW:0] lowest;

    assign key.port        = gy_port_t'(p);
    assign key.remote_ip   = lane_cam_remote_ip[p];
    assign key.local_ip    = lane_cam_local_ip[p];
    assign key.remote_port = lane_cam_remote_port[p];
    assign key.local_port  = lane_cam_local_port[p];

    for (genvar s = 0; s < SESSIONS; s++) begin : g_compare
      assign match[s] = enable_q[s] && (tuple_q[s] == key);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        match_q <= '0;
      end else if (lane_cam_search[p]) begin
        match_q <= match;
      end
    end

    assign lowest              = lowest_match(match_q);
    assign cam_lane_hit[p]     = lowest[IndexW];
    assign cam_lane_session[p] = gy_sess_t'(lowest[IndexW-1:0]);
  end

endmodule
