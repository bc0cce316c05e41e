// =============================================================================
// gy_txsched_chk.sv : Bound assertions for gy_txsched
// =============================================================================

module gy_txsched_chk
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          top_ready,
    input logic                          ord_arm_valid,
    input logic                          ord_arm_ready,
    input gy_arm_t                       ord_arm,
    input logic                          ord_late_valid,
    input gy_late_t                      ord_late,
    input logic                          ord_go_valid,
    input gy_go_t                        ord_go,
    input logic                          ord_refuse_valid,
    input gy_refuse_t                    ord_refuse,
    input logic                          ord_start_valid,
    input gy_ord_start_t                 ord_start,
    input logic                          ord_status_valid,
    input gy_ord_status_t                ord_status,
    input gy_sess_hot_t   [SESSIONS-1:0] session_hot,
    input logic           [SESSIONS-1:0] session_txsched_req_valid,
    input gy_txk_e        [SESSIONS-1:0] session_txsched_req_kind,
    input logic           [SESSIONS-1:0] tcprx_txsched_ack_req,
    input gy_rtx_stage_t  [   PORTS-1:0] rtx_txsched_stage,
    input logic           [   PORTS-1:0] txsched_rtx_grant,
    input logic           [   PORTS-1:0] txsched_rtx_discard,
    input logic           [   PORTS-1:0] csr_txsched_host_req,
    input logic           [   PORTS-1:0] txsched_csr_host_grant,
    input gy_tx_grant_t   [   PORTS-1:0] txsched_txspec_grant,
    input logic           [   PORTS-1:0] txspec_txsched_ready,
    input logic           [   PORTS-1:0] txsched_txspec_late_valid,
    input logic           [   PORTS-1:0] txsched_txspec_go_valid,
    input gy_ot_arm_req_t                txsched_ordtab_arm_req,
    input gy_ot_arm_rsp_t                ordtab_txsched_arm_rsp,
    input logic                          txsched_ordtab_arm_take,
    input gy_tx_commit_t  [   PORTS-1:0] txspec_commit,
    input logic           [   PORTS-1:0] mac_time_tx_start,
    input logic           [   PORTS-1:0] mac_time_tx_lane4,
    // internal
    input logic           [SESSIONS-1:0] inflight_q,
    input logic           [   PORTS-1:0] arm_port_reserve,
    input gy_tx_grant_t   [   PORTS-1:0] arm_port_order,
    input logic           [   PORTS-1:0] port_arm_order_grant,
    input logic           [   PORTS-1:0] arm_throttle_restore,
    input logic                          arm_throttle_admit
);

  logic unused_chk;
  assign unused_chk = ^{ord_arm, ord_late_valid, ord_late, ord_go_valid, ord_go, ord_refuse,
                        ord_start, ord_status, session_hot, session_txsched_req_valid,
                        tcprx_txsched_ack_req, csr_txsched_host_req, ordtab_txsched_arm_rsp,
                        txsched_ordtab_arm_req.kind, txsched_ordtab_arm_req.session,
                        txsched_ordtab_arm_req.clid, txsched_ordtab_arm_req.orig_clid,
                        mac_time_tx_start, ord_start_valid, ord_status_valid};

  // ---- Order front end ---------------------------------------------------------

  logic arm_fire;

  assign arm_fire = ord_arm_valid && ord_arm_ready;

`ifndef FORMAL
  a_arm_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ord_arm_ready == top_ready);

  // Every accepted handshake ends in exactly one of take (cycle 2) or refusal (cycle 3)
  a_arm_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) arm_fire |-> ##3 (ord_refuse_valid != $past(
      txsched_ordtab_arm_take
  )));

  a_refuse_from_arm :
  assert property (@(posedge clk) disable iff (!rst_n) ord_refuse_valid |-> $past(arm_fire, 3));

  a_take_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) txsched_ordtab_arm_take |-> $past(
      txsched_ordtab_arm_req.valid
  ));

  a_request_from_arm :
  assert property (@(posedge clk) disable iff (!rst_n) txsched_ordtab_arm_req.valid |-> $past(
      arm_fire
  ));

  a_admit_is_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm_throttle_admit == txsched_ordtab_arm_take);
`endif

  // ---- Grants --------------------------------------------------------------------

  gy_sess_hot_t [SESSIONS-1:0] hot_prev_q;

  always_ff @(posedge clk) begin
    hot_prev_q <= session_hot;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_tx_grant_t grant;
    logic         unused_grant;
    gy_sess_hot_t rtx_hot;
    gy_seq_t      rtx_start;
    gy_seq_t      rtx_end;
    gy_seq_t      rtx_span;
    gy_seq_t      rtx_room;

    assign grant        = txsched_txspec_grant[p];
    assign unused_grant = ^{grant.tpl, grant.clid, grant.orig_clid, grant.tpl_written};

    // Offsets from SND.UNA of the cycle before the grant
    assign rtx_hot      = hot_prev_q[rtx_txsched_stage[p].session[SESS_IDX_W-1:0]];
    assign rtx_start    = rtx_txsched_stage[p].seq - rtx_hot.snd_una;
    assign rtx_end      = rtx_start + gy_seq_t'(rtx_txsched_stage[p].len);
    assign rtx_span     = rtx_hot.snd_nxt - rtx_hot.snd_una;
    assign rtx_room     = rtx_hot.send_limit - rtx_hot.snd_una;

    logic unused_rtx_hot;
    assign unused_rtx_hot = ^{rtx_hot.tcp_state, rtx_hot.ven_state, rtx_hot.port,
                              rtx_hot.arm_ok, rtx_hot.out_vseq, rtx_hot.in_vseq};

`ifndef FORMAL
    a_grant_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant.valid |-> (txspec_txsched_ready[p] && top_ready));

    a_grant_not_inflight :
    assert property (@(posedge clk) disable iff (!rst_n)
      (grant.valid && (grant.kind != GY_TXK_HOST))
        |-> !inflight_q[grant.session[SESS_IDX_W-1:0]]);

    a_grant_session_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      (grant.valid && (grant.kind != GY_TXK_HOST)) |-> (32'(grant.session) < SESSIONS));

    a_grant_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      (grant.valid && (grant.kind != GY_TXK_HOST))
        |-> (32'(session_hot[grant.session[SESS_IDX_W-1:0]].port) == p));

    // No lower class passes a reserved port
    a_reserve_blocks :
    assert property (@(posedge clk) disable iff (!rst_n)
      (grant.valid && (grant.kind != GY_TXK_ORDER)) |-> !arm_port_reserve[p]);

    a_order_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_arm_order_grant[p] == (grant.valid && (grant.kind == GY_TXK_ORDER)));

    a_order_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_arm_order_grant[p] |-> arm_port_order[p].valid);

    a_rtx_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_rtx_grant[p] == (grant.valid && (grant.kind == GY_TXK_RTX)));

    a_rtx_grant_staged :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_rtx_grant[p] |-> (rtx_txsched_stage[p].valid
                                && (rtx_txsched_stage[p].session == grant.session)));

    a_rtx_grant_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_rtx_grant[p] |-> ((rtx_start < rtx_span) && (rtx_end <= rtx_span)
                                && (rtx_end <= rtx_room)));

    a_rtx_discard_staged :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_rtx_discard[p] |-> (rtx_txsched_stage[p].valid && !txsched_rtx_grant[p]));

    a_host_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_csr_host_grant[p] == (grant.valid && (grant.kind == GY_TXK_HOST)));

    // Session messages carry only session-message kinds
    a_message_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      (grant.valid && (grant.kind != GY_TXK_ORDER) && (grant.kind != GY_TXK_RTX)
       && (grant.kind != GY_TXK_ACK) && (grant.kind != GY_TXK_HOST))
        |-> (session_txsched_req_valid[grant.session[SESS_IDX_W-1:0]]
             && (session_txsched_req_kind[grant.session[SESS_IDX_W-1:0]] == grant.kind)));

    a_restore_on_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
      arm_throttle_restore[p] |-> (txspec_commit[p].valid && !txspec_commit[p].commit
                                   && (txspec_commit[p].kind == GY_TXK_ORDER)));
`endif

    // ---- Arm wait ------------------------------------------------------------
    // An arm for the port is followed through cycles 1 and 2. Taken in cycle
    // 2, it waits from cycle 3 and must be granted in the first cycle in which
    // the assembler is ready, with its start character in the next cycle and
    // no later than cycle 40. The single-expression forms (f_ labels) are the
    // ones that the proof takes.
    localparam int unsigned ArmBound = 40;
    localparam int unsigned AgeW = 6;

    logic            arm_here;
    logic            arm_s1_q;
    logic            arm_s2_q;
    logic            wait_q;
    logic            granted_q;
    logic [AgeW-1:0] age_q;
    logic            order_grant;

    assign arm_here    = ord_arm_valid && ord_arm_ready
                      && (32'(session_hot[ord_arm.session[SESS_IDX_W-1:0]].port) == p);
    assign order_grant = grant.valid && (grant.kind == GY_TXK_ORDER);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arm_s1_q  <= 1'b0;
        arm_s2_q  <= 1'b0;
        wait_q    <= 1'b0;
        granted_q <= 1'b0;
        age_q     <= '0;
      end else begin
        arm_s1_q <= arm_here;
        arm_s2_q <= arm_s1_q;
        if (arm_s2_q && txsched_ordtab_arm_take) begin
          wait_q <= 1'b1;
          age_q  <= AgeW'(3);
        end else if (wait_q || granted_q) begin
          age_q <= (age_q == '1) ? age_q : age_q + 1'b1;
        end
        if (order_grant) begin
          wait_q    <= 1'b0;
          granted_q <= 1'b1;
        end else if (granted_q && mac_time_tx_start[p]) begin
          granted_q <= 1'b0;
        end
      end
    end

    // Granted in the first cycle from cycle 3 in which the port can start
    f_order_prompt :
    assert property (@(posedge clk)
      !rst_n || !(wait_q && txspec_txsched_ready[p] && top_ready) || order_grant);

    // Only the waiting order is granted, never before cycle 3
    f_order_from_wait :
    assert property (@(posedge clk) !rst_n || !order_grant || wait_q);

    // From the arm on, no frame of a lower class passes the reserved port
    f_order_reserved :
    assert property (@(posedge clk)
      !rst_n || !(grant.valid && (grant.kind != GY_TXK_ORDER))
      || !(wait_q || arm_here || arm_s1_q || arm_s2_q));

    // Start character in the cycle after the grant
    f_order_start :
    assert property (@(posedge clk) !rst_n || !granted_q || mac_time_tx_start[p]);

    // Start character by cycle 40
    f_order_bound :
    assert property (@(posedge clk)
      !rst_n || !((wait_q || granted_q) && (age_q >= AgeW'(ArmBound)))
      || (granted_q && mac_time_tx_start[p]));

`ifndef FORMAL
    a_order_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
      (wait_q && txspec_txsched_ready[p] && top_ready) |-> order_grant);

    // Both rules start from the registered grant. A form that delays the
    // combinational grant with |=> failed on port 1 in Verilator while the
    // start was in the cycle after the grant.
    a_order_start :
    assert property (@(posedge clk) disable iff (!rst_n) granted_q |-> mac_time_tx_start[p]);

    a_order_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((wait_q || granted_q) && (age_q >= AgeW'(ArmBound))) |-> (granted_q && mac_time_tx_start[p]));
`endif

    logic unused_arm;
    assign unused_arm = ^{mac_time_tx_lane4[p]};
  end : g_port

  // ---- Late fields and go ------------------------------------------------------------

`ifndef FORMAL
  a_late_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(txsched_txspec_late_valid));

  a_go_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(txsched_txspec_go_valid));
`endif

endmodule

`ifndef SYNTHESIS
bind gy_txsched gy_txsched_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_txsched_chk (.*);
`endif
