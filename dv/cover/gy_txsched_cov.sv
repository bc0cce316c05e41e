// =============================================================================
// gy_txsched_cov.sv : cover points of gy_txsched
// =============================================================================

module gy_txsched_cov
  import gy_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ord_refuse_valid,
    input gy_refuse_t     ord_refuse,
    input logic           ord_status_valid,
    input gy_ord_status_t ord_status
);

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

endmodule

bind gy_txsched gy_txsched_cov u_txsched_cov (.*);
