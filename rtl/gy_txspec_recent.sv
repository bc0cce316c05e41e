// =============================================================================
// gy_txspec_recent.sv : Recent own commits of one port
// =============================================================================

module gy_txspec_recent
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  bit          VSEQ       = 1'b1,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    input gy_sess_hot_t  [SESSIONS-1:0] session_hot,
    input gy_tx_commit_t                txspec_commit,

    // ---- Read ------------------------------------------------------------------
    input  gy_sess_t read_recent_session,
    output logic     recent_read_hit,
    output gy_seq_t  recent_read_snd_nxt,
    output logic     recent_read_vseq_valid,
    output gy_vseq_t recent_read_out_vseq
);

  // session_hot shows a commit several cycles after its broadcast. Each
  // commit that moves SND.NXT is held here until session_hot has caught up.
  // Only this port's commits move SND.NXT and the outbound venue sequence of
  // its sessions, and a port commits at most one frame in eight cycles, so
  // four entries cover a session latency of 32 cycles. An entry that never
  // settles is dropped after 255 cycles.
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam logic [7:0] AgeMax = 8'd255;

  gy_recent_entry_t [Entries-1:0] entry_q;

  function automatic logic seq_after(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return !diff[31] && (diff != '0);
  endfunction

  // ---- Insert -----------------------------------------------------------------------
  // Retransmissions, keepalives and probes end at or below SND.NXT. Taking
  // one in would lower the held end, and the next new-data frame would reuse
  // sequence space, so only commits that move SND.NXT are inserted.

  logic                  moves_nxt;
  logic                  insert;
  gy_seq_t               insert_end;
  logic    [Entries-1:0] insert_hit;
  logic    [ EntryW-1:0] insert_slot;
  logic    [ EntryW-1:0] victim_q;

  assign moves_nxt = (gy_txk_new_data(
      txspec_commit.kind
  ) && (txspec_commit.len != '0)) || txspec_commit.syn || txspec_commit.fin;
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
  // One entry a cycle is compared with session_hot of its session

  logic         [EntryW-1:0] check_q;
  gy_sess_hot_t              check_hot;
  logic                      vseq_settled;
  logic                      settled;

  assign check_hot = session_hot[entry_q[check_q].session[SESS_IDX_W-1:0]];
  assign vseq_settled = !VSEQ || !entry_q[check_q].vseq_valid || !seq_after(
      entry_q[check_q].vseq_next, check_hot.out_vseq
  );
  assign settled = !seq_after(entry_q[check_q].end_seq, check_hot.snd_nxt) && vseq_settled;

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
        if (VSEQ && txspec_commit.sequenced) begin
          entry_q[insert_slot].vseq_valid <= 1'b1;
          entry_q[insert_slot].vseq_next  <= txspec_commit.vseq + 1'b1;
        end else if (!(|insert_hit)) begin
          entry_q[insert_slot].vseq_valid <= 1'b0;
        end
      end
    end
  end

  // ---- Read ---------------------------------------------------------------------------

  always_comb begin
    recent_read_hit        = 1'b0;
    recent_read_snd_nxt    = '0;
    recent_read_vseq_valid = 1'b0;
    recent_read_out_vseq   = '0;
    for (int e = 0; e < Entries; e++) begin
      if (entry_q[e].valid && (entry_q[e].session == read_recent_session)) begin
        recent_read_hit        = 1'b1;
        recent_read_snd_nxt    = entry_q[e].end_seq;
        recent_read_vseq_valid = VSEQ && entry_q[e].vseq_valid;
        recent_read_out_vseq   = entry_q[e].vseq_next;
      end
    end
  end

  logic unused_recent;
  assign unused_recent = ^{check_hot.tcp_state, check_hot.ven_state, check_hot.port,
                           check_hot.arm_ok, check_hot.snd_una, check_hot.send_limit,
                           check_hot.in_vseq, txspec_commit.port, txspec_commit.ack_num,
                           txspec_commit.clid, txspec_commit.status, txspec_commit.ts};

endmodule
