// =============================================================================
// gy_tcprx_chk.sv : Bound assertions for gy_tcprx
// =============================================================================

module gy_tcprx_chk
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = GY_MAX_PORTS,
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS
) (
    input logic                          clk,
    input logic                          rst_n,
    input gy_rxp_beat_t   [   PORTS-1:0] rxparse_tcprx_beat,
    input gy_rx_hdr_t     [   PORTS-1:0] rxparse_tcprx_hdr,
    input gy_rx_verdict_t [   PORTS-1:0] rxparse_verdict,
    input gy_sess_hot_t   [SESSIONS-1:0] session_hot,
    input logic                          session_tcprx_reset_valid,
    input gy_sess_t                      session_tcprx_reset_session,
    input gy_acc_beat_t   [   PORTS-1:0] tcprx_frame_beat,
    input logic                          tcprx_frame_clear_valid,
    input gy_sess_t                      tcprx_frame_clear_session,
    input gy_rx_seg_t     [   PORTS-1:0] tcprx_session_seg,
    input gy_sess_t       [   PORTS-1:0] txspec_tcprx_rcv_session,
    input gy_rcv_rsp_t    [   PORTS-1:0] tcprx_txspec_rcv,
    input logic           [SESSIONS-1:0] tcprx_txsched_ack_req,
    input gy_tx_commit_t  [   PORTS-1:0] txspec_commit,
    input logic                          time_us_tick,
    input gy_cnt_evt_t    [   PORTS-1:0] tcprx_csr_cnt,
    input logic                          tcprx_init_done,
    // internal
    input gy_trx_evt_t    [   PORTS-1:0] evt,
    input logic           [   PORTS-1:0] seg_open,
    input gy_sess_t       [   PORTS-1:0] seg_session,
    input gy_seq_t        [SESSIONS-1:0] rcv_nxt_q
);

  // Inputs kept for the uniform port list are not all used
  logic unused_chk;
  assign unused_chk = ^{session_hot, session_tcprx_reset_valid, session_tcprx_reset_session,
                        tcprx_frame_clear_session, txspec_tcprx_rcv_session, tcprx_txspec_rcv,
                        txspec_commit, time_us_tick, tcprx_csr_cnt, tcprx_init_done,
                        rcv_nxt_q};

  function automatic logic contiguous(input logic [7:0] lanes);
    logic [7:0] low;
    low = lanes & (~lanes + 8'd1);
    return ((lanes + low) & lanes) == 8'd0;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    // ---- Accepted beats ------------------------------------------------------

    logic in_seg_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_seg_q <= 1'b0;
      end else if (tcprx_frame_beat[p].valid) begin
        in_seg_q <= !tcprx_frame_beat[p].last;
      end
    end

    a_beat_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
    tcprx_frame_beat[p].valid |-> ((tcprx_frame_beat[p].keep != '0) || tcprx_frame_beat[p].last)
                                  && contiguous(
        tcprx_frame_beat[p].keep
    ));

    // Only a segment that has delivered bytes is closed by an empty beat
    a_empty_not_first :
    assert property (@(posedge clk) disable iff (!rst_n)
    (tcprx_frame_beat[p].valid && (tcprx_frame_beat[p].keep == '0))
      |-> !tcprx_frame_beat[p].first);

    a_beat_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcprx_frame_beat[p].valid |-> (tcprx_frame_beat[p].first == !in_seg_q));

    a_beat_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && !tcprx_frame_beat[p].first
       && (tcprx_frame_beat[p].keep != '0)) |-> tcprx_frame_beat[p].keep[0]);

    a_beat_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && !tcprx_frame_beat[p].last)
        |-> tcprx_frame_beat[p].keep[7]);

    a_beat_session :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcprx_frame_beat[p].valid && in_seg_q)
        |-> (tcprx_frame_beat[p].session == $past(
        tcprx_frame_beat[p].session
    )));

    // ---- Header and verdict --------------------------------------------------

    // The verdict of a frame arrives before the header of the next one
    a_hdr_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
      rxparse_tcprx_hdr[p].valid |-> !seg_open[p]);

    a_verdict_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rxparse_verdict[p].valid && seg_open[p])
        |-> (rxparse_verdict[p].hit && (rxparse_verdict[p].session == seg_session[p])));

    a_payload_after_hdr :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rxparse_tcprx_beat[p].valid && rxparse_tcprx_beat[p].pay_first)
        |-> !rxparse_tcprx_hdr[p].valid);

    // RCV.NXT is read at the header without forwarding, so no commit of the
    // same session may land in that cycle and no other port may hold it open
    for (genvar q = 0; q < PORTS; q++) begin : g_other
      a_no_forward :
      assert property (@(posedge clk) disable iff (!rst_n)
        (rxparse_tcprx_hdr[p].valid && rxparse_tcprx_hdr[p].hit)
          |-> !(evt[q].valid && evt[q].advance
                && (evt[q].session == rxparse_tcprx_hdr[p].session)));

      if (q != p) begin : g_cross
        a_one_port :
        assert property (@(posedge clk) disable iff (!rst_n)
          (rxparse_tcprx_hdr[p].valid && rxparse_tcprx_hdr[p].hit)
            |-> !(seg_open[q] && (seg_session[q] == rxparse_tcprx_hdr[p].session)));
      end
    end

    // ---- Outputs after the verdict -------------------------------------------

    a_seg_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) tcprx_session_seg[p].valid |-> $past(
        rxparse_verdict[p].valid && rxparse_verdict[p].good
    ));

    a_seg_acc_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcprx_session_seg[p].valid |-> (tcprx_session_seg[p].acc_len <= tcprx_session_seg[p].pay_len));

    a_evt_at_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
      evt[p].valid |-> (rxparse_verdict[p].valid && rxparse_verdict[p].good));
  end

  // ---- Deframer clear and ACK requests ---------------------------------------

  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tcprx_txsched_ack_req));

  a_clear_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tcprx_frame_clear_valid));

endmodule

`ifndef SYNTHESIS
bind gy_tcprx gy_tcprx_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_tcprx_chk (.*);
`endif
