// =============================================================================
// gy_txspec_recent_chk.sv : Bound assertions for gy_txspec_recent
// =============================================================================

module gy_txspec_recent_chk
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter int unsigned SESSIONS = GY_LARGE_SESSIONS,
    parameter bit          VSEQ     = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input gy_tx_commit_t          txspec_commit,
    // internal
    input logic                   insert,
    input logic             [1:0] insert_slot,
    input gy_seq_t                insert_end,
    input gy_recent_entry_t [3:0] entry_q
);

  logic unused_chk;
  assign unused_chk = ^{txspec_commit.port, txspec_commit.seq, txspec_commit.len,
                        txspec_commit.fin, txspec_commit.ack_num, txspec_commit.sequenced,
                        txspec_commit.vseq, txspec_commit.clid, txspec_commit.status,
                        txspec_commit.ts, VSEQ, SESSIONS};

  // ---- Inserted kinds ---------------------------------------------------------------

  logic below_nxt_kind;

  assign below_nxt_kind = (txspec_commit.kind == GY_TXK_RTX)
                       || (txspec_commit.kind == GY_TXK_KEEPALIVE)
                       || (txspec_commit.kind == GY_TXK_ZWP) || (txspec_commit.kind == GY_TXK_ACK)
                       || (txspec_commit.kind == GY_TXK_RST) || (txspec_commit.kind == GY_TXK_HOST);

  a_below_nxt_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_commit.valid && below_nxt_kind) |-> !insert);

  a_abort_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txspec_commit.valid && !txspec_commit.commit) |-> !insert);

  // ---- Held end ---------------------------------------------------------------------
  // A new SYN starts a new sequence space and may replace a higher end.

  for (genvar e = 0; e < 4; e++) begin : g_entry
    logic same_session;

    assign same_session = entry_q[e].valid && (entry_q[e].session == txspec_commit.session);

    a_end_never_lower :
    assert property (@(posedge clk) disable iff (!rst_n)
      (insert && (insert_slot == 2'(e)) && same_session && !txspec_commit.syn)
      |-> !($signed(
        entry_q[e].end_seq - insert_end
    ) > 0));
  end : g_entry

endmodule

`ifndef SYNTHESIS
bind gy_txspec_recent gy_txspec_recent_chk #(
    .SESSIONS(SESSIONS),
    .VSEQ    (VSEQ)
) u_recent_chk (.*);
`endif
