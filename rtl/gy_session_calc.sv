// =============================================================================
// gy_session_calc.sv : Session stages 3 to 6, RTT, Reno and limits
// =============================================================================

module gy_session_calc
  import gy_pkg::*;
  import gy_session_pkg::*;
(
    input gy_ss_ms_t now_ms,

    // ---- Stage 3: smoothed RTT ---------------------------------------------------
    input  gy_ss_ctl_t  ctl_s3,
    input  gy_ss_dec_t  dec_s3,
    input  gy_ss_srtt_t srtt_s3,
    output gy_ss_srtt_t srtt_next_s3,
    output gy_ss_calc_t calc_next_s3,

    // ---- Stage 4: congestion window and RTT variance -----------------------------
    input  gy_ss_ctl_t  ctl_s4,
    input  gy_ss_dec_t  dec_s4,
    input  gy_ss_calc_t calc_s4,
    input  gy_ss_cong_t cong_s4,
    output gy_ss_cong_t cong_next_s4,

    // ---- Stage 5: raw RTO and windows --------------------------------------------
    input  gy_ss_ctl_t  ctl_s5,
    input  gy_ss_dec_t  dec_s5,
    input  gy_ss_calc_t calc_s5,
    input  gy_ss_srtt_t srtt_s5,
    input  gy_ss_cong_t cong_s5,
    output gy_ss_calc_t calc_next_s5,

    // ---- Stage 6: RTO, retransmission range and send limit -----------------------
    input  gy_ss_ctl_t     ctl_s6,
    input  gy_ss_dec_t     dec_s6,
    input  gy_ss_calc_t    calc_s6,
    input  gy_ss_rto_grp_t rto_s6,
    output gy_ss_rto_grp_t rto_next_s6,
    output gy_ss_calc_t    calc_next_s6
);

  localparam int unsigned SrttUsW = GY_SS_SRTT_W - 3;

  // Each stage reads only some fields of the records it is given
  logic unused_fields;

  assign unused_fields = ^{dec_s3, ctl_s4, dec_s4, calc_s4, dec_s5, srtt_s5, cong_s5, dec_s6};

  // ---- Stage 3 ---------------------------------------------------------------

  logic        [SrttUsW-1:0] srtt_us_s3;
  logic        [  SrttUsW:0] delta_s3;
  logic        [SrttUsW-1:0] delta_back_s3;
  logic        [SrttUsW-1:0] delta_mag_s3;
  gy_ss_srtt_t               srtt_blend_s3;
  gy_ss_cwnd_t               flight_s3;
  gy_ss_cwnd_t               half_flight_s3;
  gy_ss_cwnd_t               two_smss_s3;
  gy_ss_ms_t                 st_interval_s3;

  assign srtt_us_s3     = srtt_s3[GY_SS_SRTT_W-1:3];
  // |R - SRTT| from both differences in parallel
  assign delta_s3       = {1'b0, dec_s3.rtt} - {1'b0, srtt_us_s3};
  assign delta_back_s3  = srtt_us_s3 - dec_s3.rtt;
  assign delta_mag_s3   = delta_s3[SrttUsW] ? delta_back_s3 : delta_s3[SrttUsW-1:0];
  // SRTT8 + R - SRTT8/8 with SRTT8 kept as eight times SRTT
  assign srtt_blend_s3  = srtt_s3 + GY_SS_SRTT_W'(dec_s3.rtt) - GY_SS_SRTT_W'(srtt_us_s3);

  assign flight_s3      = ctl_s3.hot.nxt[GY_SS_CWND_W-1:0] - ctl_s3.hot.una[GY_SS_CWND_W-1:0];
  assign half_flight_s3 = flight_s3 >> 1;
  assign two_smss_s3    = GY_SS_CWND_W'(ctl_s3.cold.smss) << 1;

  always_comb begin
    unique case (dec_s3.st_mode)
      GY_SS_ST_TIME_WAIT:  st_interval_s3 = GY_SS_MS_W'(ctl_s3.cold.tw_ms);
      GY_SS_ST_FIN_WAIT_2: st_interval_s3 = GY_SS_MS_W'(ctl_s3.cold.fw2_ms);
      GY_SS_ST_RECONNECT:  st_interval_s3 = GY_SS_MS_W'(ctl_s3.cold.rc_wait_ms);
      GY_SS_ST_EXTEND:     st_interval_s3 = GY_SS_MS_W'(1);
      default: begin
        st_interval_s3 = (ctl_s3.cold.ka_ms != '0) ? GY_SS_MS_W'(ctl_s3.cold.ka_ms)
                       : GY_SS_MS_W'(ctl_s3.cold.hb_ms) << 1;
      end
    endcase
  end

  always_comb begin
    srtt_next_s3 = srtt_s3;
    if (dec_s3.sample) begin
      srtt_next_s3 = dec_s3.first_sample ? (GY_SS_SRTT_W'(dec_s3.rtt) << 3) : srtt_blend_s3;
    end

    calc_next_s3               = '0;
    calc_next_s3.loss_ssthresh = (half_flight_s3 > two_smss_s3) ? half_flight_s3 : two_smss_s3;
    calc_next_s3.three_smss    = two_smss_s3 + GY_SS_CWND_W'(ctl_s3.cold.smss);
    calc_next_s3.abs_delta     = GY_SS_RTTVAR_W'(delta_mag_s3);
    calc_next_s3.dl_hb         = now_ms + GY_SS_MS_W'(ctl_s3.cold.hb_ms);
    calc_next_s3.dl_sil        = now_ms + GY_SS_MS_W'(ctl_s3.cold.sil_ms);
    calc_next_s3.dl_st         = now_ms + st_interval_s3;
  end

  // ---- Stage 4 ---------------------------------------------------------------

  function automatic gy_ss_cwnd_t add_sat(input gy_ss_cwnd_t a, input gy_ss_cwnd_t b);
    logic [GY_SS_CWND_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[GY_SS_CWND_W] ? '1 : sum[GY_SS_CWND_W-1:0];
  endfunction

  gy_ss_cwnd_t                    smss_s4;
  gy_ss_cwnd_t                    ss_step_s4;
  logic        [  GY_SS_CWND_W:0] abc_sum_s4;
  logic        [GY_SS_CWND_W+1:0] abc_left_s4;
  logic        [GY_SS_RTTVAR_W:0] rttvar_blend_s4;

  assign smss_s4 = GY_SS_CWND_W'(ctl_s4.cold.smss);
  assign ss_step_s4 = (dec_s4.acked < smss_s4) ? dec_s4.acked : smss_s4;
  assign abc_sum_s4 = {1'b0, cong_s4.bytes_acked} + {1'b0, dec_s4.acked};
  assign abc_left_s4 = {1'b0, abc_sum_s4} - {2'b0, cong_s4.cwnd};
  assign rttvar_blend_s4 = {1'b0, cong_s4.rttvar4} - {3'b0, cong_s4.rttvar4[GY_SS_RTTVAR_W-1:2]}
                         + {1'b0, calc_s4.abs_delta};

  always_comb begin
    cong_next_s4 = cong_s4;

    if (dec_s4.cc_reset) begin
      cong_next_s4.cwnd        = '0;
      cong_next_s4.ssthresh    = GY_SS_SSTHRESH_MAX;
      cong_next_s4.bytes_acked = '0;
    end else if (dec_s4.cc_synack) begin
      cong_next_s4.cwnd        = smss_s4 << 2;
      cong_next_s4.ssthresh    = GY_SS_SSTHRESH_MAX;
      cong_next_s4.bytes_acked = '0;
    end else if (dec_s4.cc_loss) begin
      cong_next_s4.ssthresh    = calc_s4.loss_ssthresh;
      cong_next_s4.cwnd        = smss_s4;
      cong_next_s4.bytes_acked = '0;
    end else if (dec_s4.cc_fast_enter) begin
      cong_next_s4.ssthresh    = calc_s4.loss_ssthresh;
      cong_next_s4.cwnd        = add_sat(calc_s4.loss_ssthresh, calc_s4.three_smss);
      cong_next_s4.bytes_acked = '0;
    end else if (dec_s4.cc_fast_inflate) begin
      cong_next_s4.cwnd = add_sat(cong_s4.cwnd, smss_s4);
    end else if (dec_s4.cc_newack) begin
      if (dec_s4.cc_fast_exit) begin
        cong_next_s4.cwnd        = cong_s4.ssthresh;
        cong_next_s4.bytes_acked = '0;
      end else if (cong_s4.cwnd < cong_s4.ssthresh) begin
        // Slow start, at most one SMSS per ACK
        cong_next_s4.cwnd        = add_sat(cong_s4.cwnd, ss_step_s4);
        cong_next_s4.bytes_acked = '0;
      end else if (!abc_left_s4[GY_SS_CWND_W+1]) begin
        // Congestion avoidance by byte counting, one SMSS per window acknowledged
        cong_next_s4.cwnd        = add_sat(cong_s4.cwnd, smss_s4);
        cong_next_s4.bytes_acked = abc_left_s4[GY_SS_CWND_W-1:0];
      end else begin
        cong_next_s4.bytes_acked = abc_sum_s4[GY_SS_CWND_W-1:0];
      end
    end

    if (dec_s4.sample) begin
      if (dec_s4.first_sample) begin
        cong_next_s4.rttvar4 = GY_SS_RTTVAR_W'(dec_s4.rtt) << 1;
      end else if (rttvar_blend_s4[GY_SS_RTTVAR_W]) begin
        cong_next_s4.rttvar4 = '1;
      end else begin
        cong_next_s4.rttvar4 = rttvar_blend_s4[GY_SS_RTTVAR_W-1:0];
      end
    end
  end

  // ---- Stage 5 ---------------------------------------------------------------

  gy_ss_cwnd_t peer_win_s5;
  gy_ss_cwnd_t smss_s5;
  gy_seq_t     una_cwnd_s5;
  gy_seq_t     una_peer_s5;
  gy_seq_t     una_smss_s5;
  logic        cwnd_first_s5;
  logic        smss_first_s5;

  // Every candidate end is summed in parallel and the smallest is selected
  // by 16-bit compares, which keeps one add level in the stage. The send
  // limit takes min(cwnd, SND.WND, ring term) and a fast retransmission one
  // SMSS of it.
  assign peer_win_s5   = (ctl_s5.cold.wnd < GY_SS_RING_LIMIT) ? ctl_s5.cold.wnd : GY_SS_RING_LIMIT;
  assign smss_s5       = GY_SS_CWND_W'(ctl_s5.cold.smss);
  assign una_cwnd_s5   = ctl_s5.hot.una + GY_SEQ_W'(cong_s5.cwnd);
  assign una_peer_s5   = ctl_s5.hot.una + GY_SEQ_W'(peer_win_s5);
  assign una_smss_s5   = ctl_s5.hot.una + GY_SEQ_W'(smss_s5);
  assign cwnd_first_s5 = (cong_s5.cwnd < peer_win_s5);
  assign smss_first_s5 = dec_s5.rtx_fast && (smss_s5 < cong_s5.cwnd) && (smss_s5 < peer_win_s5);

  always_comb begin
    calc_next_s5 = calc_s5;
    calc_next_s5.rto_raw = GY_SS_RAW_W'(srtt_s5[GY_SS_SRTT_W-1:3]) + GY_SS_RAW_W'(cong_s5.rttvar4);
    calc_next_s5.win = cwnd_first_s5 ? cong_s5.cwnd : peer_win_s5;
    calc_next_s5.send_limit = cwnd_first_s5 ? una_cwnd_s5 : una_peer_s5;
    calc_next_s5.rtx_lim = smss_first_s5 ? una_smss_s5 : cwnd_first_s5 ? una_cwnd_s5 : una_peer_s5;
    calc_next_s5.data_end = ctl_s5.hot.nxt - GY_SEQ_W'(dec_s5.fin_out);
  end

  // ---- Stage 6 ---------------------------------------------------------------

  gy_seq_t    una_s6;
  gy_seq_t    rtx_ahead_s6;
  gy_seq_t    lim_over_end_s6;
  gy_seq_t    end_from_una_s6;
  gy_seq_t    lim_from_una_s6;
  gy_seq_t    end_from_rtx_s6;
  gy_seq_t    lim_from_rtx_s6;
  logic       start_at_rtx_s6;
  logic       stop_at_lim_s6;
  logic       range_s6;
  gy_seq_t    start_s6;
  gy_seq_t    stop_s6;
  gy_ss_rto_t rto_sample_s6;
  gy_ss_rto_t rto_double_s6;

  function automatic logic positive(input gy_seq_t diff);
    return (diff != '0) && !diff[GY_SEQ_W-1];
  endfunction

  // Every difference is taken in parallel so that the range needs one
  // subtract level: start is max(SND.UNA, rtx_nxt), stop is min(end, limit).
  assign una_s6          = ctl_s6.hot.una;
  assign rtx_ahead_s6    = rto_s6.rtx_nxt - una_s6;
  assign lim_over_end_s6 = calc_s6.rtx_lim - calc_s6.data_end;
  assign end_from_una_s6 = calc_s6.data_end - una_s6;
  assign lim_from_una_s6 = calc_s6.rtx_lim - una_s6;
  assign end_from_rtx_s6 = calc_s6.data_end - rto_s6.rtx_nxt;
  assign lim_from_rtx_s6 = calc_s6.rtx_lim - rto_s6.rtx_nxt;

  assign start_at_rtx_s6 = !dec_s6.rtx_from_una && positive(rtx_ahead_s6);
  assign stop_at_lim_s6  = lim_over_end_s6[GY_SEQ_W-1];
  assign start_s6        = start_at_rtx_s6 ? rto_s6.rtx_nxt : una_s6;
  assign stop_s6         = stop_at_lim_s6 ? calc_s6.rtx_lim : calc_s6.data_end;

  always_comb begin
    unique case ({
      start_at_rtx_s6, stop_at_lim_s6
    })
      2'b00:   range_s6 = positive(end_from_una_s6);
      2'b01:   range_s6 = positive(lim_from_una_s6);
      2'b10:   range_s6 = positive(end_from_rtx_s6);
      default: range_s6 = positive(lim_from_rtx_s6);
    endcase
  end

  assign rto_sample_s6 = (calc_s6.rto_raw < GY_SS_RAW_W'(ctl_s6.cold.rto_min_us)) ? ctl_s6.cold.rto_min_us
                       : (calc_s6.rto_raw > GY_SS_RAW_W'(GY_SS_RTO_MAX_US))      ? GY_SS_RTO_MAX_US
                       : calc_s6.rto_raw[GY_SS_RTO_W-1:0];
  assign rto_double_s6 = (rto_s6.rto_us > (GY_SS_RTO_MAX_US >> 1)) ? GY_SS_RTO_MAX_US : (rto_s6.rto_us << 1);

  always_comb begin
    rto_next_s6 = rto_s6;
    if (dec_s6.rto_init) begin
      rto_next_s6.rto_us  = ctl_s6.cold.rto_min_us;
      rto_next_s6.rtx_nxt = una_s6;
    end else if (dec_s6.sample || dec_s6.rto_restore) begin
      rto_next_s6.rto_us = rto_sample_s6;
    end else if (dec_s6.rto_backoff) begin
      rto_next_s6.rto_us = rto_double_s6;
    end
    if (dec_s6.rtx_eval) begin
      rto_next_s6.rtx_nxt = range_s6 ? stop_s6 : start_s6;
    end

    calc_next_s6           = calc_s6;
    calc_next_s6.arm_ok    = gy_ss_arm_ok(ctl_s6);
    calc_next_s6.rtx_valid = dec_s6.rtx_eval && range_s6;
    calc_next_s6.rtx_start = start_s6;
    calc_next_s6.rtx_stop  = stop_s6;
  end

endmodule
