// =============================================================================
// gy_txsched_report.sv : Order start and status reports of all ports
// =============================================================================

module gy_txsched_report
  import gy_pkg::*;
#(
    parameter int unsigned PORTS = GY_LARGE_PORTS
) (
    input logic clk,
    input logic rst_n,

    // ---- Start character of a granted order -------------------------------------
    input logic     [PORTS-1:0] arm_report_start,
    input gy_sess_t [PORTS-1:0] arm_report_session,
    input logic     [PORTS-1:0] arm_report_vlan,
    input logic     [PORTS-1:0] mac_time_tx_lane4,
    input gy_ts_t   [PORTS-1:0] time_txsched_tx_ts,

    // ---- Order decisions ----------------------------------------------------------
    input gy_tx_commit_t [PORTS-1:0] txspec_commit,

    // ---- Order-request port -------------------------------------------------------
    output logic           ord_start_valid,
    output gy_ord_start_t  ord_start,
    output logic           ord_status_valid,
    output gy_ord_status_t ord_status
);

  // ---- Fresh events, one cycle after the start or the decision -------------------

  logic           [PORTS-1:0] start_hit_q;
  gy_sess_t       [PORTS-1:0] start_session_q;
  logic           [PORTS-1:0] start_lane4_q;
  logic           [PORTS-1:0] start_vlan_q;
  logic           [PORTS-1:0] status_hit_q;
  gy_ord_status_t [PORTS-1:0] status_fresh_q;
  logic           [PORTS-1:0] order_decided;

  for (genvar p = 0; p < PORTS; p++) begin : g_fresh
    assign order_decided[p] = txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_ORDER);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_hit_q[p]  <= 1'b0;
        status_hit_q[p] <= 1'b0;
      end else begin
        start_hit_q[p]  <= arm_report_start[p];
        status_hit_q[p] <= order_decided[p];
      end
    end

    always_ff @(posedge clk) begin
      if (arm_report_start[p]) begin
        start_session_q[p] <= arm_report_session[p];
        start_lane4_q[p]   <= mac_time_tx_lane4[p];
        start_vlan_q[p]    <= arm_report_vlan[p];
      end
      if (order_decided[p]) begin
        status_fresh_q[p].session <= txspec_commit[p].session;
        status_fresh_q[p].status  <= txspec_commit[p].status;
        status_fresh_q[p].clid    <= txspec_commit[p].clid;
        status_fresh_q[p].vseq    <= txspec_commit[p].vseq;
        status_fresh_q[p].ts      <= txspec_commit[p].ts;
      end
    end
  end : g_fresh

  gy_ord_start_t [PORTS-1:0] start_fresh;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      start_fresh[p].session = start_session_q[p];
      start_fresh[p].port    = gy_port_t'(p);
      start_fresh[p].lane4   = start_lane4_q[p];
      start_fresh[p].vlan    = start_vlan_q[p];
      start_fresh[p].ts      = time_txsched_tx_ts[p];
    end
  end

  // ---- Merge --------------------------------------------------------------------
  // An event that loses the output waits in its own port's register and goes
  // ahead of every fresh event in the next cycle, so an older report is never
  // passed. Held events leave in port order. A port decides or starts at most
  // once in eight cycles, so its register is always free again in time.

  logic           [PORTS-1:0] start_wait_q;
  gy_ord_start_t  [PORTS-1:0] start_wait_data_q;
  logic           [PORTS-1:0] status_wait_q;
  gy_ord_status_t [PORTS-1:0] status_wait_data_q;

  logic           [PORTS-1:0] start_pending;
  gy_ord_start_t  [PORTS-1:0] start_pending_data;
  logic           [PORTS-1:0] start_send;
  logic           [PORTS-1:0] status_pending;
  gy_ord_status_t [PORTS-1:0] status_pending_data;
  logic           [PORTS-1:0] status_send;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      start_pending[p]       = start_wait_q[p] || start_hit_q[p];
      start_pending_data[p]  = start_wait_q[p] ? start_wait_data_q[p] : start_fresh[p];
      status_pending[p]      = status_wait_q[p] || status_hit_q[p];
      status_pending_data[p] = status_wait_q[p] ? status_wait_data_q[p] : status_fresh_q[p];
    end
  end

  // Select the lowest waiting port, otherwise the lowest fresh one
  function automatic logic [PORTS-1:0] pick(input logic [PORTS-1:0] waiting,
                                            input logic [PORTS-1:0] pending);
    logic [PORTS-1:0] result;
    logic [PORTS-1:0] from;
    result = '0;
    from   = (waiting != '0) ? waiting : pending;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (from[p]) begin
        result    = '0;
        result[p] = 1'b1;
      end
    end
    return result;
  endfunction

  assign start_send  = pick(start_wait_q, start_pending);
  assign status_send = pick(status_wait_q, status_pending);

  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_wait_q[p]  <= 1'b0;
        status_wait_q[p] <= 1'b0;
      end else begin
        start_wait_q[p]  <= start_pending[p] && !start_send[p];
        status_wait_q[p] <= status_pending[p] && !status_send[p];
      end
    end

    always_ff @(posedge clk) begin
      if (start_pending[p] && !start_send[p]) begin
        start_wait_data_q[p] <= start_pending_data[p];
      end
      if (status_pending[p] && !status_send[p]) begin
        status_wait_data_q[p] <= status_pending_data[p];
      end
    end
  end : g_wait

  always_comb begin
    ord_start_valid  = 1'b0;
    ord_start        = '0;
    ord_status_valid = 1'b0;
    ord_status       = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (start_send[p]) begin
        ord_start_valid = 1'b1;
        ord_start       = start_pending_data[p];
      end
      if (status_send[p]) begin
        ord_status_valid = 1'b1;
        ord_status       = status_pending_data[p];
      end
    end
  end

endmodule
