// =============================================================================
// gy_frame_chk.sv : Bound assertions for gy_frame
// =============================================================================

module gy_frame_chk
  import gy_pkg::*;
  import gy_frame_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS,
    localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input gy_acc_beat_t                                 tcprx_frame_beat,
    input gy_rx_verdict_t                               rxparse_verdict,
    input logic                                         tcprx_frame_clear_valid,
    input gy_sess_t                                     tcprx_frame_clear_session,
    input logic                                         rxparse_frame_hdr_valid,
    input gy_ts_t                                       time_frame_rx_ts,
    input gy_room_t                                     frame_tcprx_room,
    input logic                                         dec_tvalid,
    input logic             [                     63:0] dec_tdata,
    input logic             [                      7:0] dec_tkeep,
    input logic                                         dec_tlast,
    input gy_dec_user_t                                 dec_tuser,
    input gy_frame_commit_t                             frame_session_commit,
    input logic                                         frame_session_rec_valid,
    input gy_vrec_t                                     frame_session_rec,
    input logic                                         session_frame_rec_ready,
    input logic                                         frame_ordtab_rec_valid,
    input gy_vrec_t                                     frame_ordtab_rec,
    input logic                                         ordtab_frame_rec_ready,
    input logic                                         frame_init_done,
    // internal
    input logic                                         beat_first,
    input logic                                         seg_open_q,
    input gy_sess_t                                     seg_session_q,
    input logic                                         close,
    input logic                                         close_q1,
    input logic                                         close_q2,
    input logic                                         state_we,
    input logic             [                SessW-1:0] state_waddr,
    input logic                                         writeback,
    input logic                                         init_q,
    input gy_fr_pre_t                                   pre_q,
    input logic                                         no_room,
    input logic             [      GY_FR_SES_SEG_W-1:0] ses_seen,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_count,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_committed,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_wr_ptr_q,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_commit_ptr_q,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_mark_ptr_q,
    input logic             [$clog2(GY_FR_SES_DEPTH):0] ses_pop_ptr_q,
    input logic             [                      1:0] ses_push_count,
    input logic                                         fifo_commit,
    input logic                                         fifo_rollback,
    input logic                                         seg_drained_q,
    input logic                                         commit,
    input logic                                         report,
    input logic                                         commit_q1,
    input logic                                         live_q1,
    input gy_sess_t                                     wb_session_q1,
    input gy_sess_t                                     wb_session_q2,
    input logic             [                      7:0] chain_lanes,
    input logic             [                      7:0] chain_keep
);

  localparam int unsigned SesPtrW = $clog2(GY_FR_SES_DEPTH) + 1;

  logic unused_chk;
  assign unused_chk = ^{time_frame_rx_ts, dec_tdata, tcprx_frame_beat, rxparse_verdict,
                        dec_tuser, frame_session_commit, pre_q, ses_committed, close_q2};

  function automatic logic contiguous(input logic [7:0] lanes);
    logic [7:0] low;
    low = lanes & (~lanes + 8'd1);
    return ((lanes + low) & lanes) == 8'd0;
  endfunction

  // ---- Input beats -----------------------------------------------------------

  logic in_seg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seg_q <= 1'b0;
    end else if (tcprx_frame_beat.valid) begin
      in_seg_q <= !tcprx_frame_beat.last;
    end
  end

`ifndef FORMAL
  a_in_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    tcprx_frame_beat.valid |-> ((tcprx_frame_beat.keep != '0)
                                || (tcprx_frame_beat.last && !tcprx_frame_beat.first))
                               && contiguous(
      tcprx_frame_beat.keep
  ));

  a_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    tcprx_frame_beat.valid |-> (tcprx_frame_beat.first == !in_seg_q));

  a_in_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tcprx_frame_beat.valid && !tcprx_frame_beat.first && (tcprx_frame_beat.keep != '0))
      |-> tcprx_frame_beat.keep[0]);

  a_in_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tcprx_frame_beat.valid && !tcprx_frame_beat.last) |-> tcprx_frame_beat.keep[7]);

  a_in_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) tcprx_frame_beat.valid |-> frame_init_done);

`endif

  // ---- Segment order and state access ----------------------------------------

`ifndef FORMAL
  // Segments never overlap in the pipeline
  a_one_segment :
  assert property (@(posedge clk) disable iff (!rst_n) beat_first |-> (!seg_open_q || close));

  a_verdict_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rxparse_verdict.valid && seg_open_q && !seg_drained_q)
      |-> (rxparse_verdict.hit && (rxparse_verdict.session == seg_session_q)));

  // A verdict in the cycle of a first beat belongs to that beat's frame
  a_verdict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rxparse_verdict.valid && beat_first && !seg_open_q)
      |-> (rxparse_verdict.hit && (rxparse_verdict.session == tcprx_frame_beat.session)));
`endif

  // The state is read without forwarding. A first beat never reads a
  // session whose committed segment closed in this cycle or the two before,
  // because that segment's write-back lands at the end of the second cycle
  // after its close. This holds for live and drained segments alike.
  logic wb_pending;

  assign wb_pending = (close && commit && report && (seg_session_q == tcprx_frame_beat.session))
                   || (close_q1 && commit_q1 && live_q1
                       && (wb_session_q1 == tcprx_frame_beat.session))
                   || (state_we && !init_q && (SessW'(tcprx_frame_beat.session) == state_waddr));

`ifndef FORMAL
  a_no_forward :
  assert property (@(posedge clk) disable iff (!rst_n) beat_first |-> !wb_pending);
`endif

  // Formal form of the same property
  always @(posedge clk) begin
    if (rst_n) begin
      f_no_forward : assert (!(beat_first && wb_pending));
    end
  end

`ifndef FORMAL
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_first && state_we) |-> (SessW'(tcprx_frame_beat.session) != state_waddr));
`endif

  // ---- Deframer clear --------------------------------------------------------
  // The segment is followed here from the input beats and the verdict alone.
  // A clear of its session that arrives with its first beat or later, and no
  // later than its verdict, kills it. No state is written back for a session
  // in the cycle of its clear or the two after it.

  logic     chk_open_q;
  gy_sess_t chk_session_q;
  logic     chk_verdict_q;
  logic     chk_kill_q;
  logic     chk_clear_now;

  assign chk_clear_now = tcprx_frame_clear_valid && chk_open_q
                      && (tcprx_frame_clear_session == chk_session_q) && !chk_verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q    <= 1'b0;
      chk_session_q <= '0;
      chk_verdict_q <= 1'b0;
      chk_kill_q    <= 1'b0;
    end else if (tcprx_frame_beat.valid && tcprx_frame_beat.first) begin
      chk_open_q    <= 1'b1;
      chk_session_q <= tcprx_frame_beat.session;
      chk_verdict_q <= rxparse_verdict.valid;
      chk_kill_q    <= tcprx_frame_clear_valid
                    && (tcprx_frame_clear_session == tcprx_frame_beat.session);
    end else if (close) begin
      chk_open_q    <= 1'b0;
      chk_verdict_q <= 1'b0;
      chk_kill_q    <= 1'b0;
    end else if (chk_open_q) begin
      chk_verdict_q <= chk_verdict_q || rxparse_verdict.valid;
      chk_kill_q    <= chk_kill_q || chk_clear_now;
    end
  end

`ifndef FORMAL
  a_clear_kills :
  assert property (@(posedge clk) disable iff (!rst_n)
    (close && (chk_kill_q || chk_clear_now))
      |=> (!frame_session_commit.valid && !(dec_tvalid && dec_tuser.commit)));

  a_clear_kills_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    (close && (chk_kill_q || chk_clear_now)) |=> ##1 !fifo_commit);

  a_clear_no_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
    (writeback && !init_q)
      |-> !((tcprx_frame_clear_valid && (SessW'(tcprx_frame_clear_session) == state_waddr))
            || ($past(
      tcprx_frame_clear_valid
  ) && (SessW'($past(
      tcprx_frame_clear_session
  )) == state_waddr)) || ($past(
      tcprx_frame_clear_valid, 2
  ) && (SessW'($past(
      tcprx_frame_clear_session, 2
  )) == state_waddr))));

  // gy_tcprx sends no live first beat of a session in the cycle its clear
  // arrives. A drained first beat selected in the cycle before a session
  // reset meets the reset's clear here.
  a_clear_not_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tcprx_frame_clear_valid && beat_first && !tcprx_frame_beat.drained)
      |-> (tcprx_frame_clear_session != tcprx_frame_beat.session));
`endif

  // ---- Frame stamp -----------------------------------------------------------
  // A live segment takes the stamp of the last header, so a header comes
  // before each live segment and none from its first beat to its close.

  logic stamp_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_fresh_q <= 1'b0;
    end else if (rxparse_frame_hdr_valid) begin
      stamp_fresh_q <= 1'b1;
    end else if (beat_first && !tcprx_frame_beat.drained) begin
      stamp_fresh_q <= 1'b0;
    end
  end

`ifndef FORMAL
  a_stamp_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_first && !tcprx_frame_beat.drained) |-> stamp_fresh_q);

  a_stamp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxparse_frame_hdr_valid
      |-> !((beat_first && !tcprx_frame_beat.drained) || (seg_open_q && !seg_drained_q && !close)));
`endif

  // ---- Decoded stream --------------------------------------------------------

  logic out_seg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seg_q <= 1'b0;
    end else if (dec_tvalid) begin
      out_seg_q <= !dec_tlast;
    end
  end

  function automatic int unsigned types_used(input logic [2:0][7:0] types);
    int unsigned n;
    n = 0;
    for (int i = 0; i < 3; i++) begin
      n += int'(types[i] != '0);
    end
    return n;
  endfunction

`ifndef FORMAL
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) dec_tvalid |-> contiguous(dec_tkeep));

  a_marks_in_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> (((dec_tuser.msg_start | dec_tuser.msg_end) & ~dec_tkeep) == '0));

  a_end_types :
  assert property (@(posedge clk) disable iff (!rst_n) dec_tvalid |-> (types_used(
      dec_tuser.end_type
  ) == $countones(
      dec_tuser.msg_end
  )));

  // Only the first end of a transfer can be a duplicate with a zero type
  a_end_types_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> ((dec_tuser.end_type[2] == '0) || (dec_tuser.end_type[1] != '0)));

  a_cut_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && dec_tuser.cut) |-> dec_tuser.seg_first);

  a_last_has_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> (dec_tlast == (dec_tuser.commit || dec_tuser.kill)));

  a_mark_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> !(dec_tuser.commit && dec_tuser.kill));

  // A transfer without lanes is a null mark or holds only duplicates
  a_null_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && (dec_tkeep == '0)) |-> (dec_tlast || $past((chain_lanes & ~chain_keep) != '0)));

  a_seg_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> (dec_tuser.seg_first == !out_seg_q));

  a_seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && out_seg_q)
      |-> ((dec_tuser.session == $past(
      dec_tuser.session
  )) && (dec_tuser.ts == $past(
      dec_tuser.ts
  ))));

  a_drained_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && out_seg_q) |-> (dec_tuser.drained == $past(dec_tuser.drained)));

  // A drained segment carries its commit mark on its last transfer. That
  // transfer is empty only after a framing error, when it holds only replayed
  // duplicates, or at a header cut, which is never the first of its segment.
  a_drained_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && dec_tuser.drained && dec_tlast && dec_tuser.commit && (dec_tkeep == '0))
      |-> (!dec_tuser.seg_first || dec_tuser.frame_err || $past((chain_lanes & ~chain_keep) != '0)));

  // The mark of a live segment follows the verdict within two cycles
  a_mark_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_tvalid && dec_tlast && !dec_tuser.drained) |-> ($past(
      rxparse_verdict.valid
  ) || $past(
      rxparse_verdict.valid, 2
  )));

  // ---- Commit summary and records --------------------------------------------

  a_commit_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) frame_session_commit.valid |-> $past(
      seg_drained_q
  ) || ($past(
      rxparse_verdict.valid
  ) || $past(
      rxparse_verdict.valid, 2
  )));
`endif

  // ---- Commit spacing ----------------------------------------------------------
  // Drained commits of a port are at least 9 cycles apart, and one follows
  // a live commit by at least 5. Live commits are spaced by the frames
  // themselves, which unit testbenches drive closer than the wire allows,
  // so they are not checked here.

  localparam int unsigned DrainGap = 9;
  localparam int unsigned LiveGap = 5;

  logic [3:0] since_commit_q;
  logic [3:0] since_drained_q;
  logic       drained_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_commit_q   <= '1;
      since_drained_q  <= '1;
      drained_commit_q <= 1'b0;
    end else begin
      drained_commit_q <= close && report && commit && seg_drained_q;
      if (frame_session_commit.valid) begin
        since_commit_q <= '0;
      end else if (since_commit_q != '1) begin
        since_commit_q <= since_commit_q + 1'b1;
      end
      if (frame_session_commit.valid && drained_commit_q) begin
        since_drained_q <= '0;
      end else if (since_drained_q != '1) begin
        since_drained_q <= since_drained_q + 1'b1;
      end
    end
  end

`ifndef FORMAL
  a_drain_commit_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_session_commit.valid && drained_commit_q) |-> (since_drained_q >= 4'(DrainGap - 1)));

  a_drain_after_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_session_commit.valid && drained_commit_q) |-> (since_commit_q >= 4'(LiveGap - 1)));
`endif

  // ---- Record room -----------------------------------------------------------
  // The room rule of gy_tcprx leaves the overflow kill as a backstop only

`ifndef FORMAL
  a_no_overflow_kill :
  assert property (@(posedge clk) disable iff (!rst_n) pre_q.valid |-> !no_room);

  a_ses_per_segment :
  assert property (@(posedge clk) disable iff (!rst_n) ses_seen <= GY_FR_SES_SEG_W'(GY_FR_SES_SEG));

  a_room_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_tcprx_room.app <= GY_ROOM_APP_W'(GY_FR_APP_DEPTH)) && (frame_tcprx_room.ses <= 4'(GY_FR_SES_DEPTH)));

  // ---- Session FIFO ------------------------------------------------------------

  a_ses_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((SesPtrW + 1)'(ses_count) + (SesPtrW + 1)'(ses_push_count)
     <= (SesPtrW + 1)'(GY_FR_SES_DEPTH)));

  a_ses_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_session_rec_valid && session_frame_rec_ready) |-> (ses_commit_ptr_q != ses_pop_ptr_q));

  a_ses_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ses_commit_ptr_q - ses_pop_ptr_q) <= (ses_wr_ptr_q - ses_pop_ptr_q));

  a_ses_rollback_above_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_rollback |-> ((ses_mark_ptr_q - ses_commit_ptr_q) <= (ses_wr_ptr_q - ses_commit_ptr_q)));

  a_ses_outcome_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_rollback && fifo_commit));

  a_seq_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_session_commit.valid |-> (frame_session_commit.seq_count <= 8'd122));

  a_session_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_session_rec_valid && !session_frame_rec_ready)
      |=> (frame_session_rec_valid && $stable(
      frame_session_rec
  )));

  a_ordtab_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_ordtab_rec_valid && !ordtab_frame_rec_ready)
      |=> (frame_ordtab_rec_valid && $stable(
      frame_ordtab_rec
  )));

  a_session_rec_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_session_rec_valid |-> ((frame_session_rec.kind == GY_VREC_LOGIN_ACCEPT)
                                 || (frame_session_rec.kind == GY_VREC_LOGIN_REJECT)
                                 || (frame_session_rec.kind == GY_VREC_LOGOUT)));

  a_ordtab_rec_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_ordtab_rec_valid |-> ((frame_ordtab_rec.kind == GY_VREC_ACK)
                                || (frame_ordtab_rec.kind == GY_VREC_FILL)
                                || (frame_ordtab_rec.kind == GY_VREC_REJECT)
                                || (frame_ordtab_rec.kind == GY_VREC_CANCEL_ACK)));
`endif

  // ---- Release and rollback ----------------------------------------------------
  // Records are counted with the transfers that carry their ends and become
  // releasable at the segment's commit mark. The commit FIFOs commit two
  // cycles after the mark, so no record may be popped before its mark.
  // Application records are counted from the end types on the stream.
  // Session records are counted as written, because a session message that
  // is taken as a duplicate at a segment end is hidden but still recorded.

  function automatic logic app_type(input logic [7:0] mtype);
    return (mtype == GY_VMSG_ACK) || (mtype == GY_VMSG_FILL) || (mtype == GY_VMSG_REJECT)
        || (mtype == GY_VMSG_CANCEL_ACK);
  endfunction

  function automatic logic ses_type(input logic [7:0] mtype);
    return (mtype == GY_VMSG_LOGIN_ACCEPT) || (mtype == GY_VMSG_LOGIN_REJECT)
        || (mtype == GY_VMSG_LOGOUT);
  endfunction

  localparam int unsigned RecCountW = 16;

  logic [           1:0] beat_app_ends;
  logic [           1:0] beat_ses_ends;
  logic [RecCountW-1:0] seg_app_ends_q;
  logic [RecCountW-1:0] seg_ses_ends_q;
  logic [RecCountW-1:0] seg_app_ends;
  logic [RecCountW-1:0] seg_ses_ends;
  logic [RecCountW-1:0] app_marked_q;
  logic [RecCountW-1:0] ses_marked_q;
  logic [RecCountW-1:0] app_popped_q;
  logic [RecCountW-1:0] ses_popped_q;
  logic                  app_pop;
  logic                  ses_pop;

  always_comb begin
    beat_app_ends = '0;
    beat_ses_ends = ses_push_count;
    for (int i = 0; i < 3; i++) begin
      beat_app_ends = beat_app_ends + 2'(app_type(dec_tuser.end_type[i]));
    end
  end

  assign seg_app_ends = (dec_tuser.seg_first ? '0 : seg_app_ends_q) + RecCountW'(beat_app_ends);
  assign seg_ses_ends = (dec_tuser.seg_first ? '0 : seg_ses_ends_q) + RecCountW'(beat_ses_ends);
  assign app_pop      = frame_ordtab_rec_valid && ordtab_frame_rec_ready;
  assign ses_pop      = frame_session_rec_valid && session_frame_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_app_ends_q <= '0;
      seg_ses_ends_q <= '0;
      app_marked_q   <= '0;
      ses_marked_q   <= '0;
      app_popped_q   <= '0;
      ses_popped_q   <= '0;
    end else begin
      if (dec_tvalid) begin
        seg_app_ends_q <= seg_app_ends;
        seg_ses_ends_q <= seg_ses_ends;
      end
      if (dec_tvalid && dec_tlast && dec_tuser.commit) begin
        app_marked_q <= app_marked_q + seg_app_ends;
        ses_marked_q <= ses_marked_q + seg_ses_ends;
      end
      if (app_pop) begin
        app_popped_q <= app_popped_q + 1'b1;
      end
      if (ses_pop) begin
        ses_popped_q <= ses_popped_q + 1'b1;
      end
    end
  end

`ifndef FORMAL
  // Session records are written only with a transfer that shows at least as
  // many session message ends
  a_ses_push_on_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) (ses_push_count != '0) |-> dec_tvalid);

  a_ses_ends_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_tvalid |-> (2'(ses_type(dec_tuser.end_type[0])) + 2'(ses_type(dec_tuser.end_type[1]))
                    + 2'(ses_type(dec_tuser.end_type[2])) <= ses_push_count));

  a_app_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) app_pop |-> (app_marked_q != app_popped_q));

  a_ses_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) ses_pop |-> (ses_marked_q != ses_popped_q));
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      f_app_after_commit : assert (!app_pop || (app_marked_q != app_popped_q));
      f_ses_after_commit : assert (!ses_pop || (ses_marked_q != ses_popped_q));
    end
  end

  // The state RAMs are written after the start-up sweep only by the
  // write-back of a committed, reported segment, so a killed segment leaves
  // its session's state as it was. A kill also returns the session FIFO
  // write pointer to the segment's mark.

  logic                  wb_commit_q1;
  logic                  wb_commit_q2;
  logic                  rollback_q;
  logic [SesPtrW-1:0] rollback_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_commit_q1   <= 1'b0;
      wb_commit_q2   <= 1'b0;
      rollback_q     <= 1'b0;
      rollback_ptr_q <= '0;
    end else begin
      wb_commit_q1   <= close && commit && report;
      wb_commit_q2   <= wb_commit_q1;
      rollback_q     <= fifo_rollback;
      rollback_ptr_q <= ses_mark_ptr_q + SesPtrW'(ses_push_count);
    end
  end

`ifndef FORMAL
  a_state_write_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_we && !init_q) |-> (wb_commit_q2 && (gy_sess_t'(state_waddr) == wb_session_q2)));

  a_kill_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rollback |=> (ses_wr_ptr_q == $past(
      ses_mark_ptr_q + SesPtrW'(ses_push_count)
  )));
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      f_state_write_commit : assert (!(state_we && !init_q)
                                     || (wb_commit_q2 && (gy_sess_t'(state_waddr) == wb_session_q2)));
      f_kill_rollback : assert (!rollback_q || (ses_wr_ptr_q == rollback_ptr_q));
    end
  end

endmodule

`ifndef SYNTHESIS
bind gy_frame gy_frame_chk #(.SESSIONS(SESSIONS)) u_frame_chk (.*);
`endif
