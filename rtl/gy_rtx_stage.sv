// =============================================================================
// gy_rtx_stage.sv : Retransmit re-segmentation and per-port staging
// =============================================================================

module gy_rtx_stage
  import gy_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned WORD_BYTES = GY_RING_WORD_BYTES,
    localparam int unsigned WORD_W     = WORD_BYTES * 8,
    localparam int unsigned OFF_W      = $clog2(WORD_BYTES),
    localparam int unsigned RING_WORDS = GY_RING_BYTES / GY_RING_WORD_BYTES,
    localparam int unsigned WORD_IDX_W = $clog2(RING_WORDS),
    localparam int unsigned ADDR_W     = SESS_IDX_W + WORD_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // ---- Commands --------------------------------------------------------------
    input  logic                        cmd_push,
    input  gy_rtx_cmd_t                 cmd,
    output logic                        cmd_full,
    input  gy_sess_hot_t [SESSIONS-1:0] session_hot,
    input  gy_rtx_free_t                session_rtx_free,
    output gy_sess_t                    stage_session,
    input  logic                        stage_tagged,
    input  logic                        stage_busy,

    // ---- RAM arbiter -----------------------------------------------------------
    output logic              stage_arb_req,
    output logic [ADDR_W-1:0] stage_arb_addr,
    input  logic              arb_stage_grant,
    input  logic [WORD_W-1:0] ram_rdata,

    // ---- Scheduler and assembler -----------------------------------------------
    output gy_rtx_stage_t        rtx_txsched_stage,
    input  logic                 txsched_rtx_grant,
    input  logic                 txsched_rtx_discard,
    input  gy_tx_commit_t        txspec_commit,
    input  logic          [ 4:0] txspec_rtx_rd_addr,
    output logic          [63:0] rtx_txspec_rd_data,
    output logic                 stage_held
);

  localparam int unsigned BEATS = (GY_RTX_PAY_UNTAGGED + 7) / 8;
  localparam int unsigned CHUNK_BEATS = WORD_BYTES / 8;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned CMD_W = $bits(gy_rtx_cmd_t);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PLAN,
    ST_TRIM,
    ST_SIZE,
    ST_READ,
    ST_STAGED,
    ST_HELD,
    ST_DRAIN
  } state_e;

  // ---- Command queue ---------------------------------------------------------
  logic                    cmd_empty;
  logic                    cmd_pop;
  logic        [      2:0] cmd_count;
  logic        [      2:0] cmd_committed;
  gy_rtx_cmd_t             cmd_head;
  logic        [CMD_W-1:0] cmd_head_bits;

  gy_fifo #(
      .WIDTH (CMD_W),
      .DEPTH (4),
      .COMMIT(1'b0)
  ) u_cmd_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (cmd_push),
      .push_data      (cmd),
      .full           (cmd_full),
      .pop            (cmd_pop),
      .pop_data       (cmd_head_bits),
      .empty          (cmd_empty),
      .count          (cmd_count),
      .committed_count(cmd_committed),
      .mark           (1'b0),
      .rollback       (1'b0),
      .commit         (1'b0)
  );

  assign cmd_head = gy_rtx_cmd_t'(cmd_head_bits);

  // ---- Control state ---------------------------------------------------------
  state_e                        state_q;
  state_e                        state_d;
  gy_sess_t                      session_q;
  gy_seq_t                       next_q;
  gy_seq_t                       stop_q;
  gy_seq_t                       una_q;
  gy_seq_t                       nxt_q;
  gy_seq_t                       send_limit_q;
  logic                          open_q;
  logic                          tagged_q;
  gy_seq_t                       start_q;
  gy_seq_t                       limit_q;
  gy_seq_t                       rem_q;
  logic                          go_q;
  gy_seq_t                       seg_start_q;
  gy_seq_t                       seg_end_q;
  logic         [     LEN_W-1:0] seg_len_q;
  logic         [     CNT_W-1:0] words_q;
  logic         [     CNT_W-1:0] issued_q;
  logic         [     CNT_W-1:0] returned_q;
  logic                          flushed_q;
  logic                          sum_done_q;
  logic                          free_hit_q;
  gy_seq_t                       free_una_q;

  gy_sess_hot_t                  hot;
  logic                          rtx_commit;
  logic                          load_go;
  logic         [     LEN_W-1:0] seg_max;
  logic         [     LEN_W-1:0] size_len;
  logic         [       LEN_W:0] size_span;
  logic         [SESS_IDX_W-1:0] session_idx;

  assign session_idx   = session_q[SESS_IDX_W-1:0];
  assign hot           = session_hot[session_idx];
  assign stage_session = session_q;
  assign rtx_commit    = txspec_commit.valid && (txspec_commit.kind == GY_TXK_RTX);
  assign load_go       = (state_q == ST_LOAD) && !stage_busy;
  assign cmd_pop       = (state_q == ST_IDLE) && !cmd_empty;

  // A retransmission commits in step 8 of its frame while the assembler still
  // reads the buffer, one beat per cycle with a rising address. The buffer is
  // kept until the address has passed the segment's last beat, because the
  // next segment is staged into the same flops.
  logic [CNT_W:0] seg_beats;
  logic           read_done;

  assign seg_beats = (CNT_W + 1)'((9'(seg_len_q) + 9'd7) >> 3);
  assign read_done = ((CNT_W + 1)'(txspec_rtx_rd_addr) >= seg_beats);

  // Segment length and the number of ring words it touches
  assign seg_max   = tagged_q ? LEN_W'(GY_RTX_PAY_TAGGED) : LEN_W'(GY_RTX_PAY_UNTAGGED);
  assign size_len  = (rem_q > gy_seq_t'(seg_max)) ? seg_max : rem_q[LEN_W-1:0];
  assign size_span = (LEN_W + 1)'(start_q[OFF_W-1:0]) + (LEN_W + 1)'(size_len) - 1'b1;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE:  if (cmd_pop) state_d = ST_LOAD;
      ST_LOAD:  if (load_go) state_d = ST_PLAN;
      ST_PLAN:  state_d = ST_TRIM;
      ST_TRIM:  state_d = ST_SIZE;
      ST_SIZE:  state_d = go_q ? ST_READ : ST_IDLE;
      ST_READ:  if (sum_done_q) state_d = ST_STAGED;
      ST_STAGED: begin
        if (txsched_rtx_grant) begin
          state_d = ST_HELD;
        end else if (txsched_rtx_discard) begin
          state_d = ST_LOAD;
        end
      end
      ST_HELD: begin
        if (rtx_commit) begin
          state_d = read_done ? ST_LOAD : ST_DRAIN;
        end
      end
      ST_DRAIN: if (read_done) state_d = ST_LOAD;
      default:  state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= '0;
      stop_q    <= '0;
    end else if (cmd_pop) begin
      session_q <= cmd_head.session;
      stop_q    <= cmd_head.stop;
    end
  end

  // ---- Resume point ----------------------------------------------------------
  // next_q is the lowest sequence not yet sent again or acknowledged. A free
  // of the active session moves it forward one cycle after the pulse.
  gy_seq_t next_base;
  logic    next_load;
  logic    end_ahead;

  assign end_ahead = $signed(seg_end_q - next_q) > 0;

  always_comb begin
    next_base = next_q;
    next_load = 1'b0;
    if (cmd_pop) begin
      next_base = cmd_head.start;
      next_load = 1'b1;
    end else if ((state_q == ST_SIZE) && go_q) begin
      next_base = start_q;
      next_load = 1'b1;
    end else if ((state_q == ST_HELD) && rtx_commit && txspec_commit.commit && end_ahead) begin
      next_base = seg_end_q;
      next_load = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_hit_q <= 1'b0;
      free_una_q <= '0;
    end else begin
      free_hit_q <= session_rtx_free.valid && (session_rtx_free.session == session_q)
                  && (state_q != ST_IDLE) && !cmd_pop;
      free_una_q <= session_rtx_free.snd_una;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (free_hit_q && !next_load && ($signed(free_una_q - next_q) > 0)) begin
      next_q <= free_una_q;
    end else if (next_load) begin
      next_q <= next_base;
    end
  end

  // ---- Planning --------------------------------------------------------------
  // Load samples SND.UNA, SND.NXT and the send limit once no append of the
  // session is pending, plan clips the range to [SND.UNA, min(SND.NXT, send
  // limit)), trim takes the remainder and size cuts one segment from it. The
  // scheduler discards a cut past the send limit and the stage loads again,
  // so the range is clipped to the limit to avoid cutting the same segment
  // until the window opens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      una_q        <= '0;
      nxt_q        <= '0;
      send_limit_q <= '0;
      open_q       <= 1'b0;
      tagged_q     <= 1'b0;
    end else if (load_go) begin
      una_q <= hot.snd_una;
      nxt_q <= hot.snd_nxt;
      send_limit_q <= hot.send_limit;
      tagged_q <= stage_tagged;
      open_q <= (hot.tcp_state == GY_TCP_ESTABLISHED) || (hot.tcp_state == GY_TCP_FIN_WAIT_1)
              || (hot.tcp_state == GY_TCP_CLOSING) || (hot.tcp_state == GY_TCP_CLOSE_WAIT)
              || (hot.tcp_state == GY_TCP_LAST_ACK);
    end
  end

  // Smallest of stop, SND.NXT and the send limit, by three compares in parallel
  logic    stop_below_nxt;
  logic    stop_below_send;
  logic    nxt_below_send;
  gy_seq_t plan_limit;

  assign stop_below_nxt  = $signed(stop_q - nxt_q) < 0;
  assign stop_below_send = $signed(stop_q - send_limit_q) < 0;
  assign nxt_below_send  = $signed(nxt_q - send_limit_q) < 0;

  always_comb begin
    if (stop_below_nxt && stop_below_send) begin
      plan_limit = stop_q;
    end else if (!stop_below_nxt && nxt_below_send) begin
      plan_limit = nxt_q;
    end else begin
      plan_limit = send_limit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      limit_q <= '0;
    end else if (state_q == ST_PLAN) begin
      start_q <= ($signed(next_q - una_q) > 0) ? next_q : una_q;
      limit_q <= plan_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q <= '0;
      go_q  <= 1'b0;
    end else if (state_q == ST_TRIM) begin
      rem_q <= limit_q - start_q;
      go_q <= open_q && ($signed(
          limit_q - start_q
      ) > 0) && ((limit_q - start_q) <= gy_seq_t'(GY_RING_LIMIT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_start_q <= '0;
      seg_end_q   <= '0;
      seg_len_q   <= '0;
      words_q     <= '0;
    end else if ((state_q == ST_SIZE) && go_q) begin
      seg_start_q <= start_q;
      seg_end_q   <= start_q + gy_seq_t'(size_len);
      seg_len_q   <= size_len;
      words_q     <= CNT_W'(size_span[LEN_W:OFF_W]) + 1'b1;
    end
  end

  // ---- Ring reads ------------------------------------------------------------
  logic [WORD_IDX_W-1:0] read_word;
  logic                  read_return_q;

  assign read_word      = seg_start_q[OFF_W+:WORD_IDX_W] + WORD_IDX_W'(issued_q);
  assign stage_arb_req  = (state_q == ST_READ) && (issued_q != words_q);
  assign stage_arb_addr = {session_idx, read_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if ((state_q == ST_SIZE) && go_q) begin
      issued_q <= '0;
    end else if (arb_stage_grant) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_return_q <= 1'b0;
    end else begin
      read_return_q <= arb_stage_grant;
    end
  end

  // ---- Capture ---------------------------------------------------------------
  // Word k and word k+1 give aligned chunk k. One zero word follows the last
  // ring word so that the final chunk is emitted.
  logic              flush;
  logic              c0_valid_q;
  logic [ CNT_W-1:0] c0_index_q;
  logic [WORD_W-1:0] c0_word_q;
  logic [WORD_W-1:0] c0_prev_q;

  assign flush = (state_q == ST_READ) && (returned_q == words_q) && !flushed_q && !read_return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_q <= '0;
      flushed_q  <= 1'b0;
    end else if ((state_q == ST_SIZE) && go_q) begin
      returned_q <= '0;
      flushed_q  <= 1'b0;
    end else if (read_return_q) begin
      returned_q <= returned_q + 1'b1;
    end else if (flush) begin
      flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
      c0_index_q <= '0;
    end else begin
      c0_valid_q <= read_return_q || flush;
      c0_index_q <= returned_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_return_q || flush) begin
      c0_word_q <= read_return_q ? ram_rdata : '0;
    end
    if (c0_valid_q) begin
      c0_prev_q <= c0_word_q;
    end
  end

  // ---- Align -----------------------------------------------------------------
  logic                         c1_valid_q;
  logic                         c1_last_q;
  logic        [     CNT_W-1:0] c1_index_q;
  logic        [    WORD_W-1:0] c1_chunk_q;
  logic        [     CNT_W-1:0] chunk_index;
  logic        [  2*WORD_W-1:0] pair;
  logic        [    WORD_W-1:0] aligned;
  logic signed [     LEN_W+1:0] chunk_room;
  logic        [WORD_BYTES-1:0] chunk_keep;
  logic        [    WORD_W-1:0] chunk_masked;

  assign chunk_index = c0_index_q - 1'b1;
  assign pair        = {c0_word_q, c0_prev_q};
  assign aligned     = WORD_W'(pair >> {seg_start_q[OFF_W-1:0], 3'b000});
  assign chunk_room  = $signed({2'b00, seg_len_q}) - $signed({1'b0, chunk_index, 5'b00000});

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      chunk_keep[b]        = (chunk_room > $signed((LEN_W + 2)'(b)));
      chunk_masked[8*b+:8] = chunk_keep[b] ? aligned[8*b+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
      c1_index_q <= '0;
    end else begin
      c1_valid_q <= c0_valid_q && (c0_index_q != '0);
      c1_last_q  <= c0_valid_q && (c0_index_q == words_q);
      c1_index_q <= chunk_index;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_valid_q) begin
      c1_chunk_q <= chunk_masked;
    end
  end

  // ---- Buffer and partial sums -----------------------------------------------
  logic [63:0] buffer_q   [BEATS];
  logic        c2_valid_q;
  logic        c2_last_q;
  logic [17:0] c2_part_q  [    4];
  logic [17:0] part       [    4];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      part[k] = '0;
      for (int w = 0; w < 4; w++) begin
        part[k] = part[k] + 18'({c1_chunk_q[8*(8*k+2*w)+:8], c1_chunk_q[8*(8*k+2*w+1)+:8]});
      end
    end
  end

  // Beats past the last chunk are cleared, so every byte past the segment
  // reads as zero.
  always_ff @(posedge clk) begin
    for (int i = 0; i < BEATS; i++) begin
      if (c1_valid_q && ((i / CHUNK_BEATS) == int'(c1_index_q))) begin
        buffer_q[i] <= c1_chunk_q[64*(i%CHUNK_BEATS)+:64];
      end else if (c1_valid_q && c1_last_q && ((i / CHUNK_BEATS) > int'(c1_index_q))) begin
        buffer_q[i] <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
      c2_last_q  <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
      c2_last_q  <= c1_valid_q && c1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_q) begin
      c2_part_q <= part;
    end
  end

  // ---- Payload sum -----------------------------------------------------------
  // The sum is the ones-complement sum of the payload as big-endian 16-bit
  // words, an odd last byte padded with zero, folded but not complemented.
  logic [23:0] acc_q;
  logic [16:0] fold_once;
  logic [15:0] fold_twice;
  logic [15:0] pay_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if ((state_q == ST_SIZE) && go_q) begin
      acc_q <= '0;
    end else if (c2_valid_q) begin
      acc_q <= acc_q + 24'(c2_part_q[0]) + 24'(c2_part_q[1]) + 24'(c2_part_q[2])
             + 24'(c2_part_q[3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_done_q <= 1'b0;
    end else begin
      sum_done_q <= c2_valid_q && c2_last_q;
    end
  end

  assign fold_once  = 17'(acc_q[15:0]) + 17'(acc_q[23:16]);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_sum_q <= '0;
    end else if (sum_done_q) begin
      pay_sum_q <= fold_twice;
    end
  end

  // ---- Outputs ---------------------------------------------------------------
  assign rtx_txsched_stage.valid   = (state_q == ST_STAGED);
  assign rtx_txsched_stage.session = session_q;
  assign rtx_txsched_stage.seq     = seg_start_q;
  assign rtx_txsched_stage.len     = GY_LEN_W'(seg_len_q);
  assign rtx_txsched_stage.pay_sum = pay_sum_q;
  assign stage_held                = (state_q == ST_HELD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_txspec_rd_data <= '0;
    end else if (32'(txspec_rtx_rd_addr) < BEATS) begin
      rtx_txspec_rd_data <= buffer_q[txspec_rtx_rd_addr];
    end else begin
      rtx_txspec_rd_data <= '0;
    end
  end

  logic unused_stage;
  assign unused_stage = ^{hot, txspec_commit, cmd_head.valid, cmd_count, cmd_committed,
                          size_span[OFF_W-1:0]};

endmodule
