// =============================================================================
// gy_rtx_formal.sv : proof harness of the retransmit rings
// =============================================================================

module gy_rtx_formal
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    localparam int unsigned SESSIONS   = 2,
    localparam int unsigned SESS_IDX_W = 1,
    localparam int unsigned MAX_MSG    = 230,
    localparam int unsigned STEP_MIN   = 8
) (
    input logic clk,

    // ---- Assembler choices -----------------------------------------------------
    input logic                  env_start,
    input logic [SESS_IDX_W-1:0] env_session,
    input gy_len_t               env_len,
    input logic                  env_heartbeat,
    input logic                  env_push,
    input logic                  env_decide,
    input logic                  env_go,

    // ---- Scheduler and assembler reads -----------------------------------------
    input logic       env_rtx_grant,
    input logic       env_rtx_discard,
    input logic [4:0] env_rd_addr,

    // ---- Session ---------------------------------------------------------------
    input logic    [SESSIONS-1:0] env_show,
    input logic                   env_ack,
    input logic [SESS_IDX_W-1:0]  env_ack_session,
    input gy_seq_t                env_ack_to,
    input gy_rtx_cmd_t            env_cmd,
    input gy_tpl_wr_t             env_tpl_wr
);

  // ---- Reset -----------------------------------------------------------------
  // Reset is asserted in the first cycle only. The sequence numbers start
  // anywhere, so both the ring offset and the 32-bit sequence number wrap
  // inside the depth of the proof.
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Constants picked by the solver: registers that hold their initial value
  gy_seq_t [SESSIONS-1:0] iss;
  gy_seq_t [SESSIONS-1:0] preload;

  always_ff @(posedge clk) begin
    iss     <= iss;
    preload <= preload;
  end

`ifdef RTX_PRELOAD
  // The read-back proof starts with up to GY_RING_LIMIT bytes of each session
  // committed and appended before reset, in ring flops of any content, and
  // sends no new data. This stands for any history of appends, which the
  // ring proofs check, and brings the staging reads within reach of the depth.
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      assume (preload[s] <= gy_seq_t'(GY_RING_LIMIT));
    end
    assume (!env_start);
  end
`else
  always_comb begin
    assume (preload == '0);
  end
`endif

  // ---- Session model ---------------------------------------------------------
  // SND.NXT moves by the length of each committed new-data frame. SND.UNA moves
  // only by a cumulative ACK, forward and never past the SND.NXT that the
  // session shows. session_hot shows a commit after any delay.
  gy_seq_t      [SESSIONS-1:0] una_q;
  gy_seq_t      [SESSIONS-1:0] nxt_q;
  gy_seq_t      [SESSIONS-1:0] shown_q;
  gy_sess_hot_t [SESSIONS-1:0] hot;
  gy_rtx_free_t                free;
  logic                        ack_valid;

  assign ack_valid = env_ack && ($signed(env_ack_to - una_q[env_ack_session]) > 0)
                  && ($signed(shown_q[env_ack_session] - env_ack_to) >= 0);

  assign free.valid   = ack_valid;
  assign free.session = gy_sess_t'(env_ack_session);
  assign free.snd_una = env_ack_to;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      hot[s]            = '0;
      hot[s].tcp_state  = GY_TCP_ESTABLISHED;
      hot[s].ven_state  = GY_VEN_LIVE;
      hot[s].arm_ok     = 1'b1;
      hot[s].snd_una    = una_q[s];
      hot[s].snd_nxt    = shown_q[s];
      hot[s].send_limit = una_q[s] + gy_seq_t'(GY_RING_LIMIT);
    end
  end

  // ---- Assembler model -------------------------------------------------------
  // One frame at a time on the port. A new-data frame marks the append buffer
  // at its grant, pushes its payload words one per cycle at most and commits
  // or aborts at step 8 or later. A granted retransmission pushes nothing and
  // commits likewise.
  logic                  frame_q;
  logic                  frame_rtx_q;
  logic [SESS_IDX_W-1:0] frame_session_q;
  gy_len_t               frame_len_q;
  gy_txk_e               frame_kind_q;
  logic [           5:0] frame_pushed_q;
  logic [           5:0] frame_age_q;
  logic                  frame_go_q;
  gy_seq_t               frame_rtx_seq_q;
  logic [           5:0] frame_words;

  gy_rtx_stage_t         stage;
  logic                  start_data;
  logic                  rtx_grant;
  logic                  rtx_discard;
  logic                  push;
  logic                  decide;
  logic                  fits;
  gy_tx_commit_t         commit;
  gy_rtx_append_t        append;

  assign frame_words = 6'((12'(frame_len_q) + 12'd7) >> 3);
  assign rtx_grant   = !frame_q && env_rtx_grant && stage.valid;
  assign rtx_discard = !rtx_grant && env_rtx_discard && stage.valid;
  assign start_data  = !frame_q && !rtx_grant && env_start;
  assign push        = frame_q && !frame_rtx_q && env_push && (frame_pushed_q < frame_words);
  assign decide      = frame_q && env_decide && (frame_age_q >= 6'(STEP_MIN))
                    && (frame_rtx_q || (frame_pushed_q == frame_words));

  // Go-deadline check of the send limit, ring term included. The outcome of
  // a frame is drawn at its grant. SND.UNA only grows and no other frame of
  // the session commits meanwhile, so a frame that fits at its grant also
  // fits at its go deadline.
  assign fits = (nxt_q[env_session] + gy_seq_t'(env_len) - una_q[env_session])
             <= gy_seq_t'(GY_RING_LIMIT);

  always_comb begin
    commit         = '0;
    commit.valid   = decide;
    commit.commit  = frame_go_q;
    commit.session = gy_sess_t'(frame_session_q);
    commit.kind    = frame_kind_q;
    commit.seq     = frame_rtx_q ? frame_rtx_seq_q : nxt_q[frame_session_q];
    commit.len     = frame_len_q;
  end

  always_comb begin
    if (rst_n && start_data) begin
      assume ((env_len >= gy_len_t'(1)) && (env_len <= gy_len_t'(MAX_MSG)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q         <= 1'b0;
      frame_rtx_q     <= 1'b0;
      frame_session_q <= '0;
      frame_len_q     <= '0;
      frame_kind_q    <= GY_TXK_ORDER;
      frame_pushed_q  <= '0;
      frame_age_q     <= '0;
      frame_go_q      <= 1'b0;
      frame_rtx_seq_q <= '0;
    end else begin
      if (rtx_grant) begin
        frame_q         <= 1'b1;
        frame_rtx_q     <= 1'b1;
        frame_session_q <= stage.session[SESS_IDX_W-1:0];
        frame_len_q     <= stage.len;
        frame_kind_q    <= GY_TXK_RTX;
        frame_rtx_seq_q <= stage.seq;
        frame_go_q      <= env_go;
        frame_pushed_q  <= '0;
        frame_age_q     <= 6'd1;
      end else if (start_data) begin
        frame_q         <= 1'b1;
        frame_rtx_q     <= 1'b0;
        frame_session_q <= env_session;
        frame_len_q     <= env_len;
        frame_kind_q    <= env_heartbeat ? GY_TXK_HEARTBEAT : GY_TXK_ORDER;
        frame_go_q      <= env_go && fits;
        frame_pushed_q  <= '0;
        frame_age_q     <= 6'd1;
      end else if (decide) begin
        frame_q <= 1'b0;
      end else if (frame_q) begin
        frame_pushed_q <= frame_pushed_q + 6'(push);
        if (frame_age_q != '1) begin
          frame_age_q <= frame_age_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        una_q[s]   <= iss[s];
        nxt_q[s]   <= iss[s] + preload[s];
        shown_q[s] <= iss[s] + preload[s];
      end
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (decide && commit.commit && !frame_rtx_q && (32'(frame_session_q) == s)) begin
          nxt_q[s] <= nxt_q[s] + gy_seq_t'(frame_len_q);
        end
        if (env_show[s]) begin
          shown_q[s] <= nxt_q[s];
        end
        if (ack_valid && (32'(env_ack_session) == s)) begin
          una_q[s] <= env_ack_to;
        end
      end
    end
  end

  // ---- Payload data ----------------------------------------------------------
  // The rings only move bytes and never look at their values. Every payload
  // byte is zero except the one at the sequence number that the checker
  // watches, which is 1 in a frame that will commit and 2 in a frame that
  // will abort. A byte put in the wrong place, or a byte of an aborted frame
  // that reaches the ring, shows as a wrong value at the watched byte.
  gy_sess_t    watch_session;
  gy_seq_t     watch_seq;
  logic [63:0] push_word;

  assign watch_session = u_rtx.u_rtx_chk.watch_session;
  assign watch_seq     = u_rtx.u_rtx_chk.watch_seq;

  always_comb begin
    if (rst_n) begin
      assume (32'(watch_session) < SESSIONS);
    end
  end

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      gy_seq_t byte_seq;

      byte_seq = nxt_q[frame_session_q] + gy_seq_t'({frame_pushed_q, 3'b000}) + gy_seq_t'(l);
      if ((gy_sess_t'(frame_session_q) == watch_session) && (byte_seq == watch_seq)) begin
        push_word[8*l+:8] = frame_go_q ? 8'd1 : 8'd2;
      end else begin
        push_word[8*l+:8] = 8'd0;
      end
    end
  end

  logic [7:0] aborted_lane;

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      aborted_lane[l] = append.valid && (l < int'(append.bytes)) && (append.data[8*l+:8] == 8'd2);
    end
  end

  f_aborted_byte_not_appended :
  assert property (@(posedge clk) !rst_n || (aborted_lane == '0));

  // ---- Retransmit commands ---------------------------------------------------
  // A command is held until taken and spans at most GY_RING_LIMIT bytes, as
  // gy_session issues it. It starts between SND.UNA and the SND.NXT that the
  // session shows when it is first offered, because the sequencer clips it
  // to the window with comparisons modulo 2^32 that only hold within 2^31.
  gy_rtx_cmd_t cmd_q;
  logic        cmd_wait_q;
  logic        cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q      <= '0;
      cmd_wait_q <= 1'b0;
    end else begin
      cmd_q      <= env_cmd;
      cmd_wait_q <= env_cmd.valid && !cmd_ready;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!env_cmd.valid || (32'(env_cmd.session) < SESSIONS));
      assume (!env_cmd.valid || ((env_cmd.stop - env_cmd.start) <= gy_seq_t'(GY_RING_LIMIT)));
      assume (!cmd_wait_q || (env_cmd == cmd_q));
      if (env_cmd.valid && !cmd_wait_q) begin
        assume ((env_cmd.start - una_q[env_cmd.session[SESS_IDX_W-1:0]])
                <= (shown_q[env_cmd.session[SESS_IDX_W-1:0]]
                    - una_q[env_cmd.session[SESS_IDX_W-1:0]]));
      end
      assume (!env_tpl_wr.valid || (32'(env_tpl_wr.session) < SESSIONS));
    end
  end

  // ---- Units -----------------------------------------------------------------
  // RTX_NO_STAGE leaves the staging sequencer without commands, so that the
  // proof of the ring contents carries no staging datapath.
  logic        unused_ready;
  gy_rtx_cmd_t cmd;
  gy_tpl_wr_t  tpl_wr;

`ifdef RTX_NO_STAGE
  assign cmd    = '0;
  assign tpl_wr = '0;
`else
  assign cmd    = env_cmd;
  assign tpl_wr = env_tpl_wr;
`endif

  gy_txspec_append u_append (
      .clk              (clk),
      .rst_n            (rst_n),
      .asm_app_mark     (start_data),
      .asm_app_push     (push),
      .asm_app_word     (push_word),
      .txspec_commit    (commit),
      .txspec_rtx_append(append)
  );

  gy_rtx #(
      .PORTS   (1),
      .SESSIONS(SESSIONS)
  ) u_rtx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .txspec_rtx_append    (append),
      .txspec_commit        (commit),
      .session_hot          (hot),
      .session_rtx_cmd      (cmd),
      .rtx_session_cmd_ready(cmd_ready),
      .session_rtx_free     (free),
      .rtx_txsched_stage    (stage),
      .txsched_rtx_grant    (rtx_grant),
      .txsched_rtx_discard  (rtx_discard),
      .txspec_rtx_rd_addr   (env_rd_addr),
      .rtx_txspec_rd_data   (),
      .csr_tpl_wr           (tpl_wr),
      .rtx_init_done        (unused_ready)
  );

`ifdef RTX_RING_FLOPS
  // ---- Ring contents ---------------------------------------------------------
  // The checker shadows the last byte appended at one sequence number of one
  // session. Once every queued word is written, the ring byte at that
  // sequence number must hold it for as long as SND.UNA has not passed it.
  // This holds the ring word and lane of a sequence number, the wrap of the
  // ring, the read-back merge of a partial word and the absence of any write
  // over a byte that no cumulative ACK has freed. The ring of the proof is
  // small enough to sit in flops, which are read here directly.
  localparam int unsigned WordBytes = GY_RING_WORD_BYTES;
  localparam int unsigned RingWords = GY_RING_BYTES / GY_RING_WORD_BYTES;
  localparam int unsigned OffW = $clog2(WordBytes);
  localparam int unsigned WordIdxW = $clog2(RingWords);

  logic                        shadow_valid;
  logic    [              7:0] shadow_data;
  logic    [SESS_IDX_W+WordIdxW-1:0] watch_addr;
  logic    [WordBytes*8-1:0]   watch_word;
  logic                        settled;
  logic                        watch_live;

  assign shadow_valid  = u_rtx.u_rtx_chk.shadow_q[0].valid
                      && (u_rtx.u_rtx_chk.shadow_q[0].seq == watch_seq);
  assign shadow_data   = u_rtx.u_rtx_chk.shadow_q[0].data;
  assign watch_addr    = {watch_session[SESS_IDX_W-1:0], watch_seq[OffW+:WordIdxW]};
  assign watch_word    = u_rtx.u_ring.g_flop.mem_q[watch_addr];
  assign settled       = (u_rtx.merge_queue_count[0] == '0) && !append.valid;
  assign watch_live    = $signed(watch_seq - una_q[watch_session[SESS_IDX_W-1:0]]) >= 0;

  f_ring_holds_byte :
  assert property (@(posedge clk)
    !rst_n || !(settled && shadow_valid && watch_live)
    || ((watch_word[8*watch_seq[OffW-1:0]+:8] == shadow_data) && (shadow_data == 8'd1)));
`endif

`ifdef RTX_PRELOAD
  // ---- Read-back of preloaded bytes ------------------------------------------
  // The checker shadows only bytes appended after reset, so its f_ring_read
  // is replaced here by the same check against a shadow that also holds the
  // watched byte's preloaded value, taken from the ring flops in step 0.
  localparam int unsigned PreWordBytes = GY_RING_WORD_BYTES;
  localparam int unsigned PreRingWords = GY_RING_BYTES / GY_RING_WORD_BYTES;
  localparam int unsigned PreOffW = $clog2(PreWordBytes);
  localparam int unsigned PreWordIdxW = $clog2(PreRingWords);

  logic [SESS_IDX_W+PreWordIdxW-1:0] pre_addr;
  logic [PreWordBytes*8-1:0]         pre_word;
  logic [7:0]                        pre_byte;
  logic                              pre_held;
  logic                              pre_valid;
  logic                              shadow_hit;
  logic [7:0]                        shadow_byte;

  assign pre_addr  = {watch_session[SESS_IDX_W-1:0], watch_seq[PreOffW+:PreWordIdxW]};
  assign pre_word  = u_rtx.u_ring.g_flop.mem_q[pre_addr];
  assign pre_held  = (watch_seq - iss[watch_session[SESS_IDX_W-1:0]])
                   < preload[watch_session[SESS_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    pre_byte <= pre_byte;
  end

  always_comb begin
    if (init_q) begin
      assume (pre_byte == pre_word[8*watch_seq[PreOffW-1:0]+:8]);
    end
  end

  assign shadow_hit  = u_rtx.u_rtx_chk.shadow_q[0].valid
                    && (u_rtx.u_rtx_chk.shadow_q[0].seq == watch_seq);
  assign pre_valid   = pre_held && !shadow_hit;
  assign shadow_byte = shadow_hit ? u_rtx.u_rtx_chk.shadow_q[0].data : pre_byte;

  logic                read_check;
  gy_sess_t            read_session;
  gy_seq_t             read_seq;
  logic signed [12:0]  read_room;
  logic        [63:0]  read_data;
  logic        [ 7:0]  read_ok;

  assign read_check   = u_rtx.u_rtx_chk.g_port[0].read_check_q;
  assign read_session = u_rtx.u_rtx_chk.g_port[0].read_session_q;
  assign read_seq     = u_rtx.u_rtx_chk.g_port[0].read_seq_q;
  assign read_room    = u_rtx.u_rtx_chk.g_port[0].read_room_q;
  assign read_data    = u_rtx.rtx_txspec_rd_data[0];

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      gy_seq_t lane_seq;
      logic    live;

      lane_seq   = read_seq + gy_seq_t'(l);
      live       = $signed(lane_seq - una_q[read_session[SESS_IDX_W-1:0]]) >= 0;
      read_ok[l] = !(read_check && (read_room > 13'(l)) && live && (read_session == watch_session)
                     && (lane_seq == watch_seq))
                 || ((shadow_hit || pre_valid) && (shadow_byte == read_data[8*l+:8]));
    end
  end

  f_stage_read_back :
  assert property (@(posedge clk) !rst_n || (&read_ok));

  // The watched byte is read back through staging
  logic watched_read;

  assign watched_read = read_check && (read_session == watch_session)
                     && ((watch_seq - read_seq) < 32'd8)
                     && (read_room > 13'(watch_seq - read_seq));

  c_stage_read_back :
  cover property (@(posedge clk) rst_n && watched_read);
`endif

endmodule
