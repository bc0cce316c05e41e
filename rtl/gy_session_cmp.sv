// =============================================================================
// gy_session_cmp.sv : Session stage 2 sequence compares
// =============================================================================

module gy_session_cmp
  import gy_pkg::*;
  import gy_session_pkg::*;
(
    input  gy_ss_ev_t  ev_s2,
    input  gy_ss_ctl_t ctl_own_s2,
    input  gy_ss_ctl_t ctl_fwd_s2,
    input  logic       adj_s2,
    input  gy_ss_us_t  now_us,
    output gy_ss_cmp_t cmp_s2
);

  // The subtractors run on the stored and on the forwarded context in
  // parallel, so that the forward select follows the carry chains instead of
  // driving them.

  gy_rx_seg_t seg;
  gy_ss_txc_t txc;
  gy_ss_frc_t frc;

  assign seg = ev_s2.seg;
  assign txc = ev_s2.txc;
  assign frc = ev_s2.frc;

  function automatic gy_ss_cmp_t compare(input gy_ss_ctl_t ctl);
    gy_ss_cmp_t result;
    gy_seq_t    nxt_ack_diff;
    gy_seq_t    recover_diff;
    gy_seq_t    timed_diff;
    gy_seq_t    wl1_diff;
    gy_seq_t    wl2_diff;
    gy_seq_t    commit_diff;

    result.ack_una_diff = seg.ack_num - ctl.hot.una;
    nxt_ack_diff = ctl.hot.nxt - seg.ack_num;
    recover_diff = seg.ack_num - ctl.cold.recover;
    timed_diff = seg.ack_num - ctl.cold.rtt_seq;
    wl1_diff = seg.seq - ctl.cold.wl1;
    wl2_diff = seg.ack_num - ctl.cold.wl2;
    commit_diff = txc.end_seq - ctl.hot.nxt;

    result.ack_eq_una = (seg.ack_num == ctl.hot.una);
    result.ack_eq_nxt = (seg.ack_num == ctl.hot.nxt);
    result.ack_new          = !result.ack_eq_una && !result.ack_una_diff[GY_SEQ_W-1]
                           && !nxt_ack_diff[GY_SEQ_W-1];
    result.ack_ok = result.ack_new || result.ack_eq_una;
    result.ack_past_recover = !recover_diff[GY_SEQ_W-1];
    result.ack_past_timed = !timed_diff[GY_SEQ_W-1];
    result.window_fresh     = ((wl1_diff != '0) && !wl1_diff[GY_SEQ_W-1])
                           || ((wl1_diff == '0) && !wl2_diff[GY_SEQ_W-1]);
    result.commit_adv = (commit_diff != '0) && !commit_diff[GY_SEQ_W-1];
    result.outstanding = (ctl.hot.una != ctl.hot.nxt);

    // Sequence of a FIN sent, one below SND.NXT
    result.ack_at_fin = (nxt_ack_diff == GY_SEQ_W'(1));
    result.commit_at_fin = (commit_diff == '1);
    result.fin_alone = ((ctl.hot.una + GY_SEQ_W'(1)) == ctl.hot.nxt);
    result.rtt_value = now_us - ctl.cold.rtt_start;
    result.in_vseq_sum = ctl.hot.in_vseq + GY_VSEQ_W'(frc.seq_count);
    result.out_vseq_inc = ctl.hot.out_vseq + 1'b1;
    return result;
  endfunction

  assign cmp_s2 = adj_s2 ? compare(ctl_fwd_s2) : compare(ctl_own_s2);

  logic unused_fields;

  assign unused_fields = ^{ev_s2, seg, txc, frc, ctl_own_s2, ctl_fwd_s2};

endmodule
