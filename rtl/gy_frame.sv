// =============================================================================
// gy_frame.sv : Carry-over deframer and decoded-message stream
// =============================================================================

module gy_frame
  import gy_pkg::*;
  import gy_frame_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS
) (
    input logic clk,
    input logic rst_n,

    // ---- Accepted payload and frame verdict ------------------------------------
    input gy_acc_beat_t   tcprx_frame_beat,
    input gy_rx_verdict_t rxparse_verdict,
    input logic           tcprx_frame_clear_valid,
    input gy_sess_t       tcprx_frame_clear_session,
    input logic           rxparse_frame_hdr_valid,
    input gy_ts_t         time_frame_rx_ts,

    // ---- Record room to the acceptance lane -----------------------------------
    output gy_room_t frame_tcprx_room,

    // ---- Decoded-message stream ------------------------------------------------
    output logic                dec_tvalid,
    output logic         [63:0] dec_tdata,
    output logic         [ 7:0] dec_tkeep,
    output logic                dec_tlast,
    output gy_dec_user_t        dec_tuser,

    // ---- Commit summary and records ---------------------------------------------
    output gy_frame_commit_t frame_session_commit,
    output logic             frame_session_rec_valid,
    output gy_vrec_t         frame_session_rec,
    input  logic             session_frame_rec_ready,
    output logic             frame_ordtab_rec_valid,
    output gy_vrec_t         frame_ordtab_rec,
    input  logic             ordtab_frame_rec_ready,

    output logic frame_init_done
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  // ---- Precompute stage ------------------------------------------------------

  gy_fr_pre_t pre_q;
  logic       pre_split_seq;

  gy_frame_pre u_pre (
      .clk             (clk),
      .rst_n           (rst_n),
      .tcprx_frame_beat(tcprx_frame_beat),
      .pre_q           (pre_q),
      .pre_split_seq   (pre_split_seq)
  );

  logic beat_first;
  logic beat_last;

  assign beat_first = tcprx_frame_beat.valid && tcprx_frame_beat.first;
  assign beat_last  = pre_q.valid && pre_q.last;

  // Verdict fields other than valid and good are checked by the bound checker
  logic unused_verdict;
  assign unused_verdict = ^{rxparse_verdict.hit, rxparse_verdict.session, rxparse_verdict.drop,
                            rxparse_verdict.ip_csum_bad, rxparse_verdict.tcp_csum_bad,
                            rxparse_verdict.host};

  // ---- Segment tracking ------------------------------------------------------
  // One segment is in flight at a time. It opens with its first beat at the
  // stage input and closes once its last beat is deframed and the verdict of
  // its frame is known. A drained segment has no frame, so its verdict is a
  // good one at its last beat, and port verdicts meanwhile belong to frames
  // that delivered nothing here.

  logic     close;
  logic     seg_open_q;
  logic     last_done_q;
  logic     verdict_hit;
  logic     verdict_known;
  logic     verdict_good;
  logic     verdict_valid_q;
  logic     verdict_good_q;
  gy_sess_t seg_session_q;
  logic     seg_drained_q;
  logic     seg_drained;

  assign seg_drained   = beat_first ? tcprx_frame_beat.drained : seg_drained_q;
  assign verdict_hit   = rxparse_verdict.valid && (seg_open_q || beat_first) && !seg_drained;
  assign verdict_known = verdict_valid_q || verdict_hit || seg_drained_q;
  assign verdict_good  = seg_drained_q || (verdict_valid_q ? verdict_good_q
                                                            : rxparse_verdict.good);
  assign close         = seg_open_q && (beat_last || last_done_q) && verdict_known;

  // A drained segment closes at its last beat, which can meet the first beat
  // of the next segment and that segment's verdict. The verdict is kept for
  // the new segment whenever the closing one did not need it.
  logic verdict_next;
  assign verdict_next = close && beat_first && verdict_hit && (seg_drained_q || verdict_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_open_q <= 1'b0;
    end else if (beat_first || close) begin
      seg_open_q <= beat_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_done_q <= 1'b0;
    end else if (beat_last || close) begin
      last_done_q <= !close;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_good_q  <= 1'b0;
    end else if (close) begin
      verdict_valid_q <= verdict_next;
      verdict_good_q  <= verdict_next && rxparse_verdict.good;
    end else if (verdict_hit) begin
      verdict_valid_q <= 1'b1;
      verdict_good_q  <= rxparse_verdict.good;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_session_q <= '0;
      seg_drained_q <= 1'b0;
    end else if (beat_first) begin
      seg_session_q <= tcprx_frame_beat.session;
      seg_drained_q <= tcprx_frame_beat.drained;
    end
  end

  // ---- Frame stamp -----------------------------------------------------------
  // The port's stamp is taken at the header, because gy_time rewrites it at
  // every start character and the first delivered beat of a frame can come
  // after the next frame has started. A live segment closes within 4 cycles
  // of its terminate and the next header comes 9 or more cycles after it.

  gy_ts_t hdr_ts_q;

  always_ff @(posedge clk) begin
    if (rxparse_frame_hdr_valid) begin
      hdr_ts_q <= time_frame_rx_ts;
    end
  end

  // ---- Deframer clear --------------------------------------------------------
  // A clear marks the session idle in a flag, which a write-back of the
  // session removes, so a clear never waits for the state RAM. A clear that
  // meets the session's open segment no later than its verdict kills it,
  // because gy_tcprx cancels the frame for the session reset behind it. A
  // later clear lets the segment commit and drops its write-back.
  //
  // A drained beat selected in the cycle before a session reset reaches this
  // stage with the reset's clear, so a clear that meets the first beat of its
  // session kills the new segment. That segment still decodes from the state
  // the clear found, as a segment open at its clear does.

  logic [SESSIONS-1:0] cleared_q;
  logic                cleared_rd_q;
  logic                clear_open;
  logic                clear_hit;
  logic                clear_first;
  logic                cancel_q;
  logic                cancel;

  assign clear_open  = tcprx_frame_clear_valid && (tcprx_frame_clear_session == seg_session_q);
  assign clear_hit   = clear_open && seg_open_q && !verdict_valid_q;
  assign clear_first = tcprx_frame_clear_valid && beat_first
                    && (tcprx_frame_clear_session == tcprx_frame_beat.session);
  assign cancel      = cancel_q || clear_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else if (beat_first || close || clear_hit) begin
      cancel_q <= beat_first ? clear_first : !close;
    end
  end

  // ---- State RAMs ------------------------------------------------------------
  // The header state is read with the first beat at the precompute stage and
  // the field buffer one cycle later, each in time for the stage that uses it.

  logic                     state_we;
  logic         [SessW-1:0] state_waddr;
  gy_fr_carry_t             state_wdata;
  gy_fr_field_t             field_wdata;
  gy_fr_carry_t             state_rdata;
  gy_fr_carry_t             state_cur;
  gy_fr_field_t             field_rdata;
  logic                     field_re;

  assign field_re = pre_q.valid && pre_q.first;

  gy_ram_1r1w #(
      .WIDTH($bits(gy_fr_carry_t)),
      .DEPTH(SESSIONS)
  ) u_state_ram (
      .clk  (clk),
      .re   (beat_first),
      .raddr(SessW'(tcprx_frame_beat.session)),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  gy_ram_1r1w #(
      .WIDTH($bits(gy_fr_field_t)),
      .DEPTH(SESSIONS)
  ) u_field_ram (
      .clk  (clk),
      .re   (field_re),
      .raddr(SessW'(pre_q.session)),
      .rdata(field_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(field_wdata)
  );

  // A cleared session reads as idle but keeps its sequenced message count.
  // Its stale field bytes are never used, because no message is in progress
  // in the idle state. A message left open by the state the clear found is
  // cut at the next segment.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_rd_q <= 1'b0;
    end else if (beat_first) begin
      cleared_rd_q <= cleared_q[SessW'(tcprx_frame_beat.session)];
    end
  end

  always_comb begin
    state_cur = state_rdata;
    if (cleared_rd_q) begin
      state_cur      = '0;
      state_cur.vseq = state_rdata.vseq;
    end
  end

  logic seg_cut_q;
  logic seg_cut;

  assign seg_cut = (pre_q.valid && pre_q.first) ? (cleared_rd_q && state_rdata.open) : seg_cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_cut_q <= 1'b0;
    end else if (pre_q.valid && pre_q.first) begin
      seg_cut_q <= seg_cut;
    end
  end

  // ---- Deframe stage ---------------------------------------------------------

  gy_fr_carry_t                             carry_q;
  gy_fr_carry_t                             carry_in;
  gy_fr_carry_t                             carry_out;
  logic          [GY_FR_SES_SEG_W-1:0]      ses_seen_q;
  logic          [GY_FR_SES_SEG_W-1:0]      ses_seen;
  logic          [GY_FR_SES_SEG_W-1:0]      ses_left;
  logic          [                7:0]      chain_lanes;
  logic          [                7:0]      chain_keep;
  logic          [                7:0]      chain_start;
  logic          [                7:0]      chain_end;
  logic          [                2:0][7:0] chain_end_type;
  logic                                     chain_err;
  logic                                     chain_seq_end;
  logic                                     chain_any_end;
  logic                                     chain_app_rec;
  logic          [                1:0]      chain_ses_count;
  gy_fr_rec_in_t                            chain_rec;

  assign carry_in = pre_q.first ? state_cur : carry_q;
  assign ses_left = GY_FR_SES_SEG_W'(GY_FR_SES_SEG) - carry_in.ses;

  gy_frame_chain u_chain (
      .pre      (pre_q),
      .carry_in (carry_in),
      .ses_left (ses_left),
      .split_seq(pre_split_seq),
      .carry_out(carry_out),
      .lanes    (chain_lanes),
      .keep     (chain_keep),
      .msg_start(chain_start),
      .msg_end  (chain_end),
      .end_type (chain_end_type),
      .err_found(chain_err),
      .seq_end  (chain_seq_end),
      .any_end  (chain_any_end),
      .app_rec  (chain_app_rec),
      .ses_count(chain_ses_count),
      .rec      (chain_rec)
  );

  always_ff @(posedge clk) begin
    if (pre_q.valid) begin
      carry_q <= carry_out;
    end
  end

  // ---- Segment summary -------------------------------------------------------
  // A session whose state holds a committed framing error is dead: its
  // segments produce no transfers, records or commit until it is cleared.

  logic       dead_q;
  logic       nofit_q;
  logic       frame_err_q;
  logic       activity_q;
  logic [7:0] seq_count_q;
  logic       emitted_q;

  logic       dead;
  logic       nofit;
  logic       frame_err;
  logic       activity;
  logic [7:0] seq_count;
  logic       emitted;
  logic       app_room;
  logic [3:0] ses_free;
  logic       app_push;
  logic       ses_push;
  logic       no_room;

  // Backstop: records that find no room kill their segment. The room rule of
  // gy_tcprx keeps this from happening, which the checker asserts.
  assign no_room = (chain_app_rec && !app_room) || (4'(chain_ses_count) > ses_free);

  always_comb begin
    dead      = dead_q;
    nofit     = nofit_q;
    frame_err = frame_err_q;
    activity  = activity_q;
    seq_count = seq_count_q;
    ses_seen  = ses_seen_q;
    emitted   = emitted_q;
    if (pre_q.valid) begin
      if (pre_q.first) begin
        dead      = state_cur.err;
        nofit     = 1'b0;
        frame_err = 1'b0;
        activity  = 1'b0;
        seq_count = '0;
        ses_seen  = '0;
        emitted   = 1'b0;
      end
      nofit     = nofit || no_room;
      frame_err = frame_err || chain_err;
      activity  = activity || chain_any_end;
      seq_count = seq_count + 8'(chain_seq_end);
      ses_seen  = ses_seen + GY_FR_SES_SEG_W'(chain_ses_count);
    end
  end

  assign app_push = chain_app_rec && !nofit;
  assign ses_push = (chain_ses_count != 2'd0) && !nofit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_q      <= 1'b0;
      nofit_q     <= 1'b0;
      frame_err_q <= 1'b0;
      activity_q  <= 1'b0;
      seq_count_q <= '0;
      ses_seen_q  <= '0;
    end else if (pre_q.valid) begin
      dead_q      <= dead;
      nofit_q     <= nofit;
      frame_err_q <= frame_err;
      activity_q  <= activity;
      seq_count_q <= seq_count;
      ses_seen_q  <= ses_seen;
    end
  end

  // ---- Outcome ---------------------------------------------------------------

  logic commit;
  logic report;

  assign commit = verdict_good && !nofit && !cancel;
  assign report = close && !dead;

  // ---- Stream output ---------------------------------------------------------
  // The mark rides the last data transfer when the outcome is known in its
  // deframe cycle, otherwise it follows alone on a null transfer. A transfer
  // whose lanes all hold duplicates is sent with TKEEP zero.

  logic data_emit;
  logic null_emit;
  logic emit;

  assign data_emit = pre_q.valid && !dead && ((chain_lanes != '0) || (pre_q.last && close));
  assign null_emit = !pre_q.valid && report;
  assign emit      = data_emit || null_emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_q <= 1'b0;
    end else if (pre_q.valid || emit) begin
      emitted_q <= emitted || emit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_tvalid <= 1'b0;
      dec_tlast  <= 1'b0;
    end else begin
      dec_tvalid <= emit;
      dec_tlast  <= emit && report;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      dec_tdata           <= pre_q.data;
      dec_tkeep           <= data_emit ? chain_keep : '0;
      dec_tuser.session   <= seg_session_q;
      dec_tuser.seg_first <= !emitted;
      dec_tuser.cut       <= !emitted && seg_cut;
      dec_tuser.msg_start <= data_emit ? chain_start : '0;
      dec_tuser.msg_end   <= data_emit ? chain_end : '0;
      dec_tuser.end_type  <= data_emit ? chain_end_type : '0;
      dec_tuser.commit    <= report && commit;
      dec_tuser.kill      <= report && !commit;
      dec_tuser.drained   <= seg_drained_q;
      dec_tuser.frame_err <= frame_err;
      dec_tuser.ts        <= seg_drained_q ? '0 : hdr_ts_q;
    end
  end

  // ---- Commit summary --------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_session_commit <= '0;
    end else begin
      frame_session_commit.valid     <= report && commit;
      frame_session_commit.session   <= seg_session_q;
      frame_session_commit.activity  <= activity;
      frame_session_commit.seq_count <= seq_count;
      frame_session_commit.frame_err <= frame_err;
    end
  end

  // ---- Close pipeline --------------------------------------------------------
  // The last records are written one cycle after the last deframe cycle, so
  // the FIFOs are committed or rolled back and the state written back two
  // cycles after the close. A clear of the session in those cycles leaves the
  // session cleared, but the state is still written, so its sequenced message
  // count matches the commit summary and a message the segment left open is
  // seen by the clear. The session and carried state are kept from the close,
  // because a drained run can be followed by the next segment's first beat
  // in its close cycle.

  gy_sess_t     wb_session_q1;
  gy_sess_t     wb_session_q2;
  gy_fr_carry_t wb_carry_q1;
  gy_fr_carry_t wb_carry_q2;
  logic         clear_wb1;
  logic         clear_wb2;

  assign clear_wb1 = tcprx_frame_clear_valid && (tcprx_frame_clear_session == wb_session_q1);
  assign clear_wb2 = tcprx_frame_clear_valid && (tcprx_frame_clear_session == wb_session_q2);

  logic close_q1;
  logic close_q2;
  logic commit_q1;
  logic commit_q2;
  logic live_q1;
  logic live_q2;
  logic drop_q1;
  logic drop_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q1  <= 1'b0;
      close_q2  <= 1'b0;
      commit_q1 <= 1'b0;
      commit_q2 <= 1'b0;
      live_q1   <= 1'b0;
      live_q2   <= 1'b0;
      drop_q1   <= 1'b0;
      drop_q2   <= 1'b0;
    end else begin
      close_q1  <= close;
      close_q2  <= close_q1;
      commit_q1 <= close && commit;
      commit_q2 <= commit_q1;
      live_q1   <= report;
      live_q2   <= live_q1;
      drop_q1   <= close && clear_open;
      drop_q2   <= close_q1 && (drop_q1 || clear_wb1);
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      wb_session_q1 <= seg_session_q;
      wb_carry_q1   <= beat_last ? carry_out : carry_q;
    end
    if (close_q1) begin
      wb_session_q2 <= wb_session_q1;
      wb_carry_q2   <= wb_carry_q1;
    end
  end

  logic fifo_commit;
  logic fifo_rollback;
  logic state_write;
  logic writeback;

  assign fifo_commit   = close_q2 && commit_q2;
  assign fifo_rollback = close_q2 && !commit_q2;
  assign state_write   = close_q2 && commit_q2 && live_q2;
  assign writeback     = state_write && !drop_q2 && !clear_wb2;

  // ---- Record stage ----------------------------------------------------------

  localparam int unsigned SesPtrW = $clog2(GY_FR_SES_DEPTH) + 1;

  gy_fr_field_t               field_q;
  logic         [SesPtrW-1:0] ses_count;
  logic         [SesPtrW-1:0] ses_committed;
  logic         [SesPtrW-1:0] ses_wr_ptr_q;
  logic         [SesPtrW-1:0] ses_commit_ptr_q;
  logic         [SesPtrW-1:0] ses_mark_ptr_q;
  logic         [SesPtrW-1:0] ses_pop_ptr_q;
  logic         [        1:0] ses_push_count;

  // Session FIFO pointers are watched by the bound checker
  logic                       unused_ses_ptr;
  assign unused_ses_ptr = ^{ses_count, ses_committed, ses_wr_ptr_q, ses_commit_ptr_q,
                            ses_mark_ptr_q, ses_pop_ptr_q, ses_push_count};

  gy_frame_rec u_rec (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rec_d                  (chain_rec),
      .app_push_d             (app_push),
      .ses_push_d             (ses_push),
      .app_room               (app_room),
      .ses_free               (ses_free),
      .field_rdata            (field_rdata),
      .field_q                (field_q),
      .fifo_commit            (fifo_commit),
      .fifo_rollback          (fifo_rollback),
      .frame_tcprx_room       (frame_tcprx_room),
      .ses_count              (ses_count),
      .ses_committed          (ses_committed),
      .ses_wr_ptr_q           (ses_wr_ptr_q),
      .ses_commit_ptr_q       (ses_commit_ptr_q),
      .ses_mark_ptr_q         (ses_mark_ptr_q),
      .ses_pop_ptr_q          (ses_pop_ptr_q),
      .ses_push_count         (ses_push_count),
      .frame_session_rec_valid(frame_session_rec_valid),
      .frame_session_rec      (frame_session_rec),
      .session_frame_rec_ready(session_frame_rec_ready),
      .frame_ordtab_rec_valid (frame_ordtab_rec_valid),
      .frame_ordtab_rec       (frame_ordtab_rec),
      .ordtab_frame_rec_ready (ordtab_frame_rec_ready)
  );

  // ---- State writes ----------------------------------------------------------
  // The RAMs are swept to the idle state after reset, then written only by the
  // write-back of a committed segment.

  logic             init_q;
  logic [SessW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_q      <= (init_addr_q != SessW'(SESSIONS - 1));
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign frame_init_done = !init_q;

  always_comb begin
    state_we    = 1'b0;
    state_waddr = '0;
    state_wdata = '0;
    field_wdata = '0;
    if (init_q) begin
      state_we    = 1'b1;
      state_waddr = init_addr_q;
    end else if (state_write) begin
      state_we    = 1'b1;
      state_waddr = SessW'(wb_session_q2);
      state_wdata = wb_carry_q2;
      field_wdata = field_q;
    end
  end

  // A clear wins over a write-back of the same session in the same cycle
  for (genvar s = 0; s < SESSIONS; s++) begin : g_cleared
    logic clear_this;

    assign clear_this = tcprx_frame_clear_valid && (SessW'(tcprx_frame_clear_session) == SessW'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cleared_q[s] <= 1'b0;
      end else if (clear_this) begin
        cleared_q[s] <= 1'b1;
      end else if (writeback && (state_waddr == SessW'(s))) begin
        cleared_q[s] <= 1'b0;
      end
    end
  end

endmodule
