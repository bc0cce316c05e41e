// =============================================================================
// gy_txsched_report_chk.sv : Bound assertions for gy_txsched_report
// =============================================================================

module gy_txsched_report_chk
  import gy_pkg::*;
#(
    parameter int unsigned PORTS = GY_LARGE_PORTS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic           [PORTS-1:0] arm_report_start,
    input gy_sess_t       [PORTS-1:0] arm_report_session,
    input logic           [PORTS-1:0] arm_report_vlan,
    input logic           [PORTS-1:0] mac_time_tx_lane4,
    input gy_ts_t         [PORTS-1:0] time_txsched_tx_ts,
    input gy_tx_commit_t  [PORTS-1:0] txspec_commit,
    input logic                       ord_start_valid,
    input gy_ord_start_t              ord_start,
    input logic                       ord_status_valid,
    input gy_ord_status_t             ord_status
);

  // ---- Expected reports ------------------------------------------------------------
  // Every start and every decision of a port is due in the cycle after it and
  // may slip by one cycle, no more. A due report that has not left waits in
  // the port's own expected slot.

  logic           [PORTS-1:0] start_due_q;
  gy_sess_t       [PORTS-1:0] start_session_q;
  logic           [PORTS-1:0] start_lane4_q;
  logic           [PORTS-1:0] start_vlan_q;
  logic           [PORTS-1:0] start_late_q;
  gy_ord_start_t  [PORTS-1:0] start_late_data_q;

  logic           [PORTS-1:0] status_due_q;
  gy_ord_status_t [PORTS-1:0] status_due_data_q;
  logic           [PORTS-1:0] status_late_q;
  gy_ord_status_t [PORTS-1:0] status_late_data_q;

  gy_ord_start_t  [PORTS-1:0] start_due_data;
  logic           [PORTS-1:0] start_match;
  logic           [PORTS-1:0] status_match;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      start_due_data[p].session = start_session_q[p];
      start_due_data[p].port = gy_port_t'(p);
      start_due_data[p].lane4 = start_lane4_q[p];
      start_due_data[p].vlan = start_vlan_q[p];
      start_due_data[p].ts = time_txsched_tx_ts[p];

      start_match[p] = ord_start_valid
                     && ((start_late_q[p] && (ord_start == start_late_data_q[p]))
                         || (!start_late_q[p] && start_due_q[p]
                             && (ord_start == start_due_data[p])));
      status_match[p] = ord_status_valid
                      && ((status_late_q[p] && (ord_status == status_late_data_q[p]))
                          || (!status_late_q[p] && status_due_q[p]
                              && (ord_status == status_due_data_q[p])));
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_due_q[p]   <= 1'b0;
        start_late_q[p]  <= 1'b0;
        status_due_q[p]  <= 1'b0;
        status_late_q[p] <= 1'b0;
      end else begin
        start_due_q[p]   <= arm_report_start[p];
        status_due_q[p]  <= txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_ORDER);
        start_late_q[p]  <= start_due_q[p] && (start_late_q[p] || !start_match[p]);
        status_late_q[p] <= status_due_q[p] && (status_late_q[p] || !status_match[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (arm_report_start[p]) begin
        start_session_q[p] <= arm_report_session[p];
        start_lane4_q[p]   <= mac_time_tx_lane4[p];
        start_vlan_q[p]    <= arm_report_vlan[p];
      end
      if (start_due_q[p]) begin
        start_late_data_q[p] <= start_due_data[p];
      end
      if (txspec_commit[p].valid) begin
        status_due_data_q[p].session <= txspec_commit[p].session;
        status_due_data_q[p].status  <= txspec_commit[p].status;
        status_due_data_q[p].clid    <= txspec_commit[p].clid;
        status_due_data_q[p].vseq    <= txspec_commit[p].vseq;
        status_due_data_q[p].ts      <= txspec_commit[p].ts;
      end
      if (status_due_q[p]) begin
        status_late_data_q[p] <= status_due_data_q[p];
      end
    end

    // A slipped report leaves in the next cycle
    a_start_slip_one :
    assert property (@(posedge clk) disable iff (!rst_n) start_late_q[p] |-> start_match[p]);

    a_status_slip_one :
    assert property (@(posedge clk) disable iff (!rst_n) status_late_q[p] |-> status_match[p]);

    // A port never has a slipped report and a new one due together
    a_start_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) !(start_late_q[p] && start_due_q[p]));

    a_status_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) !(status_late_q[p] && status_due_q[p]));
  end : g_port

  // ---- Exactly once ------------------------------------------------------------------
  // A report matches exactly one expected event. One with no match is
  // spurious or a repeat, and a missed one trips the slip check above.

  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) ord_start_valid |-> $onehot(start_match));

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) ord_status_valid |-> $onehot(status_match));

  // Port 0 goes first when nothing has slipped
  a_start_port0_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (start_due_q[0] && !(|start_late_q)) |-> start_match[0]);

  a_status_port0_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (status_due_q[0] && !(|status_late_q)) |-> status_match[0]);

endmodule

`ifndef SYNTHESIS
bind gy_txsched_report gy_txsched_report_chk #(.PORTS(PORTS)) u_txsched_report_chk (.*);
`endif
