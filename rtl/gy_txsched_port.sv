// =============================================================================
// gy_txsched_port.sv : Non-preemptive priority arbiter of one port
// =============================================================================

module gy_txsched_port
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned PORT       = 0,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Requests --------------------------------------------------------------
    input gy_sess_hot_t  [SESSIONS-1:0] session_hot,
    input logic          [SESSIONS-1:0] tcprx_txsched_ack_req,
    input logic          [SESSIONS-1:0] session_txsched_req_valid,
    input gy_txk_e       [SESSIONS-1:0] session_txsched_req_kind,
    input gy_rtx_stage_t                rtx_txsched_stage,
    input logic                         csr_txsched_host_req,
    input logic          [SESSIONS-1:0] inflight,
    input gy_tx_commit_t                txspec_commit,

    // ---- Order front end -------------------------------------------------------
    input  logic                        arm_port_reserve,
    input  gy_tx_grant_t                arm_port_order,
    input  logic         [SESSIONS-1:0] arm_port_vlan,
    output logic                        port_arm_order_grant,

    // ---- Grants ----------------------------------------------------------------
    input  logic         txspec_txsched_ready,
    output gy_tx_grant_t txsched_txspec_grant,
    output logic         txsched_rtx_grant,
    output logic         txsched_rtx_discard,
    output logic         txsched_csr_host_grant
);

  typedef logic [SESS_IDX_W-1:0] index_t;

  // ---- Round robin -------------------------------------------------------------
  // First request after the pointer, wrapping to the lowest index

  typedef struct packed {
    logic   found;
    index_t index;
  } pick_t;

  function automatic pick_t round_robin(input logic [SESSIONS-1:0] request, input index_t pointer);
    pick_t                result;
    logic  [SESSIONS-1:0] above;
    for (int s = 0; s < SESSIONS; s++) begin
      above[s] = request[s] && (s > int'(pointer));
    end
    result.found = |request;
    result.index = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if ((|above) ? above[s] : request[s]) begin
        result.index = index_t'(s);
      end
    end
    return result;
  endfunction

  // ---- Sessions of this port -----------------------------------------------------

  logic [SESSIONS-1:0] on_port;
  logic [SESSIONS-1:0] ack_request;
  logic [SESSIONS-1:0] msg_request;
  logic [SESSIONS-1:0] msg_hold_q;
  logic [SESSIONS-1:0] unsettled;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      on_port[s] = (32'(session_hot[s].port) == PORT) && !inflight[s];
    end
  end

  assign ack_request = tcprx_txsched_ack_req & on_port;
  assign msg_request = session_txsched_req_valid & on_port & ~msg_hold_q;

  // ---- Grant decision -------------------------------------------------------------

  logic available;
  logic order_eligible;
  logic lower_open;
  logic rtx_eligible;
  logic ack_eligible;
  logic msg_eligible;
  logic grant_order;
  logic grant_rtx;
  logic grant_ack;
  logic grant_msg;
  logic grant_host;

  assign available = txspec_txsched_ready && top_ready;
  assign order_eligible = arm_port_order.valid && !inflight[arm_port_order.session[SESS_IDX_W-1:0]];
  assign grant_order = available && order_eligible;
  assign lower_open = available && !arm_port_reserve;
  assign grant_rtx = lower_open && rtx_eligible;
  assign grant_ack = lower_open && !rtx_eligible && ack_eligible;
  assign grant_msg = lower_open && !rtx_eligible && !ack_eligible && msg_eligible;
  assign grant_host     = lower_open && !rtx_eligible && !ack_eligible && !msg_eligible
                        && csr_txsched_host_req;

  assign port_arm_order_grant = grant_order;
  assign txsched_rtx_grant = grant_rtx;
  assign txsched_csr_host_grant = grant_host;

  // ---- Pure ACK candidate -------------------------------------------------------------

  logic   ack_cand_valid_q;
  index_t ack_cand_q;
  index_t ack_pointer_q;
  pick_t  ack_pick;

  assign ack_eligible = ack_cand_valid_q && ack_request[ack_cand_q];
  assign ack_pick     = round_robin(ack_request, ack_pointer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_cand_valid_q <= 1'b0;
      ack_cand_q       <= '0;
      ack_pointer_q    <= '0;
    end else if (grant_ack) begin
      ack_cand_valid_q <= 1'b0;
      ack_pointer_q    <= ack_cand_q;
    end else if (!ack_eligible) begin
      ack_cand_valid_q <= ack_pick.found;
      ack_cand_q       <= ack_pick.index;
    end
  end

  // ---- Session message candidate ---------------------------------------------------------
  // A candidate is checked in the cycle after it is picked and in every cycle
  // it waits, so a grant uses the send limit of the cycle before. A candidate
  // that fails its check gives up its turn.

  logic    msg_cand_valid_q;
  index_t  msg_cand_q;
  gy_txk_e msg_kind_q;
  logic    msg_checked_q;
  logic    msg_ok_q;
  index_t  msg_pointer_q;
  pick_t   msg_pick;
  logic    msg_keep;
  logic    msg_ok;
  logic    msg_fail;

  gy_sess_hot_t msg_hot;

  assign msg_pick = round_robin(msg_request, msg_pointer_q);
  assign msg_keep = msg_cand_valid_q && msg_request[msg_cand_q]
                 && (session_txsched_req_kind[msg_cand_q] == msg_kind_q);
  assign msg_hot = session_hot[msg_cand_q];

  // New data must fit the send limit. A keepalive needs nothing outstanding,
  // and a commit of the session not yet shown in SND.NXT counts as
  // outstanding. SYN, FIN, RST and probe are exempt.
  always_comb begin
    case (msg_kind_q)
      GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_HEARTBEAT:
      msg_ok = !unsettled[msg_cand_q] &&
          gy_fits_limit(msg_hot.send_limit, msg_hot.snd_nxt, gy_txk_msg_len(msg_kind_q));
      GY_TXK_KEEPALIVE: msg_ok = !unsettled[msg_cand_q] && (msg_hot.snd_una == msg_hot.snd_nxt);
      GY_TXK_SYN, GY_TXK_FIN, GY_TXK_RST, GY_TXK_ZWP: msg_ok = 1'b1;
      default: msg_ok = 1'b0;
    endcase
  end

  assign msg_eligible = msg_keep && msg_checked_q && msg_ok_q;
  assign msg_fail     = msg_keep && msg_checked_q && !msg_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_cand_valid_q <= 1'b0;
      msg_cand_q       <= '0;
      msg_kind_q       <= GY_TXK_HEARTBEAT;
      msg_pointer_q    <= '0;
    end else if (grant_msg || msg_fail) begin
      msg_cand_valid_q <= 1'b0;
      msg_pointer_q    <= msg_cand_q;
    end else if (!msg_keep) begin
      msg_cand_valid_q <= msg_pick.found;
      msg_cand_q       <= msg_pick.index;
      msg_kind_q       <= session_txsched_req_kind[msg_pick.index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_checked_q <= 1'b0;
      msg_ok_q      <= 1'b0;
    end else begin
      msg_checked_q <= msg_keep && !grant_msg && !msg_fail;
      msg_ok_q      <= msg_ok;
    end
  end

  // ---- Session message hold ---------------------------------------------------------
  // gy_session lowers a message request some cycles after the commit of its
  // frame, so a granted kind is not granted again for the session until its
  // request drops or changes kind.

  gy_txk_e [SESSIONS-1:0] msg_hold_kind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_hold_q      <= '0;
      msg_hold_kind_q <= '{default: GY_TXK_HEARTBEAT};
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (!session_txsched_req_valid[s] || (session_txsched_req_kind[s] != msg_hold_kind_q[s])) begin
          msg_hold_q[s] <= 1'b0;
        end
      end
      if (grant_msg) begin
        msg_hold_q[msg_cand_q]      <= 1'b1;
        msg_hold_kind_q[msg_cand_q] <= msg_kind_q;
      end
    end
  end

  // ---- Commits not yet in session_hot -------------------------------------------------
  // A commit that moves SND.NXT is held until session_hot shows it, and new
  // data of the session waits meanwhile, because its send-limit check reads
  // SND.NXT from session_hot. One entry a cycle is compared.

  localparam int unsigned SettleEntries = 4;
  localparam int unsigned SettleW = $clog2(SettleEntries);

  logic     [SettleEntries-1:0] settle_valid_q;
  gy_sess_t [SettleEntries-1:0] settle_session_q;
  gy_seq_t  [SettleEntries-1:0] settle_end_q;
  logic     [      SettleW-1:0] settle_check_q;
  logic     [      SettleW-1:0] settle_victim_q;
  logic     [      SettleW-1:0] settle_slot;
  logic                         settle_insert;
  gy_seq_t                      settle_end;
  gy_seq_t                      settle_gap;

  // A retransmission, keepalive or probe lies below SND.NXT. Inserting it
  // would overwrite the end of an unsettled commit of the session with a
  // lower one, and new data would then pass on a stale SND.NXT.
  assign settle_insert = txspec_commit.valid && txspec_commit.commit && ((gy_txk_new_data(
      txspec_commit.kind
  ) && (txspec_commit.len != '0)) || txspec_commit.syn || txspec_commit.fin);
  assign settle_end = txspec_commit.seq + gy_seq_t'(txspec_commit.len)
                    + gy_seq_t'(txspec_commit.syn) + gy_seq_t'(txspec_commit.fin);
  assign settle_gap = settle_end_q[settle_check_q]
                    - session_hot[settle_session_q[settle_check_q][SESS_IDX_W-1:0]].snd_nxt;

  always_comb begin
    settle_slot = settle_victim_q;
    for (int e = SettleEntries - 1; e >= 0; e--) begin
      if (!settle_valid_q[e]) begin
        settle_slot = SettleW'(e);
      end
    end
    for (int e = SettleEntries - 1; e >= 0; e--) begin
      if (settle_valid_q[e] && (settle_session_q[e] == txspec_commit.session)) begin
        settle_slot = SettleW'(e);
      end
    end
    unsettled = '0;
    for (int e = 0; e < SettleEntries; e++) begin
      if (settle_valid_q[e]) begin
        unsettled[settle_session_q[e][SESS_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_valid_q   <= '0;
      settle_session_q <= '0;
      settle_end_q     <= '0;
      settle_check_q   <= '0;
      settle_victim_q  <= '0;
    end else begin
      settle_check_q <= settle_check_q + 1'b1;
      if (settle_valid_q[settle_check_q] && (settle_gap[GY_SEQ_W-1] || (settle_gap == '0))) begin
        settle_valid_q[settle_check_q] <= 1'b0;
      end
      if (settle_insert) begin
        settle_victim_q               <= settle_victim_q + 1'b1;
        settle_valid_q[settle_slot]   <= 1'b1;
        settle_session_q[settle_slot] <= txspec_commit.session;
        settle_end_q[settle_slot]     <= settle_end;
      end
    end
  end

  // ---- Retransmission --------------------------------------------------------------------
  // The range check takes three cycles: capture, offsets from SND.UNA and
  // compare. A segment must start in [SND.UNA, SND.NXT) and end at or below
  // both SND.NXT and the send limit. A result is used only while the staged
  // segment is unchanged and SND.UNA and the send limit were still the
  // captured values in the cycle before, and a staging buffer is taken again
  // only after it drops or changes.

  gy_rtx_stage_t stage;
  index_t        stage_index;
  gy_sess_hot_t  stage_hot;
  logic          stage_on_port;
  logic          rtx_armed_q;
  gy_rtx_stage_t rtx_last_q;
  logic          rtx_done;

  assign stage         = rtx_txsched_stage;
  assign stage_index   = stage.session[SESS_IDX_W-1:0];
  assign stage_hot     = session_hot[stage_index];
  assign stage_on_port = (32'(stage.session) < SESSIONS) && (32'(stage_hot.port) == PORT);

  typedef struct packed {
    gy_sess_t session;
    gy_seq_t  seq;
    gy_len_t  len;
  } rtx_key_t;

  typedef struct packed {
    rtx_key_t key;
    gy_seq_t  una;
  } rtx_seg_t;

  rtx_key_t stage_key;

  assign stage_key.session = stage.session;
  assign stage_key.seq     = stage.seq;
  assign stage_key.len     = stage.len;

  // Capture, cycle C
  logic     rtx_c_valid_q;
  rtx_seg_t rtx_c_seg_q;
  gy_seq_t  rtx_c_nxt_q;
  gy_seq_t  rtx_c_limit_q;

  // Offsets from SND.UNA, cycle A
  logic     rtx_a_valid_q;
  rtx_seg_t rtx_a_seg_q;
  gy_seq_t  rtx_a_start_q;
  gy_seq_t  rtx_a_end_q;
  gy_seq_t  rtx_a_span_q;
  gy_seq_t  rtx_a_room_q;
  gy_seq_t  rtx_a_limit_q;

  // Range result, cycle B
  logic     rtx_b_valid_q;
  logic     rtx_b_ok_q;
  logic     rtx_b_una_same_q;
  logic     rtx_b_limit_same_q;
  rtx_key_t rtx_b_key_q;

  logic     rtx_fresh;

  assign rtx_fresh = rtx_armed_q && rtx_b_valid_q && rtx_b_una_same_q && rtx_b_limit_same_q
                  && stage.valid && (stage_key == rtx_b_key_q);

  // A segment cut untagged does not fit a 256-byte frame once the tag is on.
  // It is discarded and cut again from SND.UNA with the new tag.
  logic rtx_fits_tag;
  logic rtx_ok;

  assign rtx_fits_tag = !arm_port_vlan[rtx_b_key_q.session[SESS_IDX_W-1:0]]
                     || (rtx_b_key_q.len <= gy_len_t'(GY_RTX_PAY_TAGGED));
  assign rtx_ok = rtx_b_ok_q && rtx_fits_tag;

  assign rtx_eligible = rtx_fresh && rtx_ok && !inflight[rtx_b_key_q.session[SESS_IDX_W-1:0]];
  assign txsched_rtx_discard = rtx_fresh && !rtx_ok;
  assign rtx_done = grant_rtx || txsched_rtx_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_armed_q   <= 1'b1;
      rtx_last_q    <= '0;
      rtx_c_valid_q <= 1'b0;
      rtx_a_valid_q <= 1'b0;
      rtx_b_valid_q <= 1'b0;
    end else begin
      if (rtx_done) begin
        rtx_armed_q <= 1'b0;
        rtx_last_q  <= stage;
      end else if (!stage.valid || (stage.session != rtx_last_q.session)
                   || (stage.seq != rtx_last_q.seq) || (stage.len != rtx_last_q.len)) begin
        rtx_armed_q <= 1'b1;
      end
      rtx_c_valid_q <= stage.valid && stage_on_port && rtx_armed_q && !rtx_done;
      rtx_a_valid_q <= rtx_c_valid_q && stage.valid && (stage_key == rtx_c_seg_q.key) && !rtx_done;
      rtx_b_valid_q <= rtx_a_valid_q && stage.valid && (stage_key == rtx_a_seg_q.key) && !rtx_done;
    end
  end

  always_ff @(posedge clk) begin
    rtx_c_seg_q.key <= stage_key;
    rtx_c_seg_q.una <= stage_hot.snd_una;
    rtx_c_nxt_q <= stage_hot.snd_nxt;
    rtx_c_limit_q <= stage_hot.send_limit;

    rtx_a_seg_q <= rtx_c_seg_q;
    rtx_a_start_q <= rtx_c_seg_q.key.seq - rtx_c_seg_q.una;
    rtx_a_end_q <= rtx_c_seg_q.key.seq + gy_seq_t'(rtx_c_seg_q.key.len) - rtx_c_seg_q.una;
    rtx_a_span_q <= rtx_c_nxt_q - rtx_c_seg_q.una;
    rtx_a_room_q <= rtx_c_limit_q - rtx_c_seg_q.una;
    rtx_a_limit_q <= rtx_c_limit_q;

    rtx_b_key_q <= rtx_a_seg_q.key;
    rtx_b_una_same_q <= (session_hot[rtx_a_seg_q.key.session[SESS_IDX_W-1:0]].snd_una
                         == rtx_a_seg_q.una);
    rtx_b_limit_same_q <= (session_hot[rtx_a_seg_q.key.session[SESS_IDX_W-1:0]].send_limit
                           == rtx_a_limit_q);
    rtx_b_ok_q  <= (rtx_a_start_q < rtx_a_span_q) && (rtx_a_end_q <= rtx_a_span_q)
                 && (rtx_a_end_q <= rtx_a_room_q) && (rtx_a_seg_q.key.len != '0);
  end

  // ---- Grant to the assembler --------------------------------------------------------------

  always_comb begin
    txsched_txspec_grant       = '0;
    txsched_txspec_grant.valid = grant_order || grant_rtx || grant_ack || grant_msg || grant_host;
    txsched_txspec_grant.kind  = GY_TXK_HOST;
    if (grant_order) begin
      txsched_txspec_grant.kind      = GY_TXK_ORDER;
      txsched_txspec_grant.session   = arm_port_order.session;
      txsched_txspec_grant.tpl       = arm_port_order.tpl;
      txsched_txspec_grant.clid      = arm_port_order.clid;
      txsched_txspec_grant.orig_clid = arm_port_order.orig_clid;
      txsched_txspec_grant.tpl_written = arm_port_order.tpl_written;
    end else if (grant_rtx) begin
      txsched_txspec_grant.kind    = GY_TXK_RTX;
      txsched_txspec_grant.session = rtx_b_key_q.session;
    end else if (grant_ack) begin
      txsched_txspec_grant.kind    = GY_TXK_ACK;
      txsched_txspec_grant.session = gy_sess_t'(ack_cand_q);
    end else if (grant_msg) begin
      txsched_txspec_grant.kind    = msg_kind_q;
      txsched_txspec_grant.session = gy_sess_t'(msg_cand_q);
    end
  end

  logic unused_port;
  assign unused_port = ^{arm_port_order.kind, stage.pay_sum, stage_hot.tcp_state,
                         stage_hot.ven_state, stage_hot.arm_ok,
                         stage_hot.out_vseq, stage_hot.in_vseq, msg_hot.tcp_state,
                         msg_hot.ven_state, msg_hot.port, msg_hot.arm_ok,
                         msg_hot.out_vseq, msg_hot.in_vseq, rtx_last_q.valid,
                         rtx_last_q.pay_sum,
                         txspec_commit.port, txspec_commit.ack_num,
                         txspec_commit.sequenced, txspec_commit.vseq, txspec_commit.clid,
                         txspec_commit.status, txspec_commit.ts};

endmodule
