// =============================================================================
// gy_tcprx_lane.sv : Per-port sequence check, trim and segment report
// =============================================================================

module gy_tcprx_lane
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS,
    parameter int unsigned PORT     = 0
) (
    input logic clk,
    input logic rst_n,

    input gy_rxp_beat_t   rxparse_tcprx_beat,
    input gy_rx_hdr_t     rxparse_tcprx_hdr,
    input gy_rx_verdict_t rxparse_verdict,

    // per-session state
    input gy_seq_t       [SESSIONS-1:0]                  rcv_nxt,
    input gy_tcp_state_e [SESSIONS-1:0]                  tcp_state,
    input gy_seq_t       [SESSIONS-1:0]                  snd_una,
    input gy_seq_t       [SESSIONS-1:0]                  snd_nxt,
    input logic                                          recent_hit,
    input gy_seq_t                                       recent_snd_nxt,
    input logic          [SESSIONS-1:0][GY_WSCALE_W-1:0] rcv_scale,
    input logic          [SESSIONS-1:0][           15:0] rcv_mss,
    input gy_port_t      [SESSIONS-1:0]                  session_port,
    input logic          [SESSIONS-1:0]                  clear_wait,
    input logic                                          reset_valid,
    input gy_sess_t                                      reset_session,

    // record room of this port's deframer
    input gy_room_t frame_tcprx_room,

    // out-of-order store
    input  gy_ooo_runs_t [SESSIONS-1:0] ooo_runs,
    input  logic         [SESSIONS-1:0] drain_busy,
    input  gy_acc_beat_t                drain_beat,
    input  logic                        drain_open,
    input  gy_sess_t                    drain_session,
    output gy_ooo_beat_t                ooo_beat,
    output gy_ooo_seg_t                 ooo_seg,
    output logic                        hdr_pulse,
    output logic                        free,
    output logic                        quiet,
    output logic         [GY_ROOM_APP_W:0] room_app,
    output logic         [         4:0] room_ses,

    output gy_acc_beat_t tcprx_frame_beat,
    output gy_rx_seg_t   tcprx_session_seg,
    output gy_cnt_evt_t  tcprx_csr_cnt,
    output gy_trx_evt_t  evt,
    output logic         seg_open,
    output gy_sess_t     seg_session
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned LagW = $clog2(GY_TRX_ROOM_LAG + 1);

  // ---- Header stage ----------------------------------------------------------
  // RCV.NXT, SND.NXT, the window scale and the record room are read in the
  // cycle of the header pulse, and the differences are registered for the
  // classification that follows. SND.NXT is the end of the port's latest
  // commit of the session where the recent commits still hold one, because
  // session_hot shows a commit only some cycles after it.

  typedef struct packed {
    gy_sess_t      session;
    gy_tcp_state_e state;
    logic          syn;
    logic          ack;
    logic          fin;
    logic          rst;
    gy_seq_t       seq;
    gy_seq_t       ack_num;
    logic          ack_above;
    logic          ack_of_syn;
    gy_len_t       pay_len;
    gy_seq_t       seq_dist;
    gy_seq_t       end_dist;
    gy_len_t       trim;
    gy_seq_t       seg_end;
    gy_seq_t       syn_next;
    gy_seq_t       rcv_wnd;
    logic [15:0]   mss;
    logic [7:0]    need_app;
    logic [3:0]    need_ses;
    logic [GY_ROOM_APP_W:0] avail_app;
    logic [4:0]    avail_ses;
    logic          clear_wait;
    gy_seq_t       pay_end;
    gy_ooo_off_t   new_from;
    gy_ooo_off_t [GY_OOO_RUNS-1:0] held_lo;
    gy_ooo_off_t [GY_OOO_RUNS-1:0] held_hi;
    logic          drain_busy;
    logic          in_first;
    logic          foreign;
  } hdr_t;

  hdr_t                            hdr_q;
  logic                            hdr_valid_q;
  logic                            hdr_cancel_q;
  gy_seq_t                         hdr_rcv_nxt;
  gy_tcp_state_e                   hdr_state;
  logic          [GY_WSCALE_W-1:0] hdr_scale;
  logic                            hdr_load;
  logic                            hdr_reset;
  logic                            open_reset;

  gy_ooo_runs_t                    hdr_runs;
  gy_seq_t                         first_dist;
  gy_seq_t                         hdr_snd_una;
  gy_seq_t                         hdr_snd_nxt;
  gy_seq_t                         ack_dist;
  gy_seq_t                         ack_recent_dist;
  logic                            ack_above;
  logic                            ack_of_syn;

  assign hdr_rcv_nxt = rcv_nxt[SessW'(rxparse_tcprx_hdr.session)];
  assign hdr_runs    = ooo_runs[SessW'(rxparse_tcprx_hdr.session)];
  assign first_dist  = rxparse_tcprx_hdr.seq - hdr_runs[0].fin;
  assign hdr_state   = tcp_state[SessW'(rxparse_tcprx_hdr.session)];
  assign hdr_scale   = rcv_scale[SessW'(rxparse_tcprx_hdr.session)];
  assign hdr_snd_una = snd_una[SessW'(rxparse_tcprx_hdr.session)];
  assign hdr_snd_nxt = snd_nxt[SessW'(rxparse_tcprx_hdr.session)];
  assign ack_dist    = rxparse_tcprx_hdr.ack_num - hdr_snd_nxt;
  assign hdr_load    = rxparse_tcprx_hdr.valid;
  assign hdr_reset   = reset_valid && (reset_session == rxparse_tcprx_hdr.session);
  assign open_reset  = reset_valid && hdr_valid_q && (reset_session == hdr_q.session);

  // Both distances are formed in parallel, and the hit selects the result.
  // An entry can outlive a session reset until the next SYN replaces it, so
  // in SYN-SENT a held end counts only as the SYN's own, ISS + 1.
  assign ack_recent_dist = rxparse_tcprx_hdr.ack_num - recent_snd_nxt;
  assign ack_above = recent_hit ? (!ack_recent_dist[GY_SEQ_W-1] && (ack_recent_dist != '0))
                                : (!ack_dist[GY_SEQ_W-1] && (ack_dist != '0));
  assign ack_of_syn = recent_hit ? ((ack_recent_dist == '0) && (recent_snd_nxt == hdr_snd_una + 1'b1))
                                 : ((ack_dist == '0) && (hdr_snd_una != hdr_snd_nxt));

  // Frame marks, tag, host class and verdict detail are checked by the bound
  // checker, not used here
  logic unused_in;
  assign unused_in = ^{rxparse_tcprx_beat.sof, rxparse_tcprx_beat.eof, rxparse_tcprx_hdr.vlan,
                       rxparse_tcprx_hdr.host, rxparse_verdict.hit, rxparse_verdict.session,
                       rxparse_verdict.drop, rxparse_verdict.ip_csum_bad,
                       rxparse_verdict.tcp_csum_bad, rxparse_verdict.host};

  logic verdict_here;
  assign verdict_here = rxparse_verdict.valid && hdr_valid_q;

  // A session reset from the header pulse up to the cycle before the verdict
  // cancels the frame. Its deframer clear then reaches gy_frame no later than
  // the verdict, so both units drop the frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q  <= 1'b0;
      hdr_cancel_q <= 1'b0;
    end else if (hdr_load) begin
      hdr_valid_q  <= rxparse_tcprx_hdr.hit;
      hdr_cancel_q <= hdr_reset;
    end else if (verdict_here) begin
      hdr_valid_q  <= 1'b0;
      hdr_cancel_q <= 1'b0;
    end else if (open_reset) begin
      hdr_cancel_q <= 1'b1;
    end
  end

  // ---- Record room -----------------------------------------------------------
  // The room counts every record written to the FIFOs. Records of beats sent
  // in the last GY_TRX_ROOM_LAG cycles may not be written yet, so each such
  // beat holds back the most one beat can make: one application record and
  // three session records, at most one segment's worth of the latter. A
  // drained beat that the lane takes in this cycle counts as well, because
  // a header can meet it.

  logic [GY_TRX_ROOM_LAG-1:0] sent_hist_q;
  logic [           LagW-1:0] lag_beats;
  logic [                4:0] hold_ses;
  logic [    GY_ROOM_APP_W:0] avail_app;
  logic [                4:0] avail_ses;
  logic                       beat_sent;

  always_comb begin
    lag_beats = '0;
    for (int i = 0; i < GY_TRX_ROOM_LAG; i++) begin
      lag_beats = lag_beats + LagW'(sent_hist_q[i]);
    end
    lag_beats = lag_beats + LagW'(drain_beat.valid);
  end

  assign hold_ses  = (5'(lag_beats) * 5'd3 > 5'(GY_TRX_SES_SEG)) ? 5'(GY_TRX_SES_SEG)
                                                                   : 5'(lag_beats) * 5'd3;
  assign avail_app = {1'b0, frame_tcprx_room.app} - (GY_ROOM_APP_W + 1)'(lag_beats);
  assign avail_ses = {1'b0, frame_tcprx_room.ses} - hold_ses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_hist_q <= '0;
    end else begin
      sent_hist_q <= {sent_hist_q[GY_TRX_ROOM_LAG-2:0], beat_sent || drain_beat.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_load) begin
      hdr_q.session <= rxparse_tcprx_hdr.session;
      hdr_q.state <= hdr_state;
      hdr_q.syn <= rxparse_tcprx_hdr.syn;
      hdr_q.ack <= rxparse_tcprx_hdr.ack;
      hdr_q.fin <= rxparse_tcprx_hdr.fin;
      hdr_q.rst <= rxparse_tcprx_hdr.rst;
      hdr_q.seq <= rxparse_tcprx_hdr.seq;
      hdr_q.ack_num <= rxparse_tcprx_hdr.ack_num;
      hdr_q.ack_above <= ack_above;
      hdr_q.ack_of_syn <= ack_of_syn;
      hdr_q.pay_len <= rxparse_tcprx_hdr.pay_len;
      hdr_q.seq_dist <= rxparse_tcprx_hdr.seq - hdr_rcv_nxt;
      hdr_q.end_dist <= rxparse_tcprx_hdr.seq + GY_SEQ_W'(rxparse_tcprx_hdr.pay_len) - hdr_rcv_nxt;
      hdr_q.trim <= hdr_rcv_nxt[GY_LEN_W-1:0] - rxparse_tcprx_hdr.seq[GY_LEN_W-1:0];
      hdr_q.seg_end      <= rxparse_tcprx_hdr.seq + GY_SEQ_W'(rxparse_tcprx_hdr.pay_len)
                          + GY_SEQ_W'(rxparse_tcprx_hdr.fin);
      hdr_q.syn_next <= rxparse_tcprx_hdr.seq + GY_SEQ_W'(1);
      hdr_q.rcv_wnd <= GY_SEQ_W'(GY_TRX_WINDOW) << hdr_scale;
      hdr_q.mss <= rcv_mss[SessW'(rxparse_tcprx_hdr.session)];
      hdr_q.need_app <= gy_trx_app_need(rxparse_tcprx_hdr.pay_len);
      hdr_q.need_ses <= gy_trx_ses_need(rxparse_tcprx_hdr.pay_len);
      hdr_q.avail_app <= avail_app;
      hdr_q.avail_ses <= avail_ses;
      hdr_q.clear_wait <= clear_wait[SessW'(rxparse_tcprx_hdr.session)];
      hdr_q.pay_end <= rxparse_tcprx_hdr.seq + GY_SEQ_W'(rxparse_tcprx_hdr.pay_len);
      hdr_q.new_from <= gy_ooo_clamp(hdr_rcv_nxt, rxparse_tcprx_hdr.seq);
      for (int i = 0; i < GY_OOO_RUNS; i++) begin
        hdr_q.held_lo[i] <= hdr_runs[i].valid ? gy_ooo_clamp(hdr_runs[i].seq, rxparse_tcprx_hdr.seq)
                                              : '0;
        hdr_q.held_hi[i] <= hdr_runs[i].valid ? gy_ooo_clamp(hdr_runs[i].fin, rxparse_tcprx_hdr.seq)
                                              : '0;
      end
      hdr_q.drain_busy <= drain_busy[SessW'(rxparse_tcprx_hdr.session)];
      hdr_q.in_first <= hdr_runs[0].valid && (first_dist[GY_SEQ_W-1] || (first_dist == '0));
      hdr_q.foreign <= session_port[SessW'(rxparse_tcprx_hdr.session)] != GY_PORT_W'(PORT);
    end
  end

  // ---- Classification --------------------------------------------------------
  // All comparisons are modulo 2^32 through the sign of the distance from
  // RCV.NXT. The first payload beat may follow the header pulse at once, so
  // the class is combinational from the header stage.

  logic seq_zero;
  logic seq_neg;
  logic seq_le0;
  logic end_neg;
  logic end_pos;
  logic in_wnd;
  logic has_pay;
  logic synced;
  logic data_state;
  logic synack;
  logic ack_pass;
  logic ack_high;
  logic new_data;
  logic fin_ok;
  logic fin_accept;
  logic fin_again;
  logic acceptable;
  logic ahead;
  logic takes_data;
  logic room_ok;
  logic refused;
  logic deliver;
  logic ack_now;
  logic dropped;
  logic store;

  assign seq_zero = (hdr_q.seq_dist == '0);
  assign seq_neg = hdr_q.seq_dist[GY_SEQ_W-1];
  assign seq_le0 = seq_neg || seq_zero;
  assign end_neg = hdr_q.end_dist[GY_SEQ_W-1];
  assign end_pos = !end_neg && (hdr_q.end_dist != '0);
  assign in_wnd = !seq_neg && (hdr_q.seq_dist < hdr_q.rcv_wnd);
  assign has_pay = (hdr_q.pay_len != '0);

  // A segment that arrives on a port other than the session's own is
  // dropped whole, because the session's deframer state and drains live on
  // its own port. It is seen by nothing but the drop counter.
  assign synced = (hdr_q.state != GY_TCP_CLOSED) && (hdr_q.state != GY_TCP_SYN_SENT)
               && !hdr_q.foreign;
  assign data_state = (hdr_q.state == GY_TCP_ESTABLISHED) || (hdr_q.state == GY_TCP_FIN_WAIT_1)
                   || (hdr_q.state == GY_TCP_FIN_WAIT_2);
  // A SYN-ACK is taken in SYN-SENT only when SEG.ACK is SND.NXT with the SYN
  // outstanding. Any other is discarded whole, with no ACK, no RST and no
  // change of RCV.NXT or the deframer state.
  assign synack = hdr_q.syn && hdr_q.ack && !hdr_q.rst && (hdr_q.state == GY_TCP_SYN_SENT)
               && !hdr_q.foreign && hdr_q.ack_of_syn;

  // Acknowledgment check of a synchronized state. A segment without the ACK
  // flag is dropped, and one that acknowledges beyond SND.NXT is dropped
  // and answered with an ACK.
  assign ack_pass = hdr_q.ack && !hdr_q.ack_above;
  assign ack_high = hdr_q.ack && hdr_q.ack_above;

  assign new_data = seq_le0 && end_pos;
  assign fin_ok = hdr_q.fin && seq_le0 && !end_neg;
  assign acceptable = in_wnd || (seq_neg && end_pos) || fin_ok;
  assign ahead = !seq_le0 && (has_pay || hdr_q.fin);

  // New data is taken only when every record its payload can make fits the
  // deframer FIFOs and the session's deframer clear has gone out. Otherwise
  // it is dropped and acknowledged, so the venue retransmits it.
  assign room_ok = !hdr_q.avail_app[GY_ROOM_APP_W]
                && (hdr_q.avail_app[GY_ROOM_APP_W-1:0] >= GY_ROOM_APP_W'(hdr_q.need_app))
                && !hdr_q.avail_ses[4] && (hdr_q.avail_ses[3:0] >= hdr_q.need_ses)
                && !hdr_q.clear_wait;

  // Data above RCV.NXT inside the window goes to the out-of-order store, and
  // so does all data of a session whose drain is under way, because the
  // drain may already have delivered bytes above the RCV.NXT read here.
  assign takes_data = hdr_valid_q && synced && data_state && !hdr_q.syn && !hdr_q.rst && ack_pass
                   && new_data && !hdr_q.drain_busy;
  assign store = hdr_valid_q && synced && data_state && !hdr_q.syn && !hdr_q.rst && ack_pass
              && has_pay && end_pos && ((!seq_le0 && in_wnd) || (seq_le0 && hdr_q.drain_busy));
  assign deliver = takes_data && room_ok;
  assign refused = takes_data && !room_ok;
  assign fin_accept = synced && data_state && !hdr_q.syn && !hdr_q.rst && ack_pass && fin_ok
                   && !refused && !hdr_q.drain_busy;

  // A FIN sent again in TIME-WAIT sits at RCV.NXT - 1. It fails the window
  // check and is acknowledged like any old segment, and it is also passed on
  // as a FIN so that the session restarts its TIME-WAIT timer.
  assign fin_again = (hdr_q.state == GY_TCP_TIME_WAIT) && hdr_q.fin && !hdr_q.syn && !hdr_q.rst
                  && !hdr_q.foreign && (hdr_q.end_dist == '1);

  // Data stored while its session drains that starts at or below the end of
  // the first run is acknowledged by a run end. An ACK at once would repeat
  // RCV.NXT, and the venue would count it as a duplicate of in-order data.
  logic hush;

  assign hush       = store && hdr_q.drain_busy && hdr_q.in_first;
  assign ack_now    = synack
                   || (synced && !hdr_q.rst && !hush
                       && (hdr_q.syn || !acceptable || ack_high
                           || (ack_pass && (ahead || fin_accept || refused
                                            || (new_data && !data_state)
                                            || (hdr_q.fin && !fin_accept)))));

  // Stored segments are counted by the store when it drops them
  assign dropped = hdr_q.foreign || (has_pay && !((deliver || store) && !hdr_cancel_q));

  // ---- Payload trim ----------------------------------------------------------
  // The first trim bytes of the payload were delivered before. They are
  // masked beat by beat, possibly over several beats.

  gy_len_t       skip_q;
  gy_len_t       skip;
  gy_len_t       skip_used;
  logic    [3:0] pay_count;
  logic    [7:0] keep;
  logic          sent_q;
  logic          pay_beat;
  logic          block;

  // A frame cancelled before its first beat is sent delivers nothing. Once a
  // beat is out, the rest follows and gy_frame kills the segment.
  assign block    = (hdr_cancel_q || open_reset) && !sent_q;

  assign pay_beat = rxparse_tcprx_beat.valid && (rxparse_tcprx_beat.pay_keep != '0);
  assign skip     = rxparse_tcprx_beat.pay_first ? (seq_neg ? hdr_q.trim : '0) : skip_q;

  always_comb begin
    logic [3:0] prefix;
    prefix    = '0;
    pay_count = '0;
    for (int j = 0; j < 8; j++) begin
      keep[j] = deliver && !block && rxparse_tcprx_beat.valid && rxparse_tcprx_beat.pay_keep[j]
             && (GY_LEN_W'(prefix) >= skip);
      prefix = prefix + 4'(rxparse_tcprx_beat.pay_keep[j]);
    end
    pay_count = prefix;
  end

  assign skip_used = (skip > GY_LEN_W'(pay_count)) ? GY_LEN_W'(pay_count) : skip;
  assign beat_sent = (keep != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else if (pay_beat) begin
      skip_q <= skip - skip_used;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else if (hdr_load || beat_sent) begin
      sent_q <= !hdr_load;
    end
  end

  // ---- Accepted beat ---------------------------------------------------------

  logic         beat_valid_q;
  gy_acc_beat_t beat_q;
  logic         empty_last;
  logic         beat_load;
  logic         drain_close;

  // A frame cut short before its IP length marks its payload end on a beat
  // without payload lanes. An empty last beat then closes the segment.
  assign empty_last = deliver && rxparse_tcprx_beat.valid && rxparse_tcprx_beat.pay_last
                   && (keep == '0) && sent_q;
  assign beat_load = beat_sent || empty_last;

  // A drained beat never meets a live one. A header ends the open drained
  // segment with the beat of its cycle, or with an empty beat when the drain
  // has none in that cycle.
  assign drain_close = rxparse_tcprx_hdr.valid && drain_open && !drain_beat.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_load || drain_beat.valid || drain_close;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_beat.valid) begin
      beat_q       <= drain_beat;
      beat_q.valid <= 1'b0;
      beat_q.last  <= drain_beat.last || rxparse_tcprx_hdr.valid;
    end else if (drain_close) begin
      beat_q.valid   <= 1'b0;
      beat_q.session <= drain_session;
      beat_q.first   <= 1'b0;
      beat_q.last    <= 1'b1;
      beat_q.drained <= 1'b1;
      beat_q.keep    <= '0;
      beat_q.data    <= '0;
    end else if (beat_load) begin
      beat_q.valid   <= 1'b0;
      beat_q.session <= hdr_q.session;
      beat_q.first   <= !sent_q;
      beat_q.last    <= rxparse_tcprx_beat.pay_last;
      beat_q.drained <= 1'b0;
      beat_q.keep    <= keep;
      beat_q.data    <= rxparse_tcprx_beat.data;
    end
  end

  // ---- Store beat ------------------------------------------------------------
  // New bytes are those at or above RCV.NXT and outside every held run, both
  // as read at the header, so a killed frame never writes a held byte.

  logic              st_beat;
  logic              st_cut;
  logic        [2:0] st_lo;
  gy_ooo_off_t       st_off;
  gy_ooo_off_t       st_off_q;
  gy_seq_t           st_seq;
  gy_seq_t           st_seq_q;
  logic        [7:0] st_keep;
  gy_ooo_beat_t      st_q;
  logic              st_valid_q;

  assign st_beat = store && rxparse_tcprx_beat.valid && (pay_beat || rxparse_tcprx_beat.pay_last);
  assign st_cut  = hdr_cancel_q || open_reset;
  assign st_off  = rxparse_tcprx_beat.pay_first ? '0 : st_off_q;
  assign st_seq  = rxparse_tcprx_beat.pay_first ? hdr_q.seq : st_seq_q;

  always_comb begin
    st_lo = 3'd0;
    for (int j = 7; j >= 0; j--) begin
      if (rxparse_tcprx_beat.pay_keep[j]) begin
        st_lo = 3'(j);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      gy_ooo_off_t k;
      logic        held;
      k    = st_off + GY_OOO_OFF_W'(j) - GY_OOO_OFF_W'(st_lo);
      held = 1'b0;
      for (int i = 0; i < GY_OOO_RUNS; i++) begin
        held = held || ((k >= hdr_q.held_lo[i]) && (k < hdr_q.held_hi[i]));
      end
      st_keep[j] = rxparse_tcprx_beat.pay_keep[j] && !st_cut && (k >= hdr_q.new_from) && !held;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_off_q <= '0;
      st_seq_q <= '0;
    end else if (pay_beat) begin
      st_off_q <= st_off + GY_OOO_OFF_W'(pay_count);
      st_seq_q <= st_seq + GY_SEQ_W'(pay_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= st_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (st_beat) begin
      st_q.valid   <= 1'b0;
      st_q.session <= hdr_q.session;
      st_q.first   <= rxparse_tcprx_beat.pay_first;
      st_q.last    <= rxparse_tcprx_beat.pay_last;
      st_q.base    <= st_seq - GY_SEQ_W'(st_lo);
      st_q.keep    <= st_keep;
      st_q.data    <= rxparse_tcprx_beat.data;
    end
  end

  always_comb begin
    ooo_beat       = st_q;
    ooo_beat.valid = st_valid_q;
  end

  // ---- Drain cycles ----------------------------------------------------------
  // A cycle is free when no header is parsed and no frame holds the port,
  // and quiet when also the last verdict is GY_OOO_QUIET cycles old.

  localparam int unsigned QuietW = $clog2(GY_OOO_QUIET + 1);

  logic [QuietW-1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (rxparse_verdict.valid) begin
      quiet_q <= '0;
    end else if (quiet_q != QuietW'(GY_OOO_QUIET)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign free      = !hdr_valid_q && !hdr_load;
  assign quiet     = (quiet_q >= QuietW'(GY_OOO_QUIET - 1)) && free;
  assign hdr_pulse = rxparse_tcprx_hdr.valid;
  assign room_app  = avail_app;
  assign room_ses  = avail_ses;

  always_comb begin
    tcprx_frame_beat       = beat_q;
    tcprx_frame_beat.valid = beat_valid_q;
  end

  // ---- Verdict ---------------------------------------------------------------
  // The options and the window are valid at the verdict and held until the
  // next header pulse, so they are taken from the parser here.

  logic commit;

  assign commit = verdict_here && rxparse_verdict.good;

  always_comb begin
    evt           = '0;
    evt.valid     = commit && !hdr_cancel_q && !hdr_q.foreign;
    evt.session   = hdr_q.session;
    evt.advance   = synack || deliver || fin_accept;
    evt.rcv_nxt   = synack ? hdr_q.syn_next : hdr_q.seg_end;
    evt.ack_now   = ack_now;
    evt.data      = deliver;
    evt.full      = (16'(hdr_q.pay_len) >= hdr_q.mss);
    evt.clear     = synack;
    evt.wscale_on = rxparse_tcprx_hdr.wscale_valid;
  end

  assign seg_open    = hdr_valid_q;
  assign seg_session = hdr_q.session;

  always_comb begin
    ooo_seg         = '0;
    ooo_seg.valid   = verdict_here && store;
    ooo_seg.session = hdr_q.session;
    ooo_seg.good    = rxparse_verdict.good && !hdr_cancel_q;
    ooo_seg.seq     = hdr_q.seq;
    ooo_seg.fin     = hdr_q.pay_end;
  end

  // ---- Segment descriptor and drop count -------------------------------------

  logic        seg_valid_q;
  logic        cnt_valid_q;
  gy_rx_seg_t  seg_q;
  gy_cnt_evt_t cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
      cnt_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= commit && !hdr_q.foreign;
      cnt_valid_q <= commit && dropped;
    end
  end

  always_comb begin
    tcprx_session_seg       = seg_q;
    tcprx_session_seg.valid = seg_valid_q;
    tcprx_csr_cnt           = cnt_q;
    tcprx_csr_cnt.valid     = cnt_valid_q;
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      seg_q.valid        <= 1'b0;
      cnt_q.valid        <= 1'b0;
      seg_q.port         <= GY_PORT_W'(PORT);
      seg_q.session      <= hdr_q.session;
      seg_q.syn          <= hdr_q.syn;
      seg_q.ack          <= hdr_q.ack;
      seg_q.fin          <= (fin_accept || fin_again) && !hdr_cancel_q;
      seg_q.rst          <= hdr_q.rst;
      seg_q.seq          <= hdr_q.seq;
      seg_q.ack_num      <= hdr_q.ack_num;
      seg_q.window       <= rxparse_tcprx_hdr.window;
      seg_q.pay_len      <= hdr_q.pay_len;
      seg_q.acc_len      <= (deliver && !hdr_cancel_q) ? hdr_q.end_dist[GY_LEN_W-1:0] : '0;
      seg_q.in_window    <= hdr_q.rst ? in_wnd : (acceptable || synack);
      seg_q.mss_valid    <= rxparse_tcprx_hdr.mss_valid;
      seg_q.mss          <= rxparse_tcprx_hdr.mss;
      seg_q.wscale_valid <= rxparse_tcprx_hdr.wscale_valid;
      seg_q.wscale       <= rxparse_tcprx_hdr.wscale;
      cnt_q.session      <= hdr_q.session;
      cnt_q.counter      <= GY_CNT_DROP;
    end
  end

endmodule
