// =============================================================================
// gy_ordtab_chk.sv : bound assertions for gy_ordtab
// =============================================================================

module gy_ordtab_chk
  import gy_pkg::*;
  import gy_ordtab_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS     = GY_LARGE_ORDERS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned SET_W      = $clog2(ORDERS / OT_WAYS),
    localparam int unsigned BANKS      = PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic ord_arm_valid,
    input logic ord_arm_ready,
    input gy_arm_t ord_arm,
    input logic [OT_WAYS-1:0] arm_key_re,
    input logic [OT_WAYS-1:0][SET_W-1:0] arm_new_raddr,
    input logic [OT_WAYS-1:0][SET_W-1:0] arm_orig_raddr,
    input gy_ot_arm_req_t txsched_ordtab_arm_req,
    input gy_ot_arm_rsp_t ordtab_txsched_arm_rsp,
    input logic txsched_ordtab_arm_take,
    input gy_tx_commit_t [PORTS-1:0] txspec_commit,
    input logic [PORTS-1:0] frame_ordtab_rec_valid,
    input gy_vrec_t [PORTS-1:0] frame_ordtab_rec,
    input logic [PORTS-1:0] ordtab_frame_rec_ready,
    input gy_ot_sweep_t session_ordtab_sweep,
    input logic ordtab_session_sweep_done_valid,
    input gy_sess_t ordtab_session_sweep_done_session,
    input logic [BANKS-1:0] ord_evt_valid,
    input gy_ord_evt_t [BANKS-1:0] ord_evt,
    input logic ordtab_init_done,
    input logic [SESSIONS-1:0] res_valid,
    input logic [OT_CB_PTR_W:0] cb_count,
    input logic [1:0] cb_push_count,
    input logic [BANKS-1:0][OT_WAYS-1:0] pipe_hit_ways,
    input logic [BANKS-1:0] pipe_hit_check,
    input logic [BANKS-1:0][OT_RETIRE_PTR_W:0] retire_count,
    input logic [BANKS-1:0][PORTS-1:0] bank_rec_valid,
    input gy_vrec_t [BANKS-1:0][PORTS-1:0] bank_rec,
    input logic [BANKS-1:0][PORTS-1:0] bank_rec_ready,
    input logic [BANKS-1:0][PORTS-1:0][OT_DISP_PTR_W:0] disp_count
);

  gy_ot_arm_req_t                arm_q;
  logic           [SESSIONS-1:0] sweep_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= '0;
    end else begin
      arm_q <= txsched_ordtab_arm_req;
    end
  end

  // ---- Start-up --------------------------------------------------------------
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ordtab_init_done |=> ordtab_init_done);

  a_no_arm_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    txsched_ordtab_arm_req.valid |-> ordtab_init_done);

  a_no_record_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ordtab_init_done |-> (ordtab_frame_rec_ready == '0));

  // ---- Arm lookup --------------------------------------------------------------
  a_rsp_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ordtab_txsched_arm_rsp.valid == arm_q.valid);

  a_take_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    txsched_ordtab_arm_take |->
      (ordtab_txsched_arm_rsp.valid && (ordtab_txsched_arm_rsp.cause == GY_REFUSE_NONE)));

  // The order before may decide in the cycle of the take, which frees its
  // reservation at the end of that cycle
  logic take_session_done;

  always_comb begin
    take_session_done = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_ORDER)
          && (txspec_commit[p].session == arm_q.session)) begin
        take_session_done = 1'b1;
      end
    end
  end

  a_one_undecided :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txsched_ordtab_arm_take && (arm_q.kind != GY_OKIND_CANCEL)) |->
      (!res_valid[arm_q.session[SESS_IDX_W-1:0]] || take_session_done));

  // The key reads of cycle 1 were addressed from the arm port in cycle 0
  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way
    a_early_address :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_ordtab_arm_req.valid |->
        (arm_key_re[w]
         && (arm_new_raddr[w] == SET_W'(ot_hash(
        txsched_ordtab_arm_req.clid, SET_W
    ))) && (arm_orig_raddr[w] == SET_W'(ot_hash(
        txsched_ordtab_arm_req.orig_clid, SET_W
    )))));
  end : g_way

  a_cause_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ordtab_txsched_arm_rsp.valid |->
      ((ordtab_txsched_arm_rsp.cause == GY_REFUSE_NONE)
       || (ordtab_txsched_arm_rsp.cause == GY_REFUSE_DUP_ID)
       || (ordtab_txsched_arm_rsp.cause == GY_REFUSE_UNKNOWN_ORIG)
       || (ordtab_txsched_arm_rsp.cause == GY_REFUSE_SET_FULL)));

  // ---- Queues --------------------------------------------------------------------
  a_commit_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(cb_count) + 32'(cb_push_count)) <= OT_CB_DEPTH);

  // ---- Banks -----------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // Each bank adds at most three retires after either queue shows one
    a_retire_room :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(retire_count[b]) <= 6);

    // A client order ID is held by at most one way of its set
    a_unique_id :
    assert property (@(posedge clk) disable iff (!rst_n) pipe_hit_check[b] |-> $onehot0(
        pipe_hit_ways[b]
    ));

    a_one_record :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rec_ready[b]));

    for (genvar p = 0; p < PORTS; p++) begin : g_port
      a_rec_in_bank :
      assert property (@(posedge clk) disable iff (!rst_n) bank_rec_valid[b][p] |-> (ot_bank(
          ot_hash(bank_rec[b][p].clid, SET_W), BANKS
      ) == b));

      a_bank_ready_with_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_rec_ready[b][p] |-> bank_rec_valid[b][p]);

      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(disp_count[b][p]) <= OT_DISP_DEPTH);
    end : g_port
  end : g_bank

  // ---- Records -----------------------------------------------------------------------
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_rec_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (frame_ordtab_rec_valid[p] && !ordtab_frame_rec_ready[p]) |=>
        (frame_ordtab_rec_valid[p] && $stable(
        frame_ordtab_rec[p]
    )));

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      ordtab_frame_rec_ready[p] |-> frame_ordtab_rec_valid[p]);

    a_rec_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_ordtab_rec_valid[p] |->
        ((frame_ordtab_rec[p].kind == GY_VREC_ACK) || (frame_ordtab_rec[p].kind == GY_VREC_FILL)
         || (frame_ordtab_rec[p].kind == GY_VREC_REJECT)
         || (frame_ordtab_rec[p].kind == GY_VREC_CANCEL_ACK)));
  end : g_port

  // ---- Sweeps ------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_open_q <= '0;
    end else begin
      if (ordtab_session_sweep_done_valid) begin
        sweep_open_q[ordtab_session_sweep_done_session[SESS_IDX_W-1:0]] <= 1'b0;
      end
      if (session_ordtab_sweep.valid) begin
        sweep_open_q[session_ordtab_sweep.session[SESS_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  a_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    ordtab_session_sweep_done_valid |->
      sweep_open_q[ordtab_session_sweep_done_session[SESS_IDX_W-1:0]]);

  localparam int unsigned Sets = ORDERS / OT_WAYS;

  logic unused_chk;
  assign unused_chk = ^{ord_arm_valid, ord_arm_ready, ord_arm, txspec_commit, ord_evt_valid, ord_evt, session_ordtab_sweep.vseq, arm_q,
                        ordtab_session_sweep_done_session, 32'(Sets)};

endmodule

`ifndef SYNTHESIS
bind gy_ordtab gy_ordtab_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS),
    .ORDERS  (ORDERS)
) u_ordtab_chk (.*);
`endif
