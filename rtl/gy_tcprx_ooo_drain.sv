// =============================================================================
// gy_tcprx_ooo_drain.sv : Drain of held runs into the deframer of one port
// =============================================================================

module gy_tcprx_ooo_drain
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS,
    parameter int unsigned BLOCKS   = 64
) (
    input logic clk,
    input logic rst_n,

    // sessions of this port whose first run starts at or below RCV.NXT
    input logic         [SESSIONS-1:0] ready,
    input gy_ooo_runs_t [SESSIONS-1:0] runs,
    input gy_seq_t      [SESSIONS-1:0] rcv_nxt,

    // acceptance lane of the port
    input logic       free,
    input logic       quiet,
    input logic       hdr_pulse,
    input logic [GY_ROOM_APP_W:0] room_app,
    input logic [4:0] room_ses,
    input logic       wr_busy,
    input logic       merge_done,
    input logic       reset_valid,
    input gy_sess_t   reset_session,

    // block lookup
    output gy_sess_t                    look_session,
    output gy_ooo_win_t                 look_win,
    input  logic                        look_hit,
    input  logic [$clog2(BLOCKS)-1:0]   look_block,

    // store read port
    output logic                                          rd_req,
    output logic [$clog2(BLOCKS*GY_OOO_WPB)-1:0]          rd_addr,
    input  logic                                          rd_grant,
    input  logic [GY_OOO_LANES-1:0][7:0]                  rd_data,

    output gy_acc_beat_t drain_beat,
    output logic         seg_open,
    output gy_sess_t     seg_session,
    output logic         busy_valid,
    output gy_sess_t     busy_session,
    output gy_ooo_end_t  drain_end,
    output logic         drain_end_next,
    output logic         fault
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned AddrW = $clog2(BLOCKS * GY_OOO_WPB);
  localparam int unsigned WpbW = $clog2(GY_OOO_WPB);
  localparam int unsigned CountW = $clog2(GY_OOO_SEG_BEATS);

  // Cycles from the end of a drained segment F to the first selection of the
  // next one, after a header cut and after an end the engine chose, and to
  // the selection of a last transfer. The last waits 8, not 9, because runts
  // with a complete TCP header put headers 9 cycles apart, and a wait of 9
  // would never end the run under them.
  localparam int unsigned WaitHdr = 3;
  localparam int unsigned WaitEnd = 9;
  localparam int unsigned WaitLast = 8;
  localparam int unsigned SinceW = 4;

  // ---- Candidate pipeline ----------------------------------------------------
  // The lowest ready session is picked every cycle, its run length and record
  // need follow over two more stages, and a drain starts from the last stage.

  logic             pick_valid_q;
  logic [SessW-1:0] pick_q;
  logic [SessW-1:0] pick;
  logic             pick_any;

  always_comb begin
    pick_any = 1'b0;
    pick     = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (ready[s]) begin
        pick_any = 1'b1;
        pick     = SessW'(s);
      end
    end
  end

  logic    len_valid_q;
  logic    [SessW-1:0] len_session_q;
  gy_seq_t len_from_q;
  gy_seq_t len_left_q;

  logic    need_valid_q;
  logic    [SessW-1:0] need_session_q;
  gy_seq_t need_from_q;
  gy_len_t need_len_q;
  logic    need_discard_q;
  logic [7:0] need_app_q;
  logic [3:0] need_ses_q;

  logic [2:0] reset_hist_q;
  logic       start;
  logic       discard;
  logic       engine_idle;
  logic       fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      len_valid_q  <= 1'b0;
      need_valid_q <= 1'b0;
      reset_hist_q <= '0;
    end else begin
      pick_valid_q <= pick_any;
      len_valid_q  <= pick_valid_q;
      need_valid_q <= len_valid_q;
      reset_hist_q <= {reset_hist_q[1:0], reset_valid};
    end
  end

  // Run limit: up to the end of the transfer that holds the run's 1,460th
  // byte, 1,460 to 1,467 bytes by the start lane
  gy_len_t len_limit;
  logic    len_long;
  logic    len_seg_long;

  assign len_limit    = GY_LEN_W'(GY_OOO_RUN_MAX) + GY_LEN_W'(3'(3'd4 - len_from_q[2:0]));
  assign len_long     = (len_left_q[GY_SEQ_W-1:GY_LEN_W] != '0)
                     || (len_left_q[GY_LEN_W-1:0] > len_limit);
  assign len_seg_long = (len_left_q[GY_SEQ_W-1:GY_LEN_W] != '0)
                     || (len_left_q[GY_LEN_W-1:0] > GY_LEN_W'(GY_OOO_SEG_MAX));

  always_ff @(posedge clk) begin
    pick_q         <= pick;
    len_session_q  <= pick_q;
    len_from_q     <= rcv_nxt[pick_q];
    len_left_q     <= runs[pick_q][0].fin - rcv_nxt[pick_q];
    need_session_q <= len_session_q;
    need_from_q    <= len_from_q;
    need_discard_q <= len_left_q[GY_SEQ_W-1] || (len_left_q == '0);
    need_len_q     <= len_long ? len_limit : len_left_q[GY_LEN_W-1:0];
    need_app_q     <= gy_trx_app_need(GY_LEN_W'(GY_OOO_SEG_MAX));
    need_ses_q     <= gy_trx_ses_need(GY_LEN_W'(GY_OOO_SEG_MAX));
    if (!len_seg_long) begin
      need_app_q <= gy_trx_app_need(len_left_q[GY_LEN_W-1:0]);
      need_ses_q <= gy_trx_ses_need(len_left_q[GY_LEN_W-1:0]);
    end
  end

  // The candidate is stale if a reset may have changed it in the last three
  // cycles. Inserts and live commits of the port are older than the quiet
  // time, and the engine's own updates are covered by its hold time.
  logic room_start;

  assign fresh      = (reset_hist_q == '0) && !reset_valid;
  assign room_start = !room_app[GY_ROOM_APP_W]
                   && (room_app[GY_ROOM_APP_W-1:0] >= GY_ROOM_APP_W'(need_app_q))
                   && !room_ses[4] && (room_ses[3:0] >= need_ses_q);
  // A discard reads the runs for its end in the next cycle, on the read port
  // that the check after a merge of the port uses in that cycle. The first
  // quiet cycle is the one in which the merge of the last verdict lands, so
  // a discard waits out a merge cycle.
  assign discard    = engine_idle && need_valid_q && fresh && quiet && !wr_busy && !merge_done
                   && need_discard_q;
  assign start      = engine_idle && need_valid_q && fresh && quiet && !wr_busy && !need_discard_q
                   && room_start;

  // ---- Run state -------------------------------------------------------------

  typedef enum logic [1:0] {
    DR_IDLE,
    DR_RUN,
    DR_HOLD
  } dr_state_e;

  dr_state_e                    state_q;
  gy_sess_t                     session_q;
  gy_seq_t                      cur_q;
  gy_seq_t                      stop_q;
  gy_ooo_wnum_t                 rd_wnum_q;
  gy_ooo_wnum_t                 rd_last_q;
  logic                         rd_more_q;
  logic                         rd_wait_q;
  logic         [          2:0] hold_q;
  logic         [          7:0] run_app_q;
  logic         [          3:0] run_ses_q;

  // drained segment
  logic                         open_q;
  logic         [   CountW-1:0] count_q;
  logic         [   SinceW-1:0] since_q;
  logic                         after_hdr_q;

  // two-word buffer
  logic         [GY_OOO_LANES-1:0][7:0] buf_data_q [2];
  logic         [1:0]                   buf_count_q;
  logic                                 buf_head_q;

  gy_seq_t need_last;

  assign engine_idle = (state_q == DR_IDLE);
  assign need_last   = need_from_q + GY_SEQ_W'(need_len_q) - GY_SEQ_W'(1);

  // ---- Reads -----------------------------------------------------------------
  // A word is read in a free cycle whenever the buffer has room for it, so a
  // refused read costs no transfer and no read meets a live segment.

  logic [1:0] room_words;
  logic       rd_fire;

  assign room_words   = 2'd2 - buf_count_q - 2'(rd_wait_q);
  assign look_session = session_q;
  assign look_win     = rd_wnum_q[GY_OOO_WNUM_W-1:WpbW];
  assign rd_req       = (state_q == DR_RUN) && rd_more_q && (room_words != 2'd0) && free;
  assign rd_addr      = AddrW'({look_block, rd_wnum_q[WpbW-1:0]});
  assign rd_fire      = rd_req && rd_grant;

  // ---- Selection -------------------------------------------------------------

  logic                  reset_here;
  logic                  emit;
  logic                  run_last;
  logic                  seg_last;
  logic                  room_seg;
  logic                  wait_first;
  logic                  wait_last;
  logic                  word_done;
  logic                  hdr_cut;
  gy_seq_t               group;
  gy_seq_t               next_cur;
  logic [7:0]            beat_keep;
  logic [63:0]           beat_data;
  logic [1:0]            quarter;

  assign reset_here = reset_valid && (reset_session == session_q);
  assign group      = {cur_q[GY_SEQ_W-1:3], 3'b000};
  assign quarter    = cur_q[4:3];

  always_comb begin
    gy_seq_t group_end;
    gy_seq_t past;
    group_end = group + GY_SEQ_W'(8);
    past      = stop_q - group_end;
    next_cur  = !past[GY_SEQ_W-1] ? group_end : stop_q;
    for (int j = 0; j < 8; j++) begin
      gy_seq_t at;
      gy_seq_t left;
      at           = group + GY_SEQ_W'(j);
      left         = stop_q - at;
      beat_keep[j] = ((at - cur_q) < GY_SEQ_W'(8)) && (left != '0) && !left[GY_SEQ_W-1];
    end
    beat_data = buf_data_q[buf_head_q][8*quarter+:8];
  end

  // The first transfer of a segment waits for the spacing to the last
  // segment end and for record room. The last of a segment that the engine
  // ends itself waits for a quiet cycle and the full spacing, so the end's
  // run write and the next live frame stay apart.
  assign run_last   = (next_cur == stop_q);
  assign seg_last   = run_last || (count_q == CountW'(GY_OOO_SEG_BEATS - 1));
  assign room_seg   = !room_app[GY_ROOM_APP_W]
                   && (room_app[GY_ROOM_APP_W-1:0] >= GY_ROOM_APP_W'(run_app_q))
                   && !room_ses[4] && (room_ses[3:0] >= run_ses_q);
  assign wait_first = open_q
                   || ((since_q >= SinceW'(after_hdr_q ? WaitHdr : WaitEnd)) && room_seg);
  assign wait_last  = !seg_last || (quiet && (since_q >= SinceW'(WaitLast)));
  assign emit       = (state_q == DR_RUN) && (buf_count_q != 2'd0) && free && !reset_here
                   && wait_first && wait_last;
  assign word_done  = emit && ((quarter == 2'd3) || run_last);

  // A header ends the open segment with the transfer the lane takes in its
  // cycle, or with an empty one that the lane makes
  assign hdr_cut    = (state_q == DR_RUN) && hdr_pulse && open_q;

  // ---- Beat register ---------------------------------------------------------

  logic        kill_end;
  logic  [1:0] end_wait_q;
  gy_ooo_end_t end_q;
  logic        end_cancel;

  logic         beat_valid_q;
  gy_acc_beat_t beat_q;

  // A session reset with a segment open and no last transfer selected ends
  // the segment with an empty last beat, which the deframer kills because
  // the clear of the session follows it. A header in the same cycle closes
  // the segment in the lane instead.
  assign kill_end = (state_q == DR_RUN) && reset_here && open_q && !hdr_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= emit || kill_end;
    end
  end

  always_ff @(posedge clk) begin
    if (emit || kill_end) begin
      beat_q.valid   <= 1'b0;
      beat_q.session <= session_q;
      beat_q.first   <= !open_q;
      beat_q.last    <= seg_last || kill_end;
      beat_q.drained <= 1'b1;
      beat_q.keep    <= kill_end ? '0 : beat_keep;
      beat_q.data    <= beat_data;
    end
  end

  always_comb begin
    drain_beat       = beat_q;
    drain_beat.valid = beat_valid_q;
  end

  // ---- Run control -----------------------------------------------------------
  // The end is set up in the cycle e that selects the last transfer. The
  // runs are formed in e + 2 and RCV.NXT, the runs and the ACK request are
  // written in e + 3, when the deframer has closed the final segment. A
  // reset of the session in e + 1 to e + 3 cancels the end.

  assign end_cancel = reset_valid && (reset_session == end_q.session);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= DR_IDLE;
      session_q   <= '0;
      cur_q       <= '0;
      stop_q      <= '0;
      rd_wnum_q   <= '0;
      rd_last_q   <= '0;
      rd_more_q   <= 1'b0;
      rd_wait_q   <= 1'b0;
      hold_q      <= '0;
      run_app_q   <= '0;
      run_ses_q   <= '0;
      open_q      <= 1'b0;
      count_q     <= '0;
      since_q     <= '0;
      after_hdr_q <= 1'b0;
      buf_count_q <= '0;
      buf_head_q  <= 1'b0;
      end_wait_q  <= '0;
      end_q       <= '0;
    end else begin
      end_q.valid <= 1'b0;
      if (end_cancel) begin
        end_wait_q <= '0;
      end else if (end_wait_q != '0) begin
        end_wait_q  <= end_wait_q - 1'b1;
        end_q.valid <= (end_wait_q == 2'd1);
      end

      // read data returns one cycle after the grant
      rd_wait_q <= rd_fire;
      if (rd_fire) begin
        rd_wnum_q <= rd_wnum_q + 1'b1;
        rd_more_q <= (rd_wnum_q != rd_last_q);
      end
      buf_count_q <= buf_count_q + 2'(rd_wait_q) - 2'(word_done);
      if (word_done) begin
        buf_head_q <= !buf_head_q;
      end
      if (emit) begin
        cur_q <= next_cur;
      end

      // segment ends and spacing
      if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (emit) begin
        open_q  <= !seg_last;
        count_q <= seg_last ? '0 : count_q + 1'b1;
        if (seg_last) begin
          since_q     <= '0;
          after_hdr_q <= 1'b0;
        end
      end else if (hdr_cut) begin
        open_q      <= 1'b0;
        count_q     <= '0;
        since_q     <= SinceW'(1);
        after_hdr_q <= 1'b1;
      end else if (kill_end) begin
        open_q  <= 1'b0;
        count_q <= '0;
      end

      case (state_q)
        DR_IDLE: begin
          buf_count_q <= '0;
          buf_head_q  <= 1'b0;
          open_q      <= 1'b0;
          count_q     <= '0;
          since_q     <= '1;
          if (start) begin
            state_q   <= DR_RUN;
            session_q <= GY_SESS_W'(need_session_q);
            cur_q     <= need_from_q;
            stop_q    <= need_from_q + GY_SEQ_W'(need_len_q);
            rd_wnum_q <= need_from_q[GY_SEQ_W-1:5];
            rd_last_q <= GY_OOO_WNUM_W'(need_last >> 5);
            rd_more_q <= 1'b1;
            run_app_q <= need_app_q;
            run_ses_q <= need_ses_q;
          end else if (discard) begin
            state_q       <= DR_HOLD;
            hold_q        <= 3'd5;
            end_wait_q    <= 2'd1;
            end_q.session <= GY_SESS_W'(need_session_q);
            end_q.ack     <= 1'b0;
            end_q.rcv_nxt <= need_from_q;
          end
        end
        DR_RUN: begin
          if (emit && run_last) begin
            state_q       <= DR_HOLD;
            hold_q        <= 3'd6;
            end_wait_q    <= 2'd2;
            end_q.session <= session_q;
            end_q.ack     <= 1'b1;
            end_q.rcv_nxt <= next_cur;
          end else if (reset_here) begin
            state_q <= DR_HOLD;
            hold_q  <= 3'd6;
          end
        end
        default: begin
          if (hold_q != '0) begin
            hold_q <= hold_q - 1'b1;
          end else if (!rd_wait_q) begin
            state_q <= DR_IDLE;
          end
        end
      endcase
    end
  end

  // The buffer takes the word read in the cycle before
  always_ff @(posedge clk) begin
    if (rd_wait_q) begin
      buf_data_q[buf_head_q^buf_count_q[0]] <= rd_data;
    end
  end

  always_comb begin
    drain_end       = end_q;
    drain_end.valid = end_q.valid && !end_cancel;
  end

  assign drain_end_next = (end_wait_q == 2'd1) && !end_cancel;
  assign seg_open       = open_q;
  assign seg_session    = session_q;

  // A run counts as under way from the cycle after its start until RCV.NXT
  // has moved over it. A discard delivers nothing and is not under way.
  assign busy_valid   = (state_q == DR_RUN) || (((end_wait_q != '0) || end_q.valid) && end_q.ack);
  assign busy_session = session_q;

  assign fault = rd_req && !look_hit;

endmodule
