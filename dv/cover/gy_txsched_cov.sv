// =============================================================================
// gy_txsched_cov.sv : cover points of gy_txsched
// =============================================================================

module gy_txsched_cov
  import gy_pkg::*;
#(
    parameter int unsigned PORTS    = 1,
    parameter int unsigned SESSIONS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ord_refuse_valid,
    input gy_refuse_t                    ord_refuse,
    input logic                          ord_status_valid,
    input gy_ord_status_t                ord_status,
    input logic         [  SESSIONS-1:0] tcprx_txsched_ack_req,
    input logic         [     PORTS-1:0] txsched_txspec_go_valid,
    input gy_go_t       [     PORTS-1:0] txsched_txspec_go,
    input gy_tx_commit_t [    PORTS-1:0] txspec_commit
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  // ---- Refusal causes --------------------------------------------------------

  logic [15:0] cause_seen;

  always_comb begin
    cause_seen = '0;
    cause_seen[ord_refuse.cause] = ord_refuse_valid;
  end

  c_refuse_session :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_SESSION]);

  c_refuse_template :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_TEMPLATE]);

  c_refuse_port_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_PORT_BUSY]);

  c_refuse_undecided :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_UNDECIDED]);

  c_refuse_send_limit :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_SEND_LIMIT]);

  c_refuse_throttle :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_THROTTLE]);

  c_refuse_dup_id :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_DUP_ID]);

  c_refuse_unknown_orig :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_UNKNOWN_ORIG]);

  c_refuse_set_full :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GY_REFUSE_SET_FULL]);

  // ---- Order outcomes --------------------------------------------------------

  logic [7:0] status_seen;

  always_comb begin
    status_seen = '0;
    status_seen[ord_status.status] = ord_status_valid;
  end

  c_status_sent :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_SENT]);

  c_abort_strategy :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_ABORT_STRATEGY]);

  c_abort_late :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_ABORT_LATE]);

  c_abort_go :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_ABORT_GO]);

  c_abort_send_limit :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_ABORT_SEND_LIMIT]);

  c_abort_session :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[GY_OSTAT_ABORT_SESSION]);

  // ---- Abort in the last allowed cycle with an ACK queued --------------------
  // gy_txspec decides an order in the cycle in which a go forwarded from the
  // last allowed cycle arrives, and broadcasts the outcome one cycle later.

  logic     [PORTS-1:0] abort_in_q;
  gy_sess_t [PORTS-1:0] abort_session_q;
  logic     [PORTS-1:0] abort_ack_q;
  logic     [PORTS-1:0] abort_last_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        abort_in_q[p] <= txsched_txspec_go_valid[p] && txsched_txspec_go[p].abort;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      abort_session_q[p] <= txsched_txspec_go[p].session;
      abort_ack_q[p]     <= tcprx_txsched_ack_req[SessW'(txsched_txspec_go[p].session)];
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      abort_last_ack[p] = abort_in_q[p] && abort_ack_q[p] && txspec_commit[p].valid
                        && (txspec_commit[p].kind == GY_TXK_ORDER) && !txspec_commit[p].commit
                        && (txspec_commit[p].status == GY_OSTAT_ABORT_STRATEGY)
                        && (txspec_commit[p].session == abort_session_q[p]);
    end
  end

  c_abort_last_cycle_ack_queued :
  cover property (@(posedge clk) disable iff (!rst_n) |abort_last_ack);

endmodule

bind gy_txsched gy_txsched_cov #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_txsched_cov (
    .*
);
