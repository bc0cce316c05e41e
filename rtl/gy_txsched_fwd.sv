// =============================================================================
// gy_txsched_fwd.sv : Port commits and frame in flight for arm checks
// =============================================================================

module gy_txsched_fwd
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    input gy_sess_hot_t  [SESSIONS-1:0] session_hot,
    input gy_tx_grant_t                 txsched_txspec_grant,
    input gy_tx_commit_t                txspec_commit,

    // ---- Read for the arm in its cycle 1 ------------------------------------------
    input  gy_sess_t arm_fwd_session,
    output logic     fwd_arm_hit,
    output gy_seq_t  fwd_arm_snd_nxt,
    output gy_len_t  fwd_arm_flight_len
);

  // session_hot shows a commit several cycles after its broadcast. Each
  // commit that moves SND.NXT is held here until session_hot has caught up.
  // A port commits at most one frame in eight cycles, so four entries cover
  // a session latency of 32 cycles. An entry that never settles is dropped
  // after 255 cycles, which at worst lets one arm pass to a go-deadline abort.
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam logic [7:0] AgeMax = 8'd255;

  typedef struct packed {
    logic       valid;
    gy_sess_t   session;
    gy_seq_t    end_seq;
    logic [7:0] age;
  } entry_t;

  entry_t [Entries-1:0] entry_q;

  function automatic logic seq_after(input gy_seq_t a, input gy_seq_t b);
    gy_seq_t diff;
    diff = a - b;
    return !diff[GY_SEQ_W-1] && (diff != '0);
  endfunction

  // ---- Insert -----------------------------------------------------------------------
  // Retransmissions, keepalives and probes lie below SND.NXT and are left out.

  logic                  moves_nxt;
  logic                  insert;
  gy_seq_t               insert_end;
  logic    [Entries-1:0] insert_hit;
  logic    [ EntryW-1:0] insert_slot;
  logic    [ EntryW-1:0] victim_q;

  assign moves_nxt = (gy_txk_new_data(txspec_commit.kind) && (txspec_commit.len != '0))
                  || txspec_commit.syn || txspec_commit.fin;
  assign insert = txspec_commit.valid && txspec_commit.commit && moves_nxt;
  assign insert_end = txspec_commit.seq + gy_seq_t'(txspec_commit.len)
                    + gy_seq_t'(txspec_commit.syn) + gy_seq_t'(txspec_commit.fin);

  always_comb begin
    insert_slot = victim_q;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!entry_q[e].valid) begin
        insert_slot = EntryW'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      insert_hit[e] = entry_q[e].valid && (entry_q[e].session == txspec_commit.session);
      if (insert_hit[e]) begin
        insert_slot = EntryW'(e);
      end
    end
  end

  // ---- Release ----------------------------------------------------------------------

  logic         [EntryW-1:0] check_q;
  gy_sess_hot_t              check_hot;
  logic                      settled;

  assign check_hot = session_hot[entry_q[check_q].session[SESS_IDX_W-1:0]];
  assign settled   = !seq_after(entry_q[check_q].end_seq, check_hot.snd_nxt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q  <= '0;
      check_q  <= '0;
      victim_q <= '0;
    end else begin
      check_q <= check_q + 1'b1;
      for (int e = 0; e < Entries; e++) begin
        if (entry_q[e].valid) begin
          if (entry_q[e].age == AgeMax) begin
            entry_q[e].valid <= 1'b0;
          end else begin
            entry_q[e].age <= entry_q[e].age + 1'b1;
          end
        end
      end
      if (entry_q[check_q].valid && settled) begin
        entry_q[check_q].valid <= 1'b0;
      end
      if (insert) begin
        victim_q                     <= victim_q + 1'b1;
        entry_q[insert_slot].valid   <= 1'b1;
        entry_q[insert_slot].session <= txspec_commit.session;
        entry_q[insert_slot].end_seq <= insert_end;
        entry_q[insert_slot].age     <= '0;
      end
    end
  end

  // ---- Frame in flight ----------------------------------------------------------------
  // A port builds one frame at a time. A session message always commits, so
  // the bytes it adds to SND.NXT are known from its grant. Orders are left to
  // the arm stage, which knows their fate.

  logic     flight_valid_q;
  gy_sess_t flight_session_q;
  gy_len_t  flight_len_q;
  gy_len_t  grant_len;

  always_comb begin
    case (txsched_txspec_grant.kind)
      GY_TXK_LOGIN, GY_TXK_LOGOUT, GY_TXK_HEARTBEAT:
      grant_len = gy_txk_msg_len(txsched_txspec_grant.kind);
      GY_TXK_SYN, GY_TXK_FIN: grant_len = gy_len_t'(1);
      default: grant_len = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q   <= 1'b0;
      flight_session_q <= '0;
      flight_len_q     <= '0;
    end else if (txsched_txspec_grant.valid) begin
      flight_valid_q   <= (grant_len != '0);
      flight_session_q <= txsched_txspec_grant.session;
      flight_len_q     <= grant_len;
    end else if (txspec_commit.valid) begin
      flight_valid_q <= 1'b0;
    end
  end

  // ---- Read ---------------------------------------------------------------------------

  always_comb begin
    fwd_arm_hit     = 1'b0;
    fwd_arm_snd_nxt = '0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_q[e].valid && (entry_q[e].session == arm_fwd_session)) begin
        fwd_arm_hit     = 1'b1;
        fwd_arm_snd_nxt = entry_q[e].end_seq;
      end
    end
    fwd_arm_flight_len = (flight_valid_q && (flight_session_q == arm_fwd_session))
                       ? flight_len_q : '0;
  end

  logic unused_fwd;
  assign unused_fwd = ^{check_hot.tcp_state, check_hot.ven_state, check_hot.port,
                        check_hot.arm_ok, check_hot.snd_una, check_hot.send_limit,
                        check_hot.out_vseq, check_hot.in_vseq,
                        txsched_txspec_grant.tpl, txsched_txspec_grant.clid,
                        txsched_txspec_grant.orig_clid, txspec_commit.port,
                        txspec_commit.ack_num, txspec_commit.sequenced, txspec_commit.vseq,
                        txspec_commit.clid, txspec_commit.status, txspec_commit.ts};

endmodule
