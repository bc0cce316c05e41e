// =============================================================================
// gy_txspec_asm.sv : Frame beats, header fields and checksums
// =============================================================================

module gy_txspec_asm
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned PORT       = 0,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Scheduler -------------------------------------------------------------
    input  gy_tx_grant_t txsched_txspec_grant,
    output logic         txspec_txsched_ready,
    input  logic         txsched_txspec_late_valid,
    input  gy_late_t     txsched_txspec_late,
    input  logic         txsched_txspec_go_valid,
    input  gy_go_t       txsched_txspec_go,

    // ---- Session and receive state ---------------------------------------------
    input  gy_sess_hot_t [SESSIONS-1:0] session_hot,
    input  logic                        session_txspec_close_valid,
    input  gy_sess_t                    session_txspec_close_session,
    output gy_sess_t                    txspec_tcprx_rcv_session,
    input  gy_rcv_rsp_t                 tcprx_txspec_rcv,

    // ---- Retransmit staging buffer ---------------------------------------------
    input  gy_rtx_stage_t        rtx_txsched_stage,
    output logic          [ 4:0] txspec_rtx_rd_addr,
    input  logic          [63:0] rtx_txspec_rd_data,

    // ---- Host frames -----------------------------------------------------------
    input  gy_tx_beat_t csr_txspec_host_beat,
    output logic        txspec_csr_host_pop,

    // ---- Template stores -------------------------------------------------------
    output logic                    asm_tpl_hdr_re,
    output gy_sess_t                asm_tpl_hdr_session,
    output logic     [         2:0] asm_tpl_hdr_row,
    input  logic     [        63:0] tpl_asm_hdr_data,
    output gy_sess_t                asm_tpl_field_session,
    input  logic                    tpl_asm_vlan,
    input  logic     [        15:0] tpl_asm_tci,
    input  logic     [         7:0] tpl_asm_tos,
    input  logic     [         7:0] tpl_asm_ttl,
    output logic                    asm_tpl_msg_re,
    output logic     [GY_TPL_W-1:0] asm_tpl_msg_tpl,
    output logic     [         4:0] asm_tpl_msg_word,
    input  logic     [        63:0] tpl_asm_msg_data,
    output logic     [GY_TPL_W-1:0] asm_tpl_info_tpl,
    input  gy_len_t                 tpl_asm_msg_len,
    input  logic     [         7:0] tpl_asm_msg_type,
    input  logic     [        15:0] tpl_asm_msg_sum,
    input  logic                    tpl_asm_msg_written,

    // ---- MAC -------------------------------------------------------------------
    output logic        txspec_mac_start,
    output gy_tx_beat_t txspec_mac_beat,
    input  logic        mac_txspec_ready,
    input  logic        mac_txspec_lane4,
    input  gy_ts_t      time_txsched_tx_ts,

    // ---- Commit and payload for the retransmit store ---------------------------
    output gy_tx_commit_t        txspec_commit,
    output gy_sess_t             asm_fwd_session,
    input  gy_seq_t              fwd_asm_snd_nxt,
    input  gy_vseq_t             fwd_asm_out_vseq,
    output logic                 asm_app_mark,
    output logic                 asm_app_push,
    output logic          [63:0] asm_app_word
);

  // ---- Frame state ---------------------------------------------------------------
  // step_q counts cycles from the grant: in step k the beat k-1 is on the
  // output and beat k is formed.

  logic                        busy_q;
  gy_tx_step_t                 step_q;
  gy_txk_e                     kind_q;
  gy_sess_t                    session_q;
  logic         [GY_TPL_W-1:0] tpl_q;
  gy_clid_t                    clid_q;
  gy_clid_t                    orig_q;
  gy_seq_t                     rtx_seq_q;
  gy_len_t                     rtx_len_q;
  logic         [        15:0] rtx_sum_q;
  logic         [        15:0] ip_id_q;
  logic         [        15:0] ip_id_next_q;
  logic                        host_active_q;
  logic                        host_done_q;
  logic                        committed_q;
  logic                        lane4_q;

  gy_tx_grant_t                grant;
  logic                        grant_order;
  logic                        grant_host;
  logic                        frame_done;
  logic                        is_order;
  logic                        is_host;

  assign grant                = txsched_txspec_grant;
  assign grant_order          = grant.valid && (grant.kind == GY_TXK_ORDER);
  assign grant_host           = grant.valid && (grant.kind == GY_TXK_HOST);
  assign is_order             = (kind_q == GY_TXK_ORDER);
  assign is_host              = (kind_q == GY_TXK_HOST);

  assign txspec_mac_start     = grant.valid;
  assign txspec_txsched_ready = !busy_q && mac_txspec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (grant.valid) begin
      busy_q <= 1'b1;
      step_q <= gy_tx_step_t'(1);
    end else if (busy_q) begin
      busy_q <= !frame_done;
      step_q <= (step_q == '1) ? step_q : step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q    <= GY_TXK_ACK;
      session_q <= '0;
      tpl_q     <= '0;
      clid_q    <= '0;
      orig_q    <= '0;
      rtx_seq_q <= '0;
      rtx_len_q <= '0;
      rtx_sum_q <= '0;
      lane4_q   <= 1'b0;
    end else if (grant.valid) begin
      kind_q    <= grant.kind;
      session_q <= grant.session;
      tpl_q     <= grant.tpl;
      clid_q    <= grant.clid;
      orig_q    <= grant.orig_clid;
      rtx_seq_q <= rtx_txsched_stage.seq;
      rtx_len_q <= rtx_txsched_stage.len;
      rtx_sum_q <= rtx_txsched_stage.pay_sum;
      lane4_q   <= mac_txspec_lane4;
    end
  end

  // IP identification counts the frames of the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_id_q      <= '0;
      ip_id_next_q <= '0;
    end else if (grant.valid && !grant_host) begin
      ip_id_q      <= ip_id_next_q;
      ip_id_next_q <= ip_id_next_q + 16'd1;
    end
  end

  // ---- Template reads --------------------------------------------------------------
  // Rows 0 to 3 are read in steps 0 to 3; step 4 reads the login user or the
  // SYN options.

  logic step_busy_hdr;

  assign step_busy_hdr = busy_q && !is_host && (step_q <= gy_tx_step_t'(4));

  always_comb begin
    asm_tpl_hdr_re      = 1'b0;
    asm_tpl_hdr_session = session_q;
    asm_tpl_hdr_row     = step_q[2:0];
    if (grant.valid) begin
      asm_tpl_hdr_re      = !grant_host;
      asm_tpl_hdr_session = grant.session;
      asm_tpl_hdr_row     = 3'd0;
    end else if (step_busy_hdr) begin
      if (step_q == gy_tx_step_t'(4)) begin
        asm_tpl_hdr_re  = (kind_q == GY_TXK_LOGIN) || (kind_q == GY_TXK_SYN);
        asm_tpl_hdr_row = (kind_q == GY_TXK_SYN) ? 3'd5 : 3'd4;
      end else begin
        asm_tpl_hdr_re = 1'b1;
      end
    end
  end

  assign asm_tpl_field_session = session_q;
  assign asm_tpl_info_tpl      = tpl_q;

  // ---- Frame shape, step 1 ---------------------------------------------------------------

  logic                tagged_q;
  gy_len_t             pay_len_q;
  logic        [ 15:0] tcp_len_q;
  logic        [ 15:0] ip_len_q;
  gy_tx_step_t         last_step_q;
  gy_tx_step_t         last_beat_q;
  gy_tx_step_t         check_step_q;
  logic        [  3:0] last_bytes_q;
  gy_tx_step_t         decide_step_q;
  gy_tx_step_t         words_q;
  logic        [  7:0] flags_q;
  logic        [  7:0] offset_q;
  logic        [ 15:0] base_sum_q;
  logic        [ 15:0] field_sum_q;
  gy_okind_e           okind_q;
  logic        [ 15:0] tail_bytes_q;
  logic        [  7:0] tos_q;
  logic        [  7:0] ttl_q;

  gy_len_t             tail_len;
  gy_len_t             pay_len;
  logic        [ 11:0] frame_len;
  logic        [  7:0] flags;
  logic        [ 15:0] base_sum;
  gy_okind_e           okind;
  logic        [127:0] field_words;

  always_comb begin
    tail_len = '0;
    pay_len  = '0;
    flags    = GY_TCP_ACK;
    base_sum = '0;
    case (kind_q)
      GY_TXK_ORDER: begin
        tail_len = tpl_asm_msg_len;
        pay_len  = tpl_asm_msg_len;
        flags    = GY_TCP_ACK | GY_TCP_PSH;
        base_sum = tpl_asm_msg_sum;
      end
      GY_TXK_RTX: begin
        tail_len = rtx_len_q;
        pay_len  = rtx_len_q;
        flags    = GY_TCP_ACK | GY_TCP_PSH;
        base_sum = rtx_sum_q;
      end
      GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_HEARTBEAT: begin
        tail_len = gy_txk_msg_len(kind_q);
        pay_len = gy_txk_msg_len(kind_q);
        flags = GY_TCP_ACK | GY_TCP_PSH;
        base_sum = (kind_q == GY_TXK_LOGIN) ? 16'h0000
                 : {(kind_q == GY_TXK_LOGOUT) ? GY_VMSG_LOGOUT : GY_VMSG_HEARTBEAT, 8'h01};
      end
      GY_TXK_SYN: begin
        tail_len = gy_len_t'(GY_TX_SYN_OPT);
        flags    = GY_TCP_SYN;
        base_sum = 16'h0307;
      end
      GY_TXK_FIN: flags = GY_TCP_ACK | GY_TCP_FIN;
      GY_TXK_RST: flags = GY_TCP_RST;
      default: begin
      end
    endcase
  end

  assign frame_len = 12'(GY_TX_HDR_BYTES) + (tpl_asm_vlan ? 12'(GY_TX_TAG_BYTES) : 12'd0)
                   + 12'(tail_len);
  assign okind = gy_tpl_okind(tpl_asm_msg_type);

  // Client order IDs start at odd offsets, so their sum is byte-rotated
  assign field_words = {clid_q, (okind != GY_OKIND_NEW) ? orig_q : 64'h0};

  always_ff @(posedge clk) begin
    if (busy_q && (step_q == gy_tx_step_t'(1))) begin
      tagged_q      <= tpl_asm_vlan;
      pay_len_q     <= pay_len;
      tcp_len_q     <= 16'(GY_TX_TCP_HDR) + 16'(tail_len);
      ip_len_q      <= 16'(GY_TX_IPTCP) + 16'(tail_len);
      last_step_q   <= gy_tx_step_t'((frame_len + 12'd7) >> 3);
      last_beat_q   <= gy_tx_step_t'((frame_len - 12'd1) >> 3);
      check_step_q  <= gy_tx_step_t'((frame_len + (lane4_q ? 12'd4 : 12'd0)) >> 3);
      last_bytes_q  <= (frame_len[2:0] == 3'd0) ? 4'd8 : {1'b0, frame_len[2:0]};
      decide_step_q <= gy_tx_step_t'(12'd1 + ((frame_len + (lane4_q ? 12'd4 : 12'd0)) >> 3));
      words_q       <= gy_tx_step_t'((12'(tail_len) + 12'd7) >> 3);
      tail_bytes_q  <= 16'(tail_len);
      flags_q       <= flags;
      offset_q      <= (kind_q == GY_TXK_SYN) ? 8'h70 : 8'h50;
      base_sum_q    <= base_sum;
      field_sum_q   <= is_order ? gy_oc_swap(gy_oc_sum8(field_words)) : 16'h0000;
      okind_q       <= okind;
      tos_q         <= tpl_asm_tos;
      ttl_q         <= tpl_asm_ttl;
    end
  end

  // ---- Dynamic fields ---------------------------------------------------------------------
  // The session state is read in step 3, after the start character and after
  // any earlier frame of the session has been decided, with this port's own
  // commits that session_hot does not show yet taken from the forwarding
  // table. RCV.NXT is requested in step 4 and arrives in step 5.

  gy_sess_hot_t hot;
  gy_seq_t      seq_now;
  gy_seq_t      snd_nxt_q;
  gy_seq_t      snd_una_q;
  gy_vseq_t     out_vseq_q;
  gy_vseq_t     in_vseq_q;
  logic         fin_first_q;

  assign hot             = session_hot[session_q[SESS_IDX_W-1:0]];
  assign asm_fwd_session = session_q;

  always_ff @(posedge clk) begin
    if (busy_q && (step_q == gy_tx_step_t'(3))) begin
      snd_nxt_q   <= fwd_asm_snd_nxt;
      snd_una_q   <= hot.snd_una;
      out_vseq_q  <= fwd_asm_out_vseq;
      in_vseq_q   <= hot.in_vseq;
      fin_first_q <= (hot.tcp_state == GY_TCP_ESTABLISHED) || (hot.tcp_state == GY_TCP_CLOSE_WAIT);
    end
  end

  always_comb begin
    case (kind_q)
      GY_TXK_RTX:       seq_now = rtx_seq_q;
      GY_TXK_SYN:       seq_now = snd_una_q;
      GY_TXK_FIN:       seq_now = fin_first_q ? snd_nxt_q : snd_nxt_q - 1'b1;
      GY_TXK_KEEPALIVE: seq_now = snd_nxt_q - 1'b1;
      GY_TXK_ZWP:       seq_now = snd_una_q - 1'b1;
      default:          seq_now = snd_nxt_q;
    endcase
  end

  assign txspec_tcprx_rcv_session = session_q;

  gy_seq_t         seq_q;
  gy_vseq_t        vseq_q;
  gy_vseq_t        next_in_q;
  gy_seq_t         ack_q;
  logic     [15:0] window_q;
  logic     [47:0] ips_q;
  logic     [15:0] dport_q;
  logic     [31:0] tail12_q;
  logic     [63:0] user_q;
  logic     [15:0] mss_q;
  logic     [ 3:0] wscale_q;
  gy_ts_t          ts_q;
  gy_seq_t         ack_now;

  assign ack_now = (kind_q == GY_TXK_SYN) ? '0 : tcprx_txspec_rcv.rcv_nxt;

  always_ff @(posedge clk) begin
    if (busy_q) begin
      case (step_q)
        gy_tx_step_t'(1): begin
          tail12_q <= tpl_asm_vlan ? {GY_ETHERTYPE_VLAN, tpl_asm_tci}
                                   : {GY_ETHERTYPE_IP, GY_IP_VER_IHL, tpl_asm_tos};
        end
        gy_tx_step_t'(2): ts_q <= time_txsched_tx_ts;
        gy_tx_step_t'(3): ips_q <= tpl_asm_hdr_data[47:0];
        gy_tx_step_t'(4): begin
          dport_q   <= tpl_asm_hdr_data[47:32];
          seq_q     <= seq_now;
          vseq_q    <= out_vseq_q;
          next_in_q <= in_vseq_q + 1'b1;
        end
        gy_tx_step_t'(5): begin
          ack_q    <= ack_now;
          window_q <= tcprx_txspec_rcv.window;
          user_q   <= tpl_asm_hdr_data;
          mss_q    <= tpl_asm_hdr_data[47:32];
          wscale_q <= tpl_asm_hdr_data[51:48];
        end
        default: begin
        end
      endcase
    end
  end

  // ---- Order late fields, go and decision ---------------------------------------------------

  logic               late_now;
  gy_price_t          late_price;
  gy_qty_t            late_qty;
  logic        [ 7:0] field_keep;
  logic        [63:0] field_data;
  logic               decide;
  gy_ostat_e          status;
  logic               order_kill;
  gy_tx_step_t        use_word_q;

  gy_txspec_order u_order (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .txsched_txspec_late_valid(txsched_txspec_late_valid),
      .txsched_txspec_late      (txsched_txspec_late),
      .txsched_txspec_go_valid  (txsched_txspec_go_valid),
      .txsched_txspec_go        (txsched_txspec_go),
      .asm_order_new_frame      (grant.valid),
      .asm_order_grant          (grant_order),
      .asm_order_busy           (busy_q && is_order),
      .asm_order_session        (grant.session),
      .asm_order_tpl_written    (grant.tpl_written),
      .asm_order_tpl_write      (tpl_asm_msg_written),
      .asm_order_step           (step_q),
      .asm_order_decide_step    (decide_step_q),
      .asm_order_check_step     (check_step_q),
      .asm_order_committed      (committed_q),
      .asm_order_closed         (txspec_commit.valid && is_order),
      .asm_order_hot            (hot),
      .asm_order_seq            (seq_q),
      .asm_order_kind           (okind_q),
      .asm_order_len            (pay_len_q),
      .asm_order_clid           (clid_q),
      .asm_order_orig           (orig_q),
      .asm_order_word           (use_word_q),
      .order_asm_late_now       (late_now),
      .order_asm_price          (late_price),
      .order_asm_qty            (late_qty),
      .order_asm_field_keep     (field_keep),
      .order_asm_field_data     (field_data),
      .order_asm_decide         (decide),
      .order_asm_status         (status),
      .order_asm_kill           (order_kill)
  );

  // ---- Checksums --------------------------------------------------------------------------
  // The TCP sum gathers the fixed and dynamic fields by step 5. The late
  // fields, the login message or the SYN options are summed apart in step 5
  // and folded in during step 6, ahead of the checksum beat.

  logic [15:0] acc_q;
  logic [15:0] extra_q;
  logic [15:0] ip_part_q;
  logic [15:0] ip_checksum;
  logic [15:0] tcp_checksum;
  logic [15:0] extra_now;
  logic [63:0] hdr_word;

  assign hdr_word = tpl_asm_hdr_data;
  assign ip_checksum = gy_oc_checksum(
      gy_oc_sum6(
          ip_part_q, hdr_word[63:48], hdr_word[47:32], hdr_word[31:16], hdr_word[15:0], 16'h0000)
  );
  assign tcp_checksum = gy_oc_checksum(gy_oc_add(acc_q, extra_q));

  // Late fields that arrive in the deadline cycle come through the arm checks
  // of the scheduler, late in the cycle. Both sums are formed ahead, so the
  // arrival only selects one of them.
  logic [15:0] held_sum;
  logic [15:0] arriving_sum;

  assign held_sum = gy_oc_sum6(
      late_price[63:48],
      late_price[47:32],
      late_price[31:16],
      late_price[15:0],
      late_qty[31:16],
      late_qty[15:0]
  );
  assign arriving_sum = gy_oc_sum6(
      txsched_txspec_late.price[63:48],
      txsched_txspec_late.price[47:32],
      txsched_txspec_late.price[31:16],
      txsched_txspec_late.price[15:0],
      txsched_txspec_late.qty[31:16],
      txsched_txspec_late.qty[15:0]
  );

  always_comb begin
    extra_now = 16'h0000;
    case (kind_q)
      GY_TXK_ORDER: begin
        if (okind_q != GY_OKIND_CANCEL) begin
          extra_now = gy_oc_swap(late_now ? arriving_sum : held_sum);
        end
      end
      GY_TXK_LOGIN: begin
        extra_now = gy_oc_sum8({16'(GY_VLEN_LOGIN - 2), GY_VMSG_LOGIN, hdr_word, next_in_q, 8'h00});
      end
      GY_TXK_SYN: begin
        extra_now = gy_oc_add(hdr_word[47:32], {8'h03, 4'h0, hdr_word[51:48]});
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (busy_q) begin
      case (step_q)
        gy_tx_step_t'(2): begin
          acc_q <= gy_oc_sum6(
              tcp_len_q,
              16'(GY_IP_PROTO_TCP),
              {
                offset_q, flags_q
              },
              base_sum_q,
              field_sum_q,
              16'h0000
          );
          ip_part_q <= gy_oc_sum6(
              {
                GY_IP_VER_IHL, tos_q
              },
              ip_len_q,
              ip_id_q,
              GY_IP_FLAGS_DF,
              {
                ttl_q, GY_IP_PROTO_TCP
              },
              16'h0000
          );
        end
        gy_tx_step_t'(3): begin
          acc_q <= gy_oc_sum6(acc_q, hdr_word[63:48], hdr_word[47:32], hdr_word[31:16],
                              hdr_word[15:0], 16'h0000);
        end
        gy_tx_step_t'(4): begin
          acc_q <= gy_oc_sum6(acc_q, hdr_word[63:48], hdr_word[47:32], seq_now[31:16],
                              seq_now[15:0], 16'h0000);
        end
        gy_tx_step_t'(5): begin
          acc_q   <= gy_oc_sum4(acc_q, ack_now[31:16], ack_now[15:0], tcprx_txspec_rcv.window);
          extra_q <= extra_now;
        end
        default: begin
        end
      endcase
    end
  end

  // ---- Payload words -------------------------------------------------------------------------
  // Word m of the TCP payload (or of the SYN options) is read in step m+5 and
  // used from step m+6. Order words get the client order IDs and late fields
  // written over the template bytes.

  // Counters replace arithmetic on the step, which fans out widely. Reads
  // start in step 5 and uses in step 6, one word per cycle.
  gy_tx_step_t        read_word_q;
  gy_tx_step_t        reads_left_q;
  gy_tx_step_t        uses_left_q;
  logic        [15:0] bytes_left_q;
  logic        [ 7:0] lane_keep_q;
  logic               read_active;
  logic               use_active;
  logic        [15:0] bytes_left_next;

  assign read_active = (reads_left_q != '0);
  assign use_active = (uses_left_q != '0);
  assign bytes_left_next = (busy_q && (step_q == gy_tx_step_t'(5))) ? tail_bytes_q
                         : (bytes_left_q > 16'd8) ? bytes_left_q - 16'd8 : 16'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q  <= '0;
      reads_left_q <= '0;
      uses_left_q  <= '0;
      use_word_q   <= '0;
      bytes_left_q <= '0;
      lane_keep_q  <= '0;
    end else begin
      if (grant.valid) begin
        reads_left_q <= '0;
        uses_left_q  <= '0;
      end else if (busy_q && (step_q == gy_tx_step_t'(4))) begin
        reads_left_q <= words_q;
        read_word_q  <= '0;
      end else if (read_active) begin
        reads_left_q <= reads_left_q - 1'b1;
        read_word_q  <= read_word_q + 1'b1;
      end
      if (busy_q && (step_q == gy_tx_step_t'(5))) begin
        uses_left_q <= words_q;
        use_word_q  <= '0;
      end else if (use_active) begin
        uses_left_q <= uses_left_q - 1'b1;
        use_word_q  <= use_word_q + 1'b1;
      end
      bytes_left_q <= bytes_left_next;
      for (int i = 0; i < 8; i++) begin
        lane_keep_q[i] <= (bytes_left_next > 16'(i));
      end
    end
  end

  assign asm_tpl_msg_re     = read_active && is_order;
  assign asm_tpl_msg_tpl    = tpl_q;
  assign asm_tpl_msg_word   = read_word_q[4:0];
  assign txspec_rtx_rd_addr = read_word_q[4:0];

  logic [63:0] source_word;
  logic [63:0] payload_word;
  logic [63:0] word_d1_q;
  logic [15:0] word_d2_q;

  always_comb begin
    source_word = '0;
    case (kind_q)
      GY_TXK_ORDER: begin
        for (int i = 0; i < 8; i++) begin
          source_word[8*i+:8] = field_keep[i] ? field_data[8*i+:8] : tpl_asm_msg_data[8*i+:8];
        end
      end
      GY_TXK_RTX: source_word = rtx_txspec_rd_data;
      GY_TXK_LOGIN: begin
        source_word = (use_word_q == '0) ?
            gy_lanes64({16'(GY_VLEN_LOGIN - 2), GY_VMSG_LOGIN, user_q[63:24]}) :
            gy_lanes64({user_q[23:0], next_in_q, 8'h00});
      end
      GY_TXK_LOGOUT: source_word = gy_lanes64({16'h0001, GY_VMSG_LOGOUT, 40'h0});
      GY_TXK_HEARTBEAT: source_word = gy_lanes64({16'h0001, GY_VMSG_HEARTBEAT, 40'h0});
      GY_TXK_SYN: source_word = gy_lanes64({16'h0204, mss_q, 16'h0103, 8'h03, 4'h0, wscale_q});
      default: begin
      end
    endcase
    payload_word = '0;
    for (int i = 0; i < 8; i++) begin
      if (use_active && lane_keep_q[i]) begin
        payload_word[8*i+:8] = source_word[8*i+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q) begin
      word_d1_q <= payload_word;
      word_d2_q <= word_d1_q[63:48];
    end
  end

  assign asm_app_mark = grant.valid && gy_txk_new_data(grant.kind);
  assign asm_app_push = use_active && gy_txk_new_data(kind_q);
  assign asm_app_word = payload_word;

  // ---- Close of the frame's session ----------------------------------------------------------
  // A close resets RCV.NXT and frees the ring while the fields of a granted
  // frame are still being read. A frame of the session other than its RST
  // that meets the close between its grant and its commit step is therefore
  // killed and commits nothing. Orders meet the close in their go check.

  logic close_grant;
  logic close_now;
  logic close_seen_q;
  logic close_drop;
  logic close_kill_q;
  logic commit_plain;

  assign close_grant = session_txspec_close_valid
                    && (grant.session == session_txspec_close_session);
  assign close_now   = session_txspec_close_valid && busy_q && !committed_q
                    && (session_q == session_txspec_close_session);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen_q <= 1'b0;
    end else if (grant.valid) begin
      close_seen_q <= close_grant;
    end else if (close_now) begin
      close_seen_q <= 1'b1;
    end
  end

  assign commit_plain = busy_q && !is_order && !is_host && (step_q == gy_tx_step_t'(7));
  assign close_drop   = commit_plain && (kind_q != GY_TXK_RST) && (close_seen_q || close_now);

  // Held to the next grant, past the MAC's kill window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_kill_q <= 1'b0;
    end else if (grant.valid) begin
      close_kill_q <= 1'b0;
    end else if (close_drop) begin
      close_kill_q <= 1'b1;
    end
  end

  // ---- Beats ---------------------------------------------------------------------------------
  // Beats 0 and 1 come straight from the header row read of the step before,
  // because the grant names the session only one cycle ahead of beat 0. Beat
  // k >= 2 is formed big-endian in step k, merged with the payload lanes and
  // registered.

  logic        [63:0] header_be;
  logic        [ 7:0] header_lanes;
  logic        [63:0] payload_lanes;
  logic        [63:0] beat_data;
  logic               beat_last;
  gy_tx_beat_t        beat_q;
  logic        [ 1:0] direct_q;

  always_comb begin
    header_be    = '0;
    header_lanes = 8'hFF;
    case (step_q)
      gy_tx_step_t'(2): begin
        header_be = tagged_q ? {GY_ETHERTYPE_IP, GY_IP_VER_IHL, tos_q, ip_len_q, ip_id_q}
                             : {ip_len_q, ip_id_q, GY_IP_FLAGS_DF, ttl_q, GY_IP_PROTO_TCP};
      end
      gy_tx_step_t'(3): begin
        header_be = tagged_q
                  ? {GY_IP_FLAGS_DF, ttl_q, GY_IP_PROTO_TCP, ip_checksum, hdr_word[63:48]}
                  : {ip_checksum, hdr_word[63:16]};
      end
      gy_tx_step_t'(4): begin
        header_be = tagged_q ? {ips_q[47:0], hdr_word[63:48]}
                             : {ips_q[15:0], hdr_word[63:32], seq_now[31:16]};
      end
      gy_tx_step_t'(5): begin
        header_be = tagged_q ? {dport_q, seq_q, ack_now[31:16]}
                             : {seq_q[15:0], ack_now, offset_q, flags_q};
      end
      gy_tx_step_t'(6): begin
        header_be    = tagged_q ? {ack_q[15:0], offset_q, flags_q, window_q, tcp_checksum}
                                : {window_q, tcp_checksum, 16'h0000, 16'h0000};
        header_lanes = tagged_q ? 8'hFF : 8'h3F;
      end
      gy_tx_step_t'(7): begin
        header_be    = '0;
        header_lanes = tagged_q ? 8'h03 : 8'h00;
      end
      default: header_lanes = 8'h00;
    endcase
  end

  assign payload_lanes = tagged_q ? {word_d1_q[47:0], word_d2_q}
                                  : {payload_word[15:0], word_d1_q[63:16]};
  assign beat_last = (step_q == last_beat_q);

  always_comb begin
    logic [63:0] header_le;
    header_le = gy_lanes64(header_be);
    for (int i = 0; i < 8; i++) begin
      if (beat_last && (4'(i) >= last_bytes_q)) begin
        beat_data[8*i+:8] = 8'h00;
      end else begin
        beat_data[8*i+:8] = header_lanes[i] ? header_le[8*i+:8] : payload_lanes[8*i+:8];
      end
    end
  end

  logic host_pop;

  assign host_pop            = grant_host || host_active_q;
  assign txspec_csr_host_pop = host_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      direct_q      <= '0;
      host_active_q <= 1'b0;
    end else begin
      direct_q     <= '0;
      beat_q.valid <= 1'b0;
      beat_q.sof   <= 1'b0;
      beat_q.kill  <= 1'b0;
      if (host_pop) begin
        beat_q        <= csr_txspec_host_beat;
        host_active_q <= !csr_txspec_host_beat.eof;
      end else if (grant.valid) begin
        beat_q.valid <= 1'b1;
        beat_q.sof   <= 1'b1;
        beat_q.eof   <= 1'b0;
        beat_q.bytes <= 4'd8;
        beat_q.data  <= '0;
        direct_q     <= 2'd1;
      end else if (busy_q && !is_host) begin
        if (step_q == gy_tx_step_t'(1)) begin
          beat_q.valid <= 1'b1;
          beat_q.eof   <= 1'b0;
          beat_q.bytes <= 4'd8;
          beat_q.data  <= '0;
          direct_q     <= 2'd2;
        end else if (step_q < last_step_q) begin
          beat_q.valid <= 1'b1;
          beat_q.eof   <= beat_last;
          beat_q.bytes <= beat_last ? last_bytes_q : 4'd8;
          beat_q.data  <= beat_data;
        end
      end
    end
  end

  always_comb begin
    txspec_mac_beat      = beat_q;
    txspec_mac_beat.kill = beat_q.kill || order_kill || close_drop || close_kill_q;
    if (direct_q == 2'd1) begin
      txspec_mac_beat.data = gy_lanes64(tpl_asm_hdr_data);
    end else if (direct_q == 2'd2) begin
      txspec_mac_beat.data = gy_lanes64({tpl_asm_hdr_data[63:32], tail12_q});
    end
  end

  // ---- Commit ---------------------------------------------------------------------------------
  // Orders commit in the cycle after the go deadline, host frames with their
  // last beat and every other frame in step 8, once its payload is queued for
  // the retransmit store.

  logic      commit_host;
  logic      commit_any;
  gy_txk_e   commit_kind;
  gy_sess_t  commit_session;
  gy_ostat_e plain_status;

  assign commit_host  = host_pop && csr_txspec_host_beat.eof;
  assign commit_any   = decide || commit_plain || commit_host;
  assign plain_status = close_drop ? GY_OSTAT_ABORT_SESSION : GY_OSTAT_SENT;

  // A host frame of one transfer commits in its own grant cycle, before
  // kind_q and session_q are loaded, so the commit takes them from the grant.
  assign commit_kind    = grant.valid ? grant.kind : kind_q;
  assign commit_session = grant.valid ? grant.session : session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txspec_commit <= '0;
    end else begin
      txspec_commit.valid <= commit_any;
      if (commit_any) begin
        txspec_commit.commit    <= decide ? (status == GY_OSTAT_SENT) : !close_drop;
        txspec_commit.port      <= gy_port_t'(PORT);
        txspec_commit.session   <= commit_session;
        txspec_commit.kind      <= commit_kind;
        txspec_commit.seq       <= commit_host ? '0 : seq_q;
        txspec_commit.len       <= commit_host ? '0 : pay_len_q;
        txspec_commit.syn       <= !commit_host && (kind_q == GY_TXK_SYN);
        txspec_commit.fin       <= !commit_host && (kind_q == GY_TXK_FIN);
        txspec_commit.ack_num   <= commit_host ? '0 : ack_q;
        txspec_commit.sequenced <= decide;
        txspec_commit.vseq      <= decide ? vseq_q : '0;
        txspec_commit.clid      <= decide ? clid_q : '0;
        txspec_commit.status    <= decide ? status : plain_status;
        txspec_commit.ts        <= commit_host ? time_txsched_tx_ts : ts_q;
      end
    end
  end

  // The frame ends once its last beat is out and its commit is on the bus.
  // A commit in the grant cycle belongs to the new frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= 1'b0;
      host_done_q <= 1'b0;
    end else if (grant.valid) begin
      committed_q <= commit_any;
      host_done_q <= commit_host;
    end else begin
      if (commit_any) begin
        committed_q <= 1'b1;
      end
      if (commit_host) begin
        host_done_q <= 1'b1;
      end
    end
  end

  assign frame_done = committed_q && (is_host ? host_done_q : (step_q >= last_step_q));

  logic unused_asm;
  assign unused_asm = ^{hot.port, hot.arm_ok, hot.snd_nxt, hot.out_vseq, rtx_txsched_stage.valid,
                        rtx_txsched_stage.session};

endmodule
