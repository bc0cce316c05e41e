// =============================================================================
// gy_txsched_fwd.sv : Port commits and frame in flight for arm checks
// =============================================================================

module gy_txsched_fwd
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_LARGE_SESSIONS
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

  // ---- Recent commits -------------------------------------------------------------
  // An entry that never settles is dropped after 255 cycles, which at worst
  // lets one arm pass to a go-deadline abort.

  logic     recent_arm_vseq_valid;
  gy_vseq_t recent_arm_out_vseq;

  gy_txspec_recent #(
      .SESSIONS(SESSIONS),
      .VSEQ    (1'b0)
  ) u_recent (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .session_hot           (session_hot),
      .txspec_commit         (txspec_commit),
      .read_recent_session   (arm_fwd_session),
      .recent_read_hit       (fwd_arm_hit),
      .recent_read_snd_nxt   (fwd_arm_snd_nxt),
      .recent_read_vseq_valid(recent_arm_vseq_valid),
      .recent_read_out_vseq  (recent_arm_out_vseq)
  );

  // ---- Frame in flight ----------------------------------------------------------------
  // A port builds one frame at a time. A session message commits unless a
  // close of its session drops it, and a closed session refuses every arm,
  // so the bytes it adds to SND.NXT are known from its grant. Orders are left
  // to the arm stage, which knows their fate.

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

  assign fwd_arm_flight_len = (flight_valid_q && (flight_session_q == arm_fwd_session))
                            ? flight_len_q : '0;

  logic unused_fwd;
  assign unused_fwd = ^{recent_arm_vseq_valid, recent_arm_out_vseq, txsched_txspec_grant.tpl,
                        txsched_txspec_grant.clid, txsched_txspec_grant.orig_clid,
                        txsched_txspec_grant.tpl_written};

endmodule
