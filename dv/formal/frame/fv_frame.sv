// =============================================================================
// fv_frame.sv : Formal harness and scoreboard for gy_frame
// =============================================================================

module fv_frame
  import gy_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    // Longest message type offered: 3, 4 and 11 bytes always, 12 adds REJECT
    // and 16 adds ACK
    parameter int unsigned MSG_MAX  = 12,
    // Let a live segment's verdict come with its first beat in the close
    // cycle of a drained run
    parameter bit          DRAIN_VERDICT = 1'b0,
    // Let a LOGIN_ACCEPT name a replay number below the next expected one,
    // and with REPLAY_AHEAD above it, a framing error that leaves its
    // session dead until the next clear
    parameter bit          REPLAY       = 1'b1,
    parameter bit          REPLAY_AHEAD = 1'b1
) (
    input logic clk,

    input gy_acc_beat_t   tcprx_frame_beat,
    input gy_rx_verdict_t rxparse_verdict,
    input logic           tcprx_frame_clear_valid,
    input gy_sess_t       tcprx_frame_clear_session,
    input logic           rxparse_frame_hdr_valid,
    input gy_ts_t         time_frame_rx_ts,
    input logic           session_frame_rec_ready,
    input logic           ordtab_frame_rec_ready,
    // Session records a new segment may make, chosen at its first beat
    input logic [2:0]     seg_ses_budget,
    // Record numbers watched by the scoreboard, held from the first cycle
    input logic [7:0]     watch_ses,
    input logic [7:0]     watch_app
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned FieldBytes = 13;
  localparam int unsigned CountW = 8;

  // ---- Reset -----------------------------------------------------------------
  // One cycle of reset, then none

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ---- Design ----------------------------------------------------------------

  gy_room_t         frame_tcprx_room;
  logic             dec_tvalid;
  logic [63:0]      dec_tdata;
  logic [7:0]       dec_tkeep;
  logic             dec_tlast;
  gy_dec_user_t     dec_tuser;
  gy_frame_commit_t frame_session_commit;
  logic             frame_session_rec_valid;
  gy_vrec_t         frame_session_rec;
  logic             frame_ordtab_rec_valid;
  gy_vrec_t         frame_ordtab_rec;
  logic             frame_init_done;

  gy_frame #(
      .SESSIONS(SESSIONS)
  ) u_frame (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcprx_frame_beat         (tcprx_frame_beat),
      .rxparse_verdict          (rxparse_verdict),
      .tcprx_frame_clear_valid  (tcprx_frame_clear_valid),
      .tcprx_frame_clear_session(tcprx_frame_clear_session),
      .rxparse_frame_hdr_valid  (rxparse_frame_hdr_valid),
      .time_frame_rx_ts         (time_frame_rx_ts),
      .frame_tcprx_room         (frame_tcprx_room),
      .dec_tvalid               (dec_tvalid),
      .dec_tdata                (dec_tdata),
      .dec_tkeep                (dec_tkeep),
      .dec_tlast                (dec_tlast),
      .dec_tuser                (dec_tuser),
      .frame_session_commit     (frame_session_commit),
      .frame_session_rec_valid  (frame_session_rec_valid),
      .frame_session_rec        (frame_session_rec),
      .session_frame_rec_ready  (session_frame_rec_ready),
      .frame_ordtab_rec_valid   (frame_ordtab_rec_valid),
      .frame_ordtab_rec         (frame_ordtab_rec),
      .ordtab_frame_rec_ready   (ordtab_frame_rec_ready),
      .frame_init_done          (frame_init_done)
  );

  // ---- Venue stream reference ------------------------------------------------
  // The position of a session's byte stream inside its current message, with
  // the length, type, field bytes from offset 3, the last three bytes, the
  // count of sequenced messages since reset and the count of session
  // messages since the session's clear. The committed copy moves only at a
  // commit, so a killed segment is decoded again from where the last
  // committed one ended. A LOGIN_ACCEPT names any replay number R, and the
  // reference keeps the count of duplicates still to drop, whether the open
  // message is one of them, whether its first byte ended a transfer and
  // still waits for its length, and whether a framing error was found.

  localparam int unsigned SesMax = 4;

  typedef struct packed {
    logic                       err;
    logic                       pend;
    logic                       hide;
    gy_vseq_t                   dup;
    logic [3:0]                 off;
    logic [3:0]                 len;
    logic [7:0]                 mtype;
    logic [FieldBytes-1:0][7:0] field;
    logic [2:0][7:0]            tail;
    gy_vseq_t                   vseq;
    logic [2:0]                 ses;
  } ref_t;

  // Expected record of a message end
  typedef struct packed {
    logic     ses;
    logic     app;
    logic     seq;
    gy_vrec_t rec;
  } ref_end_t;

  // Type of a legal length field value, zero when the length is not offered
  function automatic logic [7:0] len_type(input logic [7:0] len, input logic alt);
    logic [7:0] mtype;
    mtype = 8'h00;
    unique case (len)
      8'd1: mtype = alt ? GY_VMSG_LOGOUT : GY_VMSG_HEARTBEAT;
      8'd2: mtype = GY_VMSG_LOGIN_REJECT;
      8'd9: mtype = GY_VMSG_LOGIN_ACCEPT;
      8'd10: mtype = (MSG_MAX >= GY_VLEN_REJECT) ? GY_VMSG_REJECT : 8'h00;
      8'd14: mtype = (MSG_MAX >= GY_VLEN_ACK) ? GY_VMSG_ACK : 8'h00;
      default: mtype = 8'h00;
    endcase
    return mtype;
  endfunction

  function automatic logic type_ok(input logic [3:0] len, input logic [7:0] mtype);
    return (mtype != 8'h00)
        && ((mtype == len_type({4'd0, len}, 1'b0)) || (mtype == len_type({4'd0, len}, 1'b1)));
  endfunction

  // Length field of a sequenced type. No session type has such a length.
  function automatic logic seq_len(input logic [7:0] len);
    return (len_type(len, 1'b0) == GY_VMSG_REJECT) || (len_type(len, 1'b0) == GY_VMSG_ACK);
  endfunction

  function automatic logic [63:0] field_be(input logic [FieldBytes-1:0][7:0] field,
                                           input int unsigned offset, input int unsigned bytes);
    logic [63:0] value;
    value = '0;
    for (int unsigned n = 0; n < bytes; n++) begin
      value = {value[55:0], field[offset-3+n]};
    end
    return value;
  endfunction

  // Record of a message that ends with the state given
  function automatic ref_end_t end_of(input ref_t st, input gy_sess_t session);
    ref_end_t e;
    e             = '0;
    e.rec.session = session;
    unique case (st.mtype)
      GY_VMSG_LOGIN_ACCEPT: begin
        e.ses         = 1'b1;
        e.rec.kind    = GY_VREC_LOGIN_ACCEPT;
        e.rec.vseq    = GY_VSEQ_W'(field_be(st.field, 3, 4));
      end
      GY_VMSG_LOGIN_REJECT: begin
        e.ses        = 1'b1;
        e.rec.kind   = GY_VREC_LOGIN_REJECT;
        e.rec.reason = 8'(field_be(st.field, 3, 1));
      end
      GY_VMSG_LOGOUT: begin
        e.ses      = 1'b1;
        e.rec.kind = GY_VREC_LOGOUT;
      end
      GY_VMSG_REJECT: begin
        e.app        = 1'b1;
        e.seq        = 1'b1;
        e.rec.kind   = GY_VREC_REJECT;
        e.rec.clid   = field_be(st.field, 3, 8);
        e.rec.reason = 8'(field_be(st.field, 11, 1));
        e.rec.vseq   = st.vseq + 1'b1;
      end
      GY_VMSG_ACK: begin
        e.app        = 1'b1;
        e.seq        = 1'b1;
        e.rec.kind   = GY_VREC_ACK;
        e.rec.clid   = field_be(st.field, 3, 8);
        e.rec.leaves = GY_QTY_W'(field_be(st.field, 11, 4));
        e.rec.reason = 8'(field_be(st.field, 15, 1));
        e.rec.vseq   = st.vseq + 1'b1;
      end
      default: e = e;
    endcase
    return e;
  endfunction

  // ---- Frame stamp -----------------------------------------------------------
  // The stamp of a live segment is the port's stamp at its frame's header.
  // A header precedes every live segment and none comes while one is open.

  gy_ts_t hdr_ts_q;
  logic   hdr_seen_q;
  logic   hdr_fresh_q;

  always_ff @(posedge clk) begin
    if (rxparse_frame_hdr_valid) begin
      hdr_ts_q <= time_frame_rx_ts;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_seen_q  <= 1'b0;
      hdr_fresh_q <= 1'b0;
    end else if (rxparse_frame_hdr_valid) begin
      hdr_seen_q  <= 1'b1;
      hdr_fresh_q <= 1'b1;
    end else if (tcprx_frame_beat.valid && tcprx_frame_beat.first && !tcprx_frame_beat.drained) begin
      hdr_fresh_q <= 1'b0;
    end
  end

  // ---- Segment tracking ------------------------------------------------------

  logic     beat_first;
  logic     seg_open_q;
  logic     seg_last_q;
  logic     seg_verdict_q;
  logic     seg_good_q;
  logic     seg_kill_q;
  logic     seg_drained_q;
  gy_sess_t seg_session_q;
  gy_ts_t   seg_ts_q;
  logic     verdict_seg;
  logic     clear_seg;
  logic     clear_first;
  logic     close;
  logic     commit;
  logic [2:0] seg_budget_q;
  logic       seg_dead_q;
  logic       seg_cut_q;

  assign beat_first  = tcprx_frame_beat.valid && tcprx_frame_beat.first;
  assign verdict_seg = rxparse_verdict.valid && seg_open_q && !seg_drained_q;
  assign clear_seg   = tcprx_frame_clear_valid && seg_open_q
                    && (tcprx_frame_clear_session == seg_session_q);
  // A clear that meets the first beat of its session kills the new segment,
  // which still decodes from the state the clear found
  assign clear_first = tcprx_frame_clear_valid && beat_first
                    && (tcprx_frame_clear_session == tcprx_frame_beat.session);
  assign close       = seg_open_q && seg_last_q && (seg_drained_q || seg_verdict_q || verdict_seg);
  // A clear no later than the verdict cancels the segment, and any clear
  // while a drained run is open
  assign commit      = (seg_drained_q || (seg_verdict_q ? seg_good_q : rxparse_verdict.good))
                    && !seg_kill_q && !(clear_seg && !seg_verdict_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_open_q    <= 1'b0;
      seg_last_q    <= 1'b0;
      seg_verdict_q <= 1'b0;
      seg_good_q    <= 1'b0;
      seg_kill_q    <= 1'b0;
      seg_drained_q <= 1'b0;
      seg_session_q <= '0;
      seg_budget_q  <= '0;
    end else begin
      if (close) begin
        seg_open_q    <= 1'b0;
        seg_last_q    <= 1'b0;
        seg_verdict_q <= 1'b0;
        seg_kill_q    <= 1'b0;
      end
      if (beat_first) begin
        seg_open_q    <= 1'b1;
        seg_verdict_q <= rxparse_verdict.valid;
        seg_good_q    <= rxparse_verdict.good;
        seg_kill_q    <= clear_first;
        seg_budget_q  <= seg_ses_budget;
        seg_drained_q <= tcprx_frame_beat.drained;
        seg_session_q <= tcprx_frame_beat.session;
        seg_ts_q      <= hdr_ts_q;
      end
      if (tcprx_frame_beat.valid) begin
        seg_last_q <= tcprx_frame_beat.last;
      end
      if (verdict_seg && !close) begin
        seg_verdict_q <= 1'b1;
        seg_good_q    <= rxparse_verdict.good;
      end
      if (clear_seg && !seg_verdict_q && !close) begin
        seg_kill_q <= 1'b1;
      end
    end
  end

  // ---- Input rules -----------------------------------------------------------
  // Beats of one segment follow in order with gaps allowed. A first beat may
  // start on any lane, later beats start on lane 0, and every beat but the
  // last fills lane 7. Only a last beat may be empty.

  function automatic logic contiguous(input logic [7:0] lanes);
    logic [7:0] low;
    low = lanes & (~lanes + 8'd1);
    return ((lanes + low) & lanes) == 8'd0;
  endfunction

  logic in_seg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seg_q <= 1'b0;
    end else if (tcprx_frame_beat.valid) begin
      in_seg_q <= !tcprx_frame_beat.last;
    end
  end

  // Payload beats of the last four cycles, for the record room rule
  logic [3:0] beat_hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_hist_q <= '0;
    end else begin
      beat_hist_q <= {beat_hist_q[2:0], tcprx_frame_beat.valid};
    end
  end

  // Cycles since each session's last close, saturating
  logic [SESSIONS-1:0][1:0] since_close_q;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_since
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_close_q[s] <= 2'd3;
      end else if (close && (seg_session_q == gy_sess_t'(s))) begin
        since_close_q[s] <= 2'd0;
      end else if (since_close_q[s] != 2'd3) begin
        since_close_q[s] <= since_close_q[s] + 2'd1;
      end
    end
  end

  logic [2:0] recent_beats;
  assign recent_beats = 3'(beat_hist_q[0]) + 3'(beat_hist_q[1]) + 3'(beat_hist_q[2])
                      + 3'(beat_hist_q[3]);

  always_comb begin
    if (rst_n) begin
      // Beats
      if (tcprx_frame_beat.valid) begin
        assume (frame_init_done);
        assume (tcprx_frame_beat.session < gy_sess_t'(SESSIONS));
        assume (tcprx_frame_beat.first == !in_seg_q);
        assume (contiguous(tcprx_frame_beat.keep));
        assume ((tcprx_frame_beat.keep != '0) || (tcprx_frame_beat.last && !tcprx_frame_beat.first));
        assume (tcprx_frame_beat.first || (tcprx_frame_beat.keep == '0) || tcprx_frame_beat.keep[0]);
        assume (tcprx_frame_beat.last || tcprx_frame_beat.keep[7]);
        if (!tcprx_frame_beat.first) begin
          assume (tcprx_frame_beat.session == seg_session_q);
          assume (tcprx_frame_beat.drained == seg_drained_q);
        end
      end

      // One segment at a time, and a session's next segment reads its state
      // no earlier than three cycles after the close of the one before
      if (beat_first) begin
        assume (!seg_open_q || close);
        assume (!(close && (seg_session_q == tcprx_frame_beat.session)));
        assume (since_close_q[tcprx_frame_beat.session] >= 2'd2);
        // Record room at the header, as gy_tcprx judges it, with the session
        // records of the segment in place of the bound from its length
        assume (seg_ses_budget <= 3'd4);
        assume ({1'b0, frame_tcprx_room.ses} >= 5'(seg_ses_budget) + 5'(3 * recent_beats));
        assume (frame_tcprx_room.app >= GY_ROOM_APP_W'(8 + recent_beats));
      end

      // One verdict per live segment, after its last payload beat is taken
      // and for its own session. Other verdicts come only while no live
      // segment is open.
      if (rxparse_verdict.valid) begin
        if (beat_first) begin
          assume (tcprx_frame_beat.last && !tcprx_frame_beat.drained);
          assume (!seg_open_q || (DRAIN_VERDICT && seg_drained_q && close));
          assume (rxparse_verdict.hit && (rxparse_verdict.session == tcprx_frame_beat.session));
        end else if (seg_open_q && !seg_drained_q) begin
          assume (!seg_verdict_q);
          assume (seg_last_q || (tcprx_frame_beat.valid && tcprx_frame_beat.last));
          assume (rxparse_verdict.hit && (rxparse_verdict.session == seg_session_q));
        end
      end

      // The room rule of gy_tcprx leaves the record backstop kill unused,
      // which the bound checker asserts in simulation
      assume (!u_frame.no_room);

      // Clears name a real session. A clear meets the first beat of its
      // session only when that beat is drained.
      if (tcprx_frame_clear_valid) begin
        assume (tcprx_frame_clear_session < gy_sess_t'(SESSIONS));
        assume (!(beat_first && !tcprx_frame_beat.drained
                  && (tcprx_frame_clear_session == tcprx_frame_beat.session)));
      end

      // A live segment follows its own header, and no header comes from its
      // first beat to its close
      if (beat_first && !tcprx_frame_beat.drained) begin
        assume (hdr_fresh_q);
      end
      if (rxparse_frame_hdr_valid) begin
        assume (!(beat_first && !tcprx_frame_beat.drained));
        assume (!(seg_open_q && !seg_drained_q && !close));
      end
    end
  end

  // ---- Byte stream rules and expected marks ----------------------------------

  ref_t [SESSIONS-1:0] committed_q;
  ref_t                work_q;
  ref_t                start_state;
  ref_t                state_after;
  logic [7:0]          exp_start;
  logic [7:0]          exp_end;
  logic [2:0][7:0]     exp_type;
  logic [1:0]          ends;
  logic                bytes_ok;
  logic [2:0]          ses_ends;
  logic                app_ends;
  logic                seq_ends;
  ref_end_t [2:0]      ses_recs;
  ref_end_t            app_rec;
  logic [2:0]          seg_ses_q;

  // A clear in this cycle leaves the committed state idle
  ref_t [SESSIONS-1:0] committed_now;

  always_comb begin
    committed_now = committed_q;
    for (int s = 0; s < SESSIONS; s++) begin
      if (tcprx_frame_clear_valid && (tcprx_frame_clear_session == gy_sess_t'(s))) begin
        committed_now[s] = '0;
      end
    end
  end

  assign start_state = tcprx_frame_beat.first ? committed_q[tcprx_frame_beat.session] : work_q;

  // A message whose first byte ends a transfer is judged when its second
  // length byte is in the next cycle's transfer of the segment, and is
  // otherwise taken as a duplicate while duplicates remain
  logic beat_follows;
  assign beat_follows = tcprx_frame_beat.valid && !tcprx_frame_beat.first
                     && tcprx_frame_beat.keep[0];

  // A duplicate is never open
  function automatic logic is_open(input ref_t r);
    return (r.off != 4'd0) && !r.hide;
  endfunction

  function automatic ref_t judge_unknown(input ref_t r);
    ref_t q;
    q = r;
    if (r.pend) begin
      q.hide = REPLAY && (r.dup != '0);
      q.pend = 1'b0;
    end
    return q;
  endfunction

  // Lanes delivered (before duplicates are dropped), lanes of duplicates,
  // and the lane of a first byte that waits for its length
  logic [7:0] exp_lanes;
  logic [7:0] exp_hidden;
  logic [7:0] exp_pend;
  logic       err_beat;
  logic       ahead;
  logic       behind;

  always_comb begin
    ref_t       st;
    ref_end_t   e;
    logic [7:0] b;
    logic       l0_here;
    logic [2:0] l0_lane;
    gy_vseq_t   next_seq;
    gy_vseq_t   replay;
    st         = start_state;
    exp_start  = '0;
    exp_end    = '0;
    exp_type   = '0;
    exp_lanes  = '0;
    exp_hidden = '0;
    exp_pend   = '0;
    err_beat   = 1'b0;
    ahead      = 1'b0;
    behind     = 1'b0;
    ends       = '0;
    bytes_ok   = 1'b1;
    ses_ends   = '0;
    app_ends   = 1'b0;
    seq_ends   = 1'b0;
    ses_recs   = '0;
    app_rec    = '0;
    l0_here    = 1'b0;
    l0_lane    = '0;
    for (int i = 0; i < Lanes; i++) begin
      b = tcprx_frame_beat.data[8*i+:8];
      if (tcprx_frame_beat.keep[i] && !st.err) begin
        exp_lanes[i] = 1'b1;
        st.tail      = {st.tail[1:0], b};
        exp_start[i] = (st.off == 4'd0);
        unique case (st.off)
          4'd0: begin
            bytes_ok = bytes_ok && (b == 8'h00);
            st.off   = 4'd1;
            st.pend  = REPLAY;
            st.hide  = 1'b0;
            l0_here  = 1'b1;
            l0_lane  = 3'(i);
          end
          4'd1: begin
            bytes_ok = bytes_ok && (len_type(b, 1'b0) != 8'h00);
            st.len   = b[3:0];
            st.off   = 4'd2;
            if (st.pend) begin
              st.hide = REPLAY && (st.dup != '0) && seq_len(b);
              st.pend = 1'b0;
              if (l0_here) begin
                exp_hidden[l0_lane] = st.hide;
              end
            end
          end
          4'd2: begin
            bytes_ok = bytes_ok && type_ok(st.len, b);
            st.mtype = b;
            st.off   = 4'd3;
          end
          default: begin
            st.field[st.off-4'd3] = b;
            st.off = st.off + 4'd1;
          end
        endcase
        exp_hidden[i] = exp_hidden[i] || ((st.off != 4'd1) && st.hide);
        if ((st.off >= 4'd3) && (st.off == st.len + 4'd2)) begin
          // R > N is a framing error at the last byte, and nothing from it
          // on is delivered
          next_seq = st.vseq + 1'b1;
          replay   = GY_VSEQ_W'(field_be(st.field, 7, 4));
          ahead    = ahead || ((st.mtype == GY_VMSG_LOGIN_ACCEPT) && (replay > next_seq));
          if (REPLAY && REPLAY_AHEAD && (st.mtype == GY_VMSG_LOGIN_ACCEPT)
              && (replay > next_seq)) begin
            err_beat      = 1'b1;
            st.err        = 1'b1;
            exp_lanes[i]  = 1'b0;
            exp_start[i]  = 1'b0;
            exp_hidden[i] = 1'b0;
          end else begin
            e = end_of(st, tcprx_frame_beat.session);
            // A duplicate makes no record and is not counted. A session
            // message taken as one still makes its record.
            if (st.hide && e.seq) begin
              e      = '0;
              st.dup = st.dup - 1'b1;
            end
            if (st.mtype == GY_VMSG_LOGIN_ACCEPT) begin
              behind = (replay < next_seq);
              st.dup = (REPLAY && behind) ? (next_seq - replay) : '0;
            end
            exp_end[i]     = 1'b1;
            exp_type[ends] = st.hide ? 8'h00 : st.mtype;
            ends           = ends + 2'd1;
            if (e.ses) begin
              ses_recs[2'(ses_ends)] = e;
              ses_ends = ses_ends + 3'd1;
            end
            if (e.app) begin
              app_rec  = e;
              app_ends = 1'b1;
            end
            seq_ends = seq_ends || e.seq;
            st.off   = 4'd0;
            st.hide  = 1'b0;
            st.vseq  = st.vseq + GY_VSEQ_W'(e.seq);
            st.ses   = st.ses + 3'(e.ses);
          end
        end
      end
    end
    if (st.pend && l0_here) begin
      exp_pend[l0_lane] = 1'b1;
    end
    exp_start = exp_start & ~exp_hidden;
    exp_end   = exp_end & ~exp_hidden;
    state_after = st;
  end

  // Session messages of the open segment, counted before this beat
  logic [2:0] seg_ses_before;
  assign seg_ses_before = tcprx_frame_beat.first ? 3'd0 : seg_ses_q;

  // The segment keeps to the session records it was given room for, and the
  // connection to SesMax, because the next one is a framing error
  always_comb begin
    if (rst_n && tcprx_frame_beat.valid) begin
      assume (bytes_ok);
      assume ((REPLAY && REPLAY_AHEAD) || !ahead);
      assume (REPLAY || !behind);
      assume ({1'b0, seg_ses_before} + {1'b0, ses_ends}
              <= {1'b0, (tcprx_frame_beat.first ? seg_ses_budget : seg_budget_q)});
      assume ({1'b0, start_state.ses} + {1'b0, ses_ends} <= 4'(SesMax));
    end
  end

  // Segment summary as expected

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_q <= '0;
    end else if (tcprx_frame_beat.valid) begin
      work_q <= state_after;
    end else begin
      work_q <= judge_unknown(work_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_ses_q <= '0;
    end else if (tcprx_frame_beat.valid) begin
      seg_ses_q <= seg_ses_before + ses_ends;
    end
  end

  // Committed state per session: a commit takes the segment's state unless
  // the session is dead, a clear
  // makes the session idle but for its sequenced message count and comes
  // after a commit in the same cycle. A clear that finds a message open owes
  // a cut mark to the session's next segment, and a commit pays it.
  logic [SESSIONS-1:0] cut_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_q <= '0;
      cut_q       <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        ref_t base;
        logic base_cut;
        logic take;
        take     = close && commit && !seg_dead_q && (seg_session_q == gy_sess_t'(s));
        base     = take ? judge_unknown(work_q) : committed_q[s];
        base_cut = !take && cut_q[s];
        if (tcprx_frame_clear_valid && (tcprx_frame_clear_session == gy_sess_t'(s))) begin
          committed_q[s]      <= '0;
          committed_q[s].vseq <= base.vseq;
          cut_q[s]            <= base_cut || is_open(base);
        end else if (take) begin
          committed_q[s] <= base;
          cut_q[s]       <= 1'b0;
        end
      end
    end
  end

  // A session whose committed state holds a framing error is dead, and its
  // segments deliver nothing, not even a mark, until it is cleared
  logic beat_dead;

  assign beat_dead = tcprx_frame_beat.first ? committed_q[tcprx_frame_beat.session].err
                                            : seg_dead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_dead_q <= 1'b0;
      seg_cut_q  <= 1'b0;
    end else if (beat_first) begin
      seg_dead_q <= beat_dead;
      seg_cut_q  <= cut_q[tcprx_frame_beat.session];
    end
  end

  // ---- Stream checks ---------------------------------------------------------
  // A beat reaches the stream two cycles after it is taken, in its lanes.

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    gy_sess_t        session;
    logic            drained;
    logic [7:0]      keep;
    logic [7:0]      in_keep;
    logic [7:0]      lanes;
    logic [7:0]      pend;
    logic            err;
    logic            dead;
    logic            any_end;
    logic [63:0]     data;
    logic [7:0]      start;
    logic [7:0]      ends;
    logic [2:0][7:0] types;
    logic            cut;
    logic [2:0]      ses;
    logic            seq;
    logic            app;
    gy_vrec_t [2:0]  ses_rec;
    gy_vrec_t        app_rec;
  } exp_beat_t;

  exp_beat_t exp_q1;
  exp_beat_t exp_q2;
  logic      close_q1;
  logic      close_q2;
  logic      commit_q1;
  logic      commit_q2;
  gy_sess_t  close_session_q1;
  logic      close_drained_q1;
  // Segment summary through the deframe stage, as the design keeps it
  logic       pre_any_end_q;
  logic [7:0] pre_seq_count_q;
  logic [2:0] pre_ses_q;
  logic       pre_any_end;
  logic [7:0] pre_seq_count;
  logic [2:0] pre_ses;
  // Framing error found so far, dead session, and any lane delivered
  logic       pre_err_q;
  logic       pre_dead_q;
  logic       pre_lanes_q;
  logic       pre_err;
  logic       pre_dead;
  logic       pre_lanes;

  always_comb begin
    pre_any_end   = pre_any_end_q;
    pre_seq_count = pre_seq_count_q;
    pre_ses       = pre_ses_q;
    pre_err       = pre_err_q;
    pre_dead      = pre_dead_q;
    pre_lanes     = pre_lanes_q;
    if (exp_q1.valid) begin
      pre_any_end   = (!exp_q1.first && pre_any_end_q) || exp_q1.any_end;
      pre_seq_count = (exp_q1.first ? 8'd0 : pre_seq_count_q) + 8'(exp_q1.seq);
      pre_ses       = (exp_q1.first ? 3'd0 : pre_ses_q) + exp_q1.ses;
      pre_err       = (!exp_q1.first && pre_err_q) || exp_q1.err;
      pre_dead      = exp_q1.dead;
      pre_lanes     = (!exp_q1.first && pre_lanes_q) || (exp_q1.lanes != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_any_end_q   <= 1'b0;
      pre_seq_count_q <= '0;
      pre_ses_q       <= '0;
      pre_err_q       <= 1'b0;
      pre_dead_q      <= 1'b0;
      pre_lanes_q     <= 1'b0;
    end else begin
      pre_any_end_q   <= pre_any_end;
      pre_seq_count_q <= pre_seq_count;
      pre_ses_q       <= pre_ses;
      pre_err_q       <= pre_err;
      pre_dead_q      <= pre_dead;
      pre_lanes_q     <= pre_lanes;
    end
  end

  // The first byte of a message in the last lane of the staged beat is
  // dropped once the next cycle shows its length, or shows no next transfer
  logic pend_hide;
  assign pend_hide = REPLAY && work_q.pend && (work_q.dup != '0)
                  && (!beat_follows || seq_len(tcprx_frame_beat.data[7:0]));

  logic      close_any_end_q1;
  logic [7:0] close_seq_count_q1;
  logic      close_err_q1;
  logic      close_dead_q1;
  logic      close_dead_q2;
  logic      close_cut_q1;
  logic      close_lanes_q1;
  gy_ts_t    seg_ts_q1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_q1.valid <= 1'b0;
      exp_q2.valid <= 1'b0;
      close_q1     <= 1'b0;
      close_q2     <= 1'b0;
    end else begin
      exp_q1.valid <= tcprx_frame_beat.valid;
      exp_q2.valid <= exp_q1.valid;
      close_q1     <= close;
      close_q2     <= close_q1;
    end
    close_dead_q2      <= close_dead_q1;
    commit_q2          <= commit_q1;
    exp_q1.first       <= tcprx_frame_beat.first;
    exp_q1.last        <= tcprx_frame_beat.last;
    exp_q2.last        <= exp_q1.last;
    exp_q1.session     <= tcprx_frame_beat.session;
    exp_q1.drained     <= tcprx_frame_beat.drained;
    exp_q1.keep        <= exp_lanes & ~exp_hidden;
    exp_q1.in_keep     <= tcprx_frame_beat.keep;
    exp_q1.lanes       <= exp_lanes;
    exp_q1.pend        <= exp_pend;
    exp_q1.err         <= err_beat;
    exp_q1.dead        <= beat_dead;
    exp_q1.any_end     <= (ends != '0);
    exp_q1.data        <= tcprx_frame_beat.data;
    exp_q1.start       <= exp_start;
    exp_q1.ends        <= exp_end;
    exp_q1.types       <= exp_type;
    exp_q1.cut         <= tcprx_frame_beat.first && cut_q[tcprx_frame_beat.session];
    exp_q1.ses         <= ses_ends;
    exp_q1.seq         <= seq_ends;
    exp_q1.app         <= app_ends;
    for (int n = 0; n < 3; n++) begin
      exp_q1.ses_rec[n] <= ses_recs[n].rec;
    end
    exp_q1.app_rec     <= app_rec.rec;
    exp_q2.ses         <= exp_q1.ses;
    exp_q2.app         <= exp_q1.app;
    exp_q2.ses_rec     <= exp_q1.ses_rec;
    exp_q2.app_rec     <= exp_q1.app_rec;
    exp_q2.first       <= exp_q1.first;
    exp_q2.session     <= exp_q1.session;
    exp_q2.drained     <= exp_q1.drained;
    exp_q2.keep        <= exp_q1.keep & ~(pend_hide ? exp_q1.pend : 8'h00);
    exp_q2.lanes       <= exp_q1.lanes;
    exp_q2.err         <= pre_err;
    exp_q2.dead        <= pre_dead;
    exp_q2.data        <= exp_q1.data;
    exp_q2.start       <= exp_q1.start & ~(pend_hide ? exp_q1.pend : 8'h00);
    exp_q2.ends        <= exp_q1.ends;
    exp_q2.types       <= exp_q1.types;
    exp_q2.cut         <= exp_q1.cut;
    commit_q1          <= commit;
    close_session_q1   <= seg_session_q;
    close_drained_q1   <= seg_drained_q;
    close_any_end_q1   <= pre_any_end;
    close_seq_count_q1 <= pre_seq_count;
    close_err_q1       <= pre_err;
    close_dead_q1      <= pre_dead;
    close_cut_q1       <= seg_cut_q;
    close_lanes_q1     <= pre_lanes;
    seg_ts_q1          <= seg_ts_q;
  end

  function automatic logic [63:0] lane_mask(input logic [7:0] keep);
    logic [63:0] mask;
    for (int i = 0; i < Lanes; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

  // A beat is due on the stream when it holds a lane that no framing error
  // took, even when every such lane is a dropped duplicate
  logic       data_due;
  logic [7:0] dup_lanes;
  logic       mark_due;

  assign data_due  = exp_q2.valid && (exp_q2.lanes != '0);
  assign dup_lanes = exp_q2.lanes & ~exp_q2.keep;
  assign mark_due  = close_q1 && !close_dead_q1;

  always @(posedge clk) begin
    if (rst_n && reset_done_q) begin
      // Every taken byte is delivered once, in its lane, with its marks
      if (data_due) begin
        f_data_transfer : assert (dec_tvalid);
        f_data_keep : assert (dec_tkeep == exp_q2.keep);
        f_data_bytes : assert ((dec_tdata & lane_mask(exp_q2.keep))
                               == (exp_q2.data & lane_mask(exp_q2.keep)));
        f_data_starts : assert (dec_tuser.msg_start == exp_q2.start);
        f_data_ends : assert (dec_tuser.msg_end == exp_q2.ends);
        f_data_types : assert (dec_tuser.end_type == exp_q2.types);
        f_data_session : assert (dec_tuser.session == exp_q2.session);
        f_data_first : assert (dec_tuser.seg_first == exp_q2.first);
        f_data_cut : assert (dec_tuser.cut == exp_q2.cut);
        f_data_drained : assert (dec_tuser.drained == exp_q2.drained);
        f_data_ts : assert (dec_tuser.ts == (exp_q2.drained ? '0 : seg_ts_q1));
        f_data_err : assert (dec_tuser.frame_err == exp_q2.err);

        // Replayed duplicates keep their transfer but no lane, start or end
        f_data_dup_lanes : assert (((dec_tkeep | dec_tuser.msg_start | dec_tuser.msg_end)
                                    & dup_lanes) == '0);
        f_data_dup_empty : assert ((exp_q2.keep != '0) || (dec_tkeep == '0));
      end

      // No other transfer but the mark, and none of a dead session
      f_no_extra_transfer : assert (!dec_tvalid || data_due || mark_due);

      // The mark follows the close, with the outcome of the reference. A
      // null mark is the segment's first transfer when a framing error took
      // every lane before it.
      f_mark : assert ((dec_tvalid && dec_tlast) == mark_due);
      if (mark_due) begin
        f_mark_commit : assert (dec_tuser.commit == commit_q1);
        f_mark_kill : assert (dec_tuser.kill == !commit_q1);
        f_mark_session : assert (dec_tuser.session == close_session_q1);
        f_mark_drained : assert (dec_tuser.drained == close_drained_q1);
        f_mark_err : assert (dec_tuser.frame_err == close_err_q1);
        if (!data_due) begin
          f_mark_first : assert (dec_tuser.seg_first == !close_lanes_q1);
          f_mark_cut : assert (dec_tuser.cut == (!close_lanes_q1 && close_cut_q1));
        end
      end

      // Commit summary. The summary of a dead session's segment is left free.
      if (!(close_q1 && close_dead_q1)) begin
        f_summary : assert (frame_session_commit.valid == (close_q1 && commit_q1));
      end
      if (frame_session_commit.valid && !close_dead_q1) begin
        f_summary_session : assert (frame_session_commit.session == close_session_q1);
        f_summary_activity : assert (frame_session_commit.activity == close_any_end_q1);
        f_summary_seq : assert (frame_session_commit.seq_count == close_seq_count_q1);
        f_summary_error : assert (frame_session_commit.frame_err == close_err_q1);
      end
    end
  end

  // ---- Record scoreboard -------------------------------------------------------
  // Records are numbered in commit order per FIFO. The reference keeps only
  // the record at one free index, and each FIFO's pops are checked against it
  // by number: every record is released after its commit, once and in order.

  logic [CountW-1:0] watch_ses_q;
  logic [CountW-1:0] watch_app_q;

  always_ff @(posedge clk) begin
    watch_ses_q <= watch_ses;
    watch_app_q <= watch_app;
  end

  always_comb begin
    if (reset_done_q) begin
      assume (watch_ses == watch_ses_q);
      assume (watch_app == watch_app_q);
    end
  end

  logic [CountW-1:0] ses_committed_q;
  logic [CountW-1:0] app_committed_q;
  logic [CountW-1:0] ses_seg_q;
  logic [CountW-1:0] app_seg_q;
  logic [CountW-1:0] ses_popped_q;
  logic [CountW-1:0] app_popped_q;
  logic              ses_pend_q;
  logic              app_pend_q;
  ref_end_t          ses_pend_rec_q;
  ref_end_t          app_pend_rec_q;
  logic              ses_watch_q;
  logic              app_watch_q;
  gy_vrec_t          ses_watch_rec_q;
  gy_vrec_t          app_watch_rec_q;

  logic [CountW-1:0] ses_base;
  logic [CountW-1:0] app_base;
  logic              ses_hit;
  logic              app_hit;
  ref_end_t          ses_hit_rec;

  // A segment that closes in the cycle of the next first beat counts first
  assign ses_base = ses_committed_q + ((close && commit) ? ses_seg_q : '0)
                  + (tcprx_frame_beat.first ? '0 : ses_seg_q);
  assign app_base = app_committed_q + ((close && commit) ? app_seg_q : '0)
                  + (tcprx_frame_beat.first ? '0 : app_seg_q);

  always_comb begin
    ses_hit     = 1'b0;
    ses_hit_rec = '0;
    for (int n = 0; n < 3; n++) begin
      if ((3'(n) < ses_ends) && (ses_base + CountW'(n) == watch_ses)) begin
        ses_hit     = 1'b1;
        ses_hit_rec = ses_recs[n];
      end
    end
  end

  assign app_hit = app_ends && (app_base == watch_app);

  logic ses_pop;
  logic app_pop;
  assign ses_pop = frame_session_rec_valid && session_frame_rec_ready;
  assign app_pop = frame_ordtab_rec_valid && ordtab_frame_rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ses_committed_q <= '0;
      app_committed_q <= '0;
      ses_seg_q       <= '0;
      app_seg_q       <= '0;
      ses_popped_q    <= '0;
      app_popped_q    <= '0;
      ses_pend_q      <= 1'b0;
      app_pend_q      <= 1'b0;
      ses_watch_q     <= 1'b0;
      app_watch_q     <= 1'b0;
    end else begin
      if (tcprx_frame_beat.valid) begin
        ses_seg_q <= (tcprx_frame_beat.first ? '0 : ses_seg_q) + CountW'(ses_ends);
        app_seg_q <= (tcprx_frame_beat.first ? '0 : app_seg_q) + CountW'(app_ends);
        if (tcprx_frame_beat.first) begin
          ses_pend_q <= ses_hit;
          app_pend_q <= app_hit;
        end else begin
          ses_pend_q <= ses_pend_q || ses_hit;
          app_pend_q <= app_pend_q || app_hit;
        end
        if (ses_hit) begin
          ses_pend_rec_q <= ses_hit_rec;
        end
        if (app_hit) begin
          app_pend_rec_q <= app_rec;
        end
      end
      if (close && commit) begin
        ses_committed_q <= ses_committed_q + ses_seg_q;
        app_committed_q <= app_committed_q + app_seg_q;
        if (ses_pend_q) begin
          ses_watch_q     <= 1'b1;
          ses_watch_rec_q <= ses_pend_rec_q.rec;
        end
        if (app_pend_q) begin
          app_watch_q     <= 1'b1;
          app_watch_rec_q <= app_pend_rec_q.rec;
        end
      end
      if (ses_pop) begin
        ses_popped_q <= ses_popped_q + 1'b1;
      end
      if (app_pop) begin
        app_popped_q <= app_popped_q + 1'b1;
      end
    end
  end

  // Committed records not yet popped, and the same some cycles ago
  logic [CountW-1:0] ses_held;
  logic [CountW-1:0] app_held;
  logic [CountW-1:0] ses_committed_q2;
  logic [CountW-1:0] ses_committed_q3;
  logic [CountW-1:0] app_committed_q2;
  logic [CountW-1:0] app_committed_q3;
  logic [CountW-1:0] app_committed_q4;
  logic [CountW-1:0] app_committed_q5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ses_committed_q2 <= '0;
      ses_committed_q3 <= '0;
      app_committed_q2 <= '0;
      app_committed_q3 <= '0;
      app_committed_q4 <= '0;
      app_committed_q5 <= '0;
    end else begin
      ses_committed_q2 <= ses_committed_q;
      ses_committed_q3 <= ses_committed_q2;
      app_committed_q2 <= app_committed_q;
      app_committed_q3 <= app_committed_q2;
      app_committed_q4 <= app_committed_q3;
      app_committed_q5 <= app_committed_q4;
    end
  end

  assign ses_held = ses_committed_q - ses_popped_q;
  assign app_held = app_committed_q - app_popped_q;

  always @(posedge clk) begin
    if (rst_n && reset_done_q) begin
      // Nothing is released before its commit
      f_ses_after_commit : assert (!ses_pop || (ses_held != '0));
      f_app_after_commit : assert (!app_pop || (app_held != '0));

      // Each record is the committed message of its number, intact
      if (ses_pop && (ses_popped_q == watch_ses)) begin
        f_ses_watched : assert (ses_watch_q);
        f_ses_record : assert (frame_session_rec == ses_watch_rec_q);
      end
      if (app_pop && (app_popped_q == watch_app)) begin
        f_app_watched : assert (app_watch_q);
        f_app_record : assert (frame_ordtab_rec == app_watch_rec_q);
      end

      // Committed records are offered within a fixed time
      f_ses_offered : assert ((ses_committed_q3 == ses_popped_q) || frame_session_rec_valid
                              || ((ses_committed_q3 - ses_popped_q) > ses_held));
      f_app_offered : assert ((app_committed_q5 == app_popped_q) || frame_ordtab_rec_valid
                              || ((app_committed_q5 - app_popped_q) > app_held));
    end
  end

  // ---- State write-back ----------------------------------------------------------
  // The state RAMs are written after the start-up sweep only by the
  // write-back of a committed segment, two cycles after its close. A clear of
  // its session in those cycles leaves the session cleared. A killed segment
  // leaves its session's state as it was, and a dead session's segment
  // leaves it dead.

  logic     ram_q1;
  logic     ram_q2;
  logic     wb_q1;
  logic     wb_q2;
  gy_sess_t wb_session_q1;
  gy_sess_t wb_session_q2;
  logic     wb_clear;

  assign wb_clear = tcprx_frame_clear_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_q1 <= 1'b0;
      ram_q2 <= 1'b0;
    end else begin
      ram_q1 <= close && commit && !seg_dead_q;
      ram_q2 <= ram_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_q1         <= 1'b0;
      wb_q2         <= 1'b0;
      wb_session_q1 <= '0;
      wb_session_q2 <= '0;
    end else begin
      wb_q1 <= close && commit && !seg_dead_q
            && !(wb_clear && (tcprx_frame_clear_session == seg_session_q));
      wb_q2 <= wb_q1 && !(wb_clear && (tcprx_frame_clear_session == wb_session_q1));
      wb_session_q1 <= seg_session_q;
      wb_session_q2 <= wb_session_q1;
    end
  end

  logic wb_due;
  assign wb_due = wb_q2 && !(wb_clear && (tcprx_frame_clear_session == wb_session_q2));

  always @(posedge clk) begin
    if (rst_n && reset_done_q && frame_init_done) begin
      f_state_write : assert (u_frame.state_we == ram_q2);
      f_state_release : assert (u_frame.writeback == wb_due);
      if (ram_q2) begin
        f_state_session : assert (gy_sess_t'(u_frame.state_waddr) == wb_session_q2);
      end
    end
  end

  // ---- Lemmas on the design state ---------------------------------------------
  // The carried state and each session's state word are held to the
  // reference, so a proof step needs to follow only the newest beat.

  function automatic logic carry_ok(input ref_t r, input gy_frame_pkg::gy_fr_carry_t c);
    logic ok;
    ok = (c.err == r.err) && (c.vseq == r.vseq) && (c.ses == gy_frame_pkg::gy_fr_ses_t'(r.ses))
      && (c.open == is_open(r));
    if (!r.err) begin
      ok = ok && (c.tail == r.tail) && (c.dup == r.dup) && (c.hide == r.hide);
      unique case (r.off)
        4'd0: ok = ok && (c.hdr == gy_frame_pkg::GY_FR_HDR_NONE);
        4'd1: ok = ok && (c.hdr == gy_frame_pkg::GY_FR_HDR_L0) && (c.len_hi == 8'd0);
        4'd2: ok = ok && (c.hdr == gy_frame_pkg::GY_FR_HDR_LEN) && !c.len_bad
                      && (c.len == gy_frame_pkg::GY_FR_LEN_W'(r.len))
                      && (c.rem == gy_frame_pkg::GY_FR_REM_W'(r.len));
        default: ok = ok && (c.hdr == gy_frame_pkg::GY_FR_HDR_BODY)
                      && (c.len == gy_frame_pkg::GY_FR_LEN_W'(r.len)) && (c.mtype == r.mtype)
                      && (c.rem == gy_frame_pkg::GY_FR_REM_W'(r.len) + gy_frame_pkg::GY_FR_REM_W'(2)
                                   - gy_frame_pkg::GY_FR_REM_W'(r.off));
      endcase
    end
    return ok;
  endfunction

  // A reference state the stream rules can reach. The last bytes are the
  // field bytes they were taken as.
  function automatic logic ref_ok(input ref_t r);
    logic legal;
    logic tail_ok;
    legal   = (len_type({4'd0, r.len}, 1'b0) != 8'h00);
    tail_ok = 1'b1;
    for (int k = 0; k < 3; k++) begin
      if ((r.off >= 4'(4 + k)) && (r.tail[k] != r.field[r.off-4'(4+k)])) begin
        tail_ok = 1'b0;
      end
    end
    return (r.ses <= 3'(SesMax)) && tail_ok
        && (REPLAY || ((r.dup == '0) && !r.hide))
        && ((REPLAY && REPLAY_AHEAD) || !r.err)
        && (!r.pend || (r.off == 4'd1))
        && (!r.hide || ((r.off != 4'd0) && (r.dup != '0)))
        && (r.err ? ((r.mtype == GY_VMSG_LOGIN_ACCEPT) && (r.len == 4'd9) && (r.off == 4'd11))
                  : ((r.off <= 4'd1)
                     || ((r.off == 4'd2) && legal)
                     || (legal && type_ok(r.len, r.mtype) && (r.off <= r.len + 4'd1))));
  endfunction

  // A first byte that ended its segment, or a transfer with no next one in
  // the following cycle, was judged without its length
  function automatic logic judged_ok(input ref_t r);
    return (r.off != 4'd1) || r.pend || (r.hide == (r.dup != '0));
  endfunction

  // Field bytes already taken at offsets 3 and up
  function automatic logic field_ok(input ref_t r, input gy_frame_pkg::gy_fr_field_t f);
    logic ok;
    ok = 1'b1;
    // A dead session's field bytes are never used again
    for (int k = 0; k < FieldBytes; k++) begin
      if (!r.err && (r.off > 4'(k + 3)) && (f[k] != r.field[k])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic ses_slot_ok(input gy_frame_pkg::gy_fr_ses_entry_t slot,
                                       input gy_vrec_t rec);
    return (slot.session == rec.session) && (slot.rec.kind == rec.kind)
        && (slot.rec.vseq == rec.vseq) && (slot.rec.reason == rec.reason);
  endfunction

  // Reference state of the last beat through the deframe stage, and of the
  // last beat through the record stage
  ref_t ref_carry_q;
  logic ref_carry_valid_q;
  ref_t ref_field_q;
  logic ref_field_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_carry_valid_q <= 1'b0;
      ref_field_valid_q <= 1'b0;
      ref_carry_q       <= '0;
      ref_field_q       <= '0;
    end else begin
      if (exp_q1.valid) begin
        ref_carry_q       <= work_q;
        ref_carry_q.hide  <= work_q.pend ? pend_hide : work_q.hide;
        ref_carry_q.pend  <= 1'b0;
        ref_carry_valid_q <= 1'b1;
      end
      if (exp_q2.valid) begin
        ref_field_q       <= ref_carry_q;
        ref_field_valid_q <= 1'b1;
      end
    end
  end

  // A session's write-back is pending from its close until the RAM holds it
  logic [SESSIONS-1:0] wb_pending;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_lemma
    gy_frame_pkg::gy_fr_carry_t ram_state;

    assign ram_state     = u_frame.u_state_ram.g_flop.mem_q[s];
    assign wb_pending[s] = (ram_q1 && (wb_session_q1 == gy_sess_t'(s)))
                        || (ram_q2 && (wb_session_q2 == gy_sess_t'(s)));

    always @(posedge clk) begin
      if (rst_n && reset_done_q) begin
        f_lemma_ref_committed : assert (ref_ok(committed_q[s]) && judged_ok(committed_q[s])
                                        && !committed_q[s].pend);
      end
      if (rst_n && reset_done_q && frame_init_done && !wb_pending[s]) begin
        if (u_frame.cleared_q[s]) begin
          f_lemma_cleared : assert ((committed_q[s].off == 4'd0) && (committed_q[s].ses == 3'd0)
                                    && (committed_q[s].tail == '0) && (committed_q[s].dup == '0)
                                    && !committed_q[s].err && !committed_q[s].hide
                                    && !committed_q[s].pend);
          f_lemma_cleared_vseq : assert (ram_state.vseq == committed_q[s].vseq);
          f_lemma_cleared_cut : assert (ram_state.open == cut_q[s]);
        end else begin
          f_lemma_state : assert (carry_ok(committed_q[s], u_frame.u_state_ram.g_flop.mem_q[s]));
          f_lemma_field : assert (field_ok(committed_q[s], u_frame.u_field_ram.g_flop.mem_q[s]));
          f_lemma_no_cut : assert (!cut_q[s]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_done_q) begin
      // Stage registers
      f_lemma_pre_valid : assert (u_frame.pre_q.valid == exp_q1.valid);
      if (exp_q1.valid) begin
        f_lemma_pre : assert ((u_frame.pre_q.first == exp_q1.first)
                              && (u_frame.pre_q.last == exp_q1.last)
                              && (u_frame.pre_q.session == exp_q1.session)
                              && (u_frame.pre_q.keep == exp_q1.in_keep)
                              && (u_frame.pre_q.data == exp_q1.data));
      end
      f_lemma_last : assert (u_frame.last_done_q == (seg_open_q && seg_last_q
                                                     && !(exp_q1.valid && exp_q1.last)));
      f_lemma_emitted : assert (!seg_open_q || (exp_q1.valid && exp_q1.first)
                                || (u_frame.emitted_q == pre_lanes_q));
      f_lemma_summary : assert ((u_frame.activity_q == pre_any_end_q)
                                && (u_frame.seq_count_q == pre_seq_count_q)
                                && (u_frame.ses_seen_q == pre_ses_q));
      f_lemma_ref_ses : assert (seg_ses_q == (!exp_q1.valid ? pre_ses_q
                                              : (exp_q1.first ? exp_q1.ses : pre_ses_q + exp_q1.ses)));

      // Close pipeline and write-back data
      f_lemma_close : assert ((u_frame.close_q1 == close_q1) && (u_frame.close_q2 == close_q2)
                              && (u_frame.live_q1 == (close_q1 && !close_dead_q1))
                              && (u_frame.live_q2 == (close_q2 && !close_dead_q2))
                              && (u_frame.commit_q1 == (close_q1 && commit_q1))
                              && (u_frame.commit_q2 == (close_q2 && commit_q2)));
      f_lemma_wb1 : assert (wb_q1 == (u_frame.close_q1 && u_frame.commit_q1 && u_frame.live_q1
                                      && !u_frame.drop_q1));
      f_lemma_wb2 : assert (wb_q2 == (u_frame.close_q2 && u_frame.commit_q2 && u_frame.live_q2
                                      && !u_frame.drop_q2));
      f_lemma_ram1 : assert (ram_q1 == (u_frame.close_q1 && u_frame.commit_q1 && u_frame.live_q1));
      f_lemma_ram2 : assert (ram_q2 == (u_frame.close_q2 && u_frame.commit_q2 && u_frame.live_q2));
      if (ram_q1) begin
        f_lemma_ram_vseq1 : assert (u_frame.wb_carry_q1.vseq == committed_q[wb_session_q1].vseq);
      end
      if (ram_q2) begin
        f_lemma_ram_vseq2 : assert (u_frame.wb_carry_q2.vseq == committed_q[wb_session_q2].vseq);
      end
      if (ram_q1 && !wb_q1) begin
        f_lemma_ram_cut1 : assert (u_frame.wb_carry_q1.open == cut_q[wb_session_q1]);
      end
      if (ram_q2 && !wb_q2) begin
        f_lemma_ram_cut2 : assert (u_frame.wb_carry_q2.open == cut_q[wb_session_q2]);
      end
      if (close_q1) begin
        f_lemma_wb_session1 : assert (u_frame.wb_session_q1 == wb_session_q1);
      end
      if (close_q2) begin
        f_lemma_wb_session2 : assert (u_frame.wb_session_q2 == wb_session_q2);
      end
      if (wb_q1) begin
        f_lemma_wb_carry1 : assert (carry_ok(committed_q[wb_session_q1], u_frame.wb_carry_q1));
      end
      if (wb_q2) begin
        f_lemma_wb_carry2 : assert (carry_ok(committed_q[wb_session_q2], u_frame.wb_carry_q2));
        f_lemma_wb_field : assert (field_ok(committed_q[wb_session_q2], u_frame.field_q));
      end

      // Reference bookkeeping
      f_lemma_ref_session : assert ((seg_session_q < gy_sess_t'(SESSIONS))
                                    && (wb_session_q1 < gy_sess_t'(SESSIONS))
                                    && (wb_session_q2 < gy_sess_t'(SESSIONS)));
      f_lemma_ref_work : assert (ref_ok(work_q) && judged_ok(work_q));
      f_lemma_ref_since1 : assert (!ram_q1 || (since_close_q[wb_session_q1] == 2'd0));
      f_lemma_ref_since2 : assert (!ram_q2 || (since_close_q[wb_session_q2] == 2'd1));
      f_lemma_ref_wb1 : assert (!wb_q1 || ram_q1);
      f_lemma_ref_wb2 : assert (!wb_q2 || ram_q2);
      // Nothing is in flight during the start-up sweep
      f_lemma_init : assert (!u_frame.init_q || (!seg_open_q && !close_q1 && !close_q2
                                                 && !exp_q1.valid && !exp_q2.valid
                                                 && !ram_q1 && !ram_q2));
      f_lemma_ref_budget : assert ((seg_budget_q <= 3'd4) && (seg_ses_q <= seg_budget_q));
      f_lemma_ref_carry_ok : assert (ref_ok(ref_carry_q));
      f_lemma_ref_field_ok : assert (ref_ok(ref_field_q));
      f_lemma_ref_carry : assert (exp_q1.valid || (ref_carry_q == work_q));
      f_lemma_ref_carry_valid : assert (!(exp_q1.valid && !exp_q1.first) || ref_carry_valid_q);
      f_lemma_ref_field_valid : assert (!(exp_q2.valid && !exp_q2.first) || ref_field_valid_q);
      f_lemma_ref_in_valid : assert (!seg_open_q || ref_carry_valid_q || exp_q1.valid);
      f_lemma_ref_valid_order : assert (!ref_carry_valid_q || ref_field_valid_q || exp_q2.valid);
      f_lemma_ref_in_field : assert (!seg_open_q || ref_field_valid_q || exp_q2.valid || exp_q1.valid);
      f_lemma_ref_field : assert (exp_q2.valid || (ref_field_q == ref_carry_q));
      f_lemma_rec_valid : assert (u_frame.u_rec.rec_valid_q == exp_q2.valid);

      // Records as built in the record stage, before the commit FIFOs
      f_lemma_rec_ses_count : assert (u_frame.u_rec.ses_push_count
                                      == (exp_q2.valid ? 2'(exp_q2.ses) : 2'd0));
      f_lemma_rec_app_push : assert (u_frame.u_rec.app_push == (exp_q2.valid && exp_q2.app));
      if (exp_q2.valid && (exp_q2.ses > 3'd0)) begin
        f_lemma_rec_ses0 : assert (ses_slot_ok(u_frame.u_rec.ses_slot[0], exp_q2.ses_rec[0]));
      end
      if (exp_q2.valid && (exp_q2.ses > 3'd1)) begin
        f_lemma_rec_ses1 : assert (ses_slot_ok(u_frame.u_rec.ses_slot[1], exp_q2.ses_rec[1]));
      end
      if (exp_q2.valid && (exp_q2.ses > 3'd2)) begin
        f_lemma_rec_ses2 : assert (ses_slot_ok(u_frame.u_rec.ses_slot[2], exp_q2.ses_rec[2]));
      end
      if (exp_q2.valid && exp_q2.app) begin
        f_lemma_rec_app : assert (u_frame.u_rec.app_rec == exp_q2.app_rec);
      end
      f_lemma_ref_in_seg : assert (!in_seg_q || (seg_open_q && !seg_last_q));
      f_lemma_ref_verdict : assert (!seg_verdict_q || (seg_open_q && !seg_drained_q));
      f_lemma_ref_kill : assert (!seg_kill_q || seg_open_q);

      if (ref_carry_valid_q) begin
        f_lemma_carry : assert (carry_ok(ref_carry_q, u_frame.carry_q));
      end
      if (ref_field_valid_q) begin
        f_lemma_field_q : assert (field_ok(ref_field_q, u_frame.field_q));
      end
      f_lemma_open : assert (u_frame.seg_open_q == seg_open_q);
      f_lemma_verdict : assert (u_frame.verdict_valid_q == (seg_verdict_q && !seg_drained_q));
      f_lemma_cancel : assert (u_frame.cancel_q == seg_kill_q);
      f_lemma_hdr_seen : assert (!hdr_fresh_q || hdr_seen_q);
      f_lemma_hdr_ts : assert (!hdr_seen_q || (u_frame.hdr_ts_q == hdr_ts_q));
      f_lemma_ts : assert (!(seg_open_q && !seg_drained_q) || (u_frame.hdr_ts_q == seg_ts_q));
      f_lemma_good : assert (!u_frame.verdict_valid_q || (u_frame.verdict_good_q == seg_good_q));
      f_lemma_session : assert (!seg_open_q || (u_frame.seg_session_q == seg_session_q));
      f_lemma_drained : assert (!seg_open_q || (u_frame.seg_drained_q == seg_drained_q));
      f_lemma_clean : assert (!u_frame.nofit_q);
      f_lemma_ref_lanes : assert (!data_due || pre_lanes_q);
      // Expected lanes in the stage registers
      if (exp_q1.valid) begin
        f_lemma_exp_lanes1 : assert ((((exp_q1.keep | exp_q1.pend) & ~exp_q1.lanes) == '0)
                                     && ((exp_q1.lanes & ~exp_q1.in_keep) == '0)
                                     && (((exp_q1.start | exp_q1.ends) & ~exp_q1.keep) == '0)
                                     && ((exp_q1.pend & (exp_q1.pend - 8'd1)) == '0)
                                     && ((exp_q1.pend == '0) || work_q.pend)
                                     && (!exp_q1.dead || (exp_q1.lanes == '0)));
      end
      if (exp_q2.valid) begin
        f_lemma_exp_lanes2 : assert (((exp_q2.keep & ~exp_q2.lanes) == '0)
                                     && (((exp_q2.start | exp_q2.ends) & ~exp_q2.keep) == '0)
                                     && (!exp_q2.dead || (exp_q2.lanes == '0)));
      end
      // A segment whose beats so far delivered nothing holds a framing error
      f_lemma_ref_lanes_err : assert (!seg_open_q || (exp_q1.valid && exp_q1.first)
                                      || pre_lanes_q || ref_carry_q.err);
      f_lemma_cut_seg : assert ((exp_q1.valid && exp_q1.first) || (u_frame.seg_cut_q == seg_cut_q));
      if (exp_q1.valid && exp_q1.first) begin
        f_lemma_cut_read : assert ((u_frame.cleared_rd_q && u_frame.state_rdata.open) == exp_q1.cut);
      end
      f_lemma_ref_dead : assert (!seg_dead_q || work_q.err);
      f_lemma_ref_dead_q1 : assert (!exp_q1.valid || (exp_q1.dead == seg_dead_q));
      f_lemma_ref_dead_pre : assert ((exp_q1.valid && exp_q1.first) || (pre_dead_q == seg_dead_q));
      f_lemma_dead : assert ((u_frame.dead_q == pre_dead_q) && (u_frame.frame_err_q == pre_err_q));
      f_lemma_ref_err : assert (!ref_carry_valid_q || (exp_q1.valid && exp_q1.first)
                                || (ref_carry_q.err == (pre_err_q || pre_dead_q)));
    end
  end

  // Close as the design sees it
  always @(posedge clk) begin
    if (rst_n && reset_done_q) begin
      f_close : assert (u_frame.close == close);
    end
  end

endmodule
