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
    input logic       quiet,
    input logic       hdr_pulse,
    input logic [GY_ROOM_APP_W:0] room_app,
    input logic [4:0] room_ses,
    input logic       wr_busy,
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
    output logic         busy_valid,
    output gy_sess_t     busy_session,
    output gy_ooo_end_t  drain_end,
    output logic         drain_end_next,
    output logic         fault
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned AddrW = $clog2(BLOCKS * GY_OOO_WPB);
  localparam int unsigned WpbW = $clog2(GY_OOO_WPB);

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

  always_ff @(posedge clk) begin
    pick_q         <= pick;
    len_session_q  <= pick_q;
    len_from_q     <= rcv_nxt[pick_q];
    len_left_q     <= runs[pick_q][0].fin - rcv_nxt[pick_q];
    need_session_q <= len_session_q;
    need_from_q    <= len_from_q;
    need_discard_q <= len_left_q[GY_SEQ_W-1] || (len_left_q == '0);
    need_len_q     <= (len_left_q[GY_SEQ_W-1:GY_LEN_W] != '0)
                      || (len_left_q[GY_LEN_W-1:0] > GY_LEN_W'(GY_OOO_RUN_MAX))
                      ? GY_LEN_W'(GY_OOO_RUN_MAX) : len_left_q[GY_LEN_W-1:0];
    need_app_q     <= gy_trx_app_need(GY_LEN_W'(GY_OOO_RUN_MAX));
    need_ses_q     <= 4'(GY_TRX_SES_SEG);
    if ((len_left_q[GY_SEQ_W-1:GY_LEN_W] == '0)
        && (len_left_q[GY_LEN_W-1:0] <= GY_LEN_W'(GY_OOO_RUN_MAX))) begin
      need_app_q <= gy_trx_app_need(len_left_q[GY_LEN_W-1:0]);
      need_ses_q <= gy_trx_ses_need(len_left_q[GY_LEN_W-1:0]);
    end
  end

  // The candidate is stale if a reset may have changed it in the last three
  // cycles. Inserts and live commits of the port are older than the quiet
  // time, and the engine's own updates are covered by its hold time.
  assign fresh   = (reset_hist_q == '0) && !reset_valid;
  assign discard = engine_idle && need_valid_q && fresh && quiet && !wr_busy && need_discard_q;
  assign start   = engine_idle && need_valid_q && fresh && quiet && !wr_busy && !need_discard_q
                && !room_app[GY_ROOM_APP_W] && (room_app[GY_ROOM_APP_W-1:0] >= GY_ROOM_APP_W'(need_app_q))
                && !room_ses[4] && (room_ses[3:0] >= need_ses_q);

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
  logic                         emitted_q;
  logic         [          2:0] hold_q;

  // two-word buffer
  logic         [GY_OOO_LANES-1:0][7:0] buf_data_q [2];
  gy_ooo_wnum_t                         buf_wnum_q [2];
  logic         [1:0]                   buf_count_q;
  logic                                 buf_head_q;

  gy_seq_t need_last;

  assign engine_idle = (state_q == DR_IDLE);
  assign need_last   = need_from_q + GY_SEQ_W'(need_len_q) - GY_SEQ_W'(1);

  // ---- Reads -----------------------------------------------------------------
  // A word is read whenever the buffer has room for it, so a refused read
  // costs no transfer.

  logic [1:0] room_words;
  logic       rd_fire;

  assign room_words   = 2'd2 - buf_count_q - 2'(rd_wait_q);
  assign look_session = session_q;
  assign look_win     = rd_wnum_q[GY_OOO_WNUM_W-1:WpbW];
  assign rd_req       = (state_q == DR_RUN) && rd_more_q && (room_words != 2'd0) && !hdr_pulse;
  assign rd_addr      = AddrW'({look_block, rd_wnum_q[WpbW-1:0]});
  assign rd_fire      = rd_req && rd_grant;

  // ---- Emission --------------------------------------------------------------

  logic                  stop_here;
  logic                  reset_here;
  logic                  emit;
  logic                  beat_last;
  logic                  word_done;
  gy_seq_t               group;
  gy_seq_t               next_cur;
  logic [7:0]            beat_keep;
  logic [63:0]           beat_data;
  logic [1:0]            quarter;

  assign stop_here  = hdr_pulse;
  assign reset_here = reset_valid && (reset_session == session_q);
  assign group      = {cur_q[GY_SEQ_W-1:3], 3'b000};
  assign quarter    = cur_q[4:3];
  assign emit       = (state_q == DR_RUN) && (buf_count_q != 2'd0) && !stop_here && !reset_here;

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

  assign beat_last = (next_cur == stop_q);
  assign word_done = emit && ((quarter == 2'd3) || beat_last);

  // ---- Beat register ---------------------------------------------------------

  logic        finish;
  logic        kill_end;
  logic        abort;
  logic  [1:0] end_wait_q;
  gy_ooo_end_t end_q;

  logic         beat_valid_q;
  gy_acc_beat_t beat_q;
  gy_seq_t      beat_end_q;

  // A session reset ends the run with an empty last beat, which the deframer
  // kills because the clear of the session follows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= emit || kill_end;
    end
  end

  always_ff @(posedge clk) begin
    beat_q.valid   <= 1'b0;
    beat_q.session <= session_q;
    beat_q.first   <= !emitted_q;
    beat_q.last    <= beat_last || reset_here;
    beat_q.drained <= 1'b1;
    beat_q.keep    <= reset_here ? '0 : beat_keep;
    beat_q.data    <= beat_data;
    beat_end_q     <= next_cur;
  end

  always_comb begin
    drain_beat       = beat_q;
    drain_beat.valid = beat_valid_q;
  end

  // ---- Run control -----------------------------------------------------------
  // The run ends with its last beat, or with the beat the lane takes in the
  // cycle of a header. RCV.NXT and the runs move two cycles after the lane
  // takes that beat, when the deframer has closed the run.


  assign finish   = (state_q == DR_RUN) && beat_valid_q && (stop_here || beat_q.last);
  assign kill_end = (state_q == DR_RUN) && !finish && reset_here && emitted_q;
  assign abort    = (state_q == DR_RUN) && !finish && (stop_here || reset_here) && !emitted_q;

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
      emitted_q   <= 1'b0;
      hold_q      <= '0;
      buf_count_q <= '0;
      buf_head_q  <= 1'b0;
      end_wait_q  <= '0;
      end_q       <= '0;
    end else begin
      end_q.valid <= 1'b0;
      if (reset_valid && (reset_session == end_q.session)) begin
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
        cur_q     <= next_cur;
        emitted_q <= 1'b1;
      end

      case (state_q)
        DR_IDLE: begin
          emitted_q   <= 1'b0;
          buf_count_q <= '0;
          buf_head_q  <= 1'b0;
          if (start) begin
            state_q   <= DR_RUN;
            session_q <= GY_SESS_W'(need_session_q);
            cur_q     <= need_from_q;
            stop_q    <= need_from_q + GY_SEQ_W'(need_len_q);
            rd_wnum_q <= need_from_q[GY_SEQ_W-1:5];
            rd_last_q <= GY_OOO_WNUM_W'(need_last >> 5);
            rd_more_q <= 1'b1;
          end else if (discard) begin
            state_q            <= DR_HOLD;
            hold_q             <= 3'd5;
            end_wait_q         <= 2'd1;
            end_q.session      <= GY_SESS_W'(need_session_q);
            end_q.rcv_nxt      <= need_from_q;
          end
        end
        DR_RUN: begin
          if (finish) begin
            state_q       <= DR_HOLD;
            hold_q        <= 3'd5;
            end_wait_q    <= 2'd1;
            end_q.session <= session_q;
            end_q.rcv_nxt <= beat_end_q;
          end else if (abort || kill_end) begin
            state_q <= DR_HOLD;
            hold_q  <= 3'd4;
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
      buf_wnum_q[buf_head_q^buf_count_q[0]] <= rd_wnum_q - 1'b1;
    end
  end

  assign drain_end      = end_q;
  assign drain_end_next = (end_wait_q == 2'd1);
  // A run counts as under way once it has sent a beat, and until RCV.NXT has
  // moved over it. A run stopped before its first beat changed nothing.
  assign busy_valid   = ((state_q == DR_RUN) && emitted_q) || (end_wait_q != '0) || end_q.valid;
  assign busy_session = session_q;

  // A header in a cycle that has no beat after the run has sent one would
  // leave the run open. The read-ahead buffer keeps this from happening.
  assign fault = (state_q == DR_RUN) && stop_here && emitted_q && !beat_valid_q
              || (rd_req && !look_hit);

  logic unused_wnum;
  assign unused_wnum = ^{buf_wnum_q[0], buf_wnum_q[1]};

endmodule
