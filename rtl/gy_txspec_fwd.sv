// =============================================================================
// gy_txspec_fwd.sv : Own commits not yet seen in session_hot
// =============================================================================

module gy_txspec_fwd
  import gy_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    input gy_sess_hot_t  [SESSIONS-1:0] session_hot,
    input gy_tx_commit_t                txspec_commit,

    // ---- Read for the frame being built ------------------------------------------
    input  gy_sess_t asm_fwd_session,
    output gy_seq_t  fwd_asm_snd_nxt,
    output gy_vseq_t fwd_asm_out_vseq
);

  // gy_session applies a commit to session_hot several cycles after the
  // broadcast, later than the next frame of the same session can read it.
  // Each commit that moves SND.NXT or the outbound venue sequence is held
  // here until session_hot has caught up, and a read takes the held value.
  // Only this port's commits move those two fields of its sessions, so the
  // held value is never older than session_hot. A port commits at most one
  // frame in eight cycles, so four entries cover any session latency below
  // 32 cycles; an entry that never settles is dropped after 255 cycles.
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam logic [7:0] AgeMax = 8'd255;

  typedef struct packed {
    logic       valid;
    gy_sess_t   session;
    gy_seq_t    end_seq;
    logic       vseq_valid;
    gy_vseq_t   vseq_next;
    logic [7:0] age;
  } entry_t;

  entry_t [Entries-1:0] entry_q;

  function automatic logic seq_after(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return !diff[31] && (diff != '0);
  endfunction

  // ---- Insert -----------------------------------------------------------------------

  logic                  insert;
  gy_seq_t               insert_end;
  logic    [Entries-1:0] insert_hit;
  logic    [Entries-1:0] insert_free;
  logic    [ EntryW-1:0] insert_slot;
  logic    [ EntryW-1:0] victim_q;

  assign insert = txspec_commit.valid && txspec_commit.commit
               && ((txspec_commit.len != '0) || txspec_commit.syn || txspec_commit.fin
                   || txspec_commit.sequenced);
  assign insert_end = txspec_commit.seq + gy_seq_t'(txspec_commit.len)
                    + gy_seq_t'(txspec_commit.syn) + gy_seq_t'(txspec_commit.fin);

  always_comb begin
    insert_slot = victim_q;
    for (int e = 0; e < Entries; e++) begin
      insert_hit[e]  = entry_q[e].valid && (entry_q[e].session == txspec_commit.session);
      insert_free[e] = !entry_q[e].valid;
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (insert_free[e]) begin
        insert_slot = EntryW'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (insert_hit[e]) begin
        insert_slot = EntryW'(e);
      end
    end
  end

  // ---- Release ----------------------------------------------------------------------
  // One entry a cycle is compared with session_hot of its session

  logic         [EntryW-1:0] check_q;
  gy_sess_hot_t              check_hot;
  logic                      settled;

  assign check_hot = session_hot[entry_q[check_q].session[SESS_IDX_W-1:0]];
  assign settled = !seq_after(
      entry_q[check_q].end_seq, check_hot.snd_nxt
  ) && (!entry_q[check_q].vseq_valid || !seq_after(
      entry_q[check_q].vseq_next, check_hot.out_vseq
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q  <= '0;
      check_q  <= '0;
      victim_q <= '0;
    end else begin
      check_q <= check_q + 1'b1;
      for (int e = 0; e < Entries; e++) begin
        if (entry_q[e].valid) begin
          entry_q[e].age <= (entry_q[e].age == AgeMax) ? AgeMax : entry_q[e].age + 1'b1;
          if (entry_q[e].age == AgeMax) begin
            entry_q[e].valid <= 1'b0;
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
        if (txspec_commit.sequenced) begin
          entry_q[insert_slot].vseq_valid <= 1'b1;
          entry_q[insert_slot].vseq_next  <= txspec_commit.vseq + 1'b1;
        end else if (!(|insert_hit)) begin
          entry_q[insert_slot].vseq_valid <= 1'b0;
        end
      end
    end
  end

  // ---- Read ---------------------------------------------------------------------------

  gy_sess_hot_t read_hot;

  assign read_hot = session_hot[asm_fwd_session[SESS_IDX_W-1:0]];

  always_comb begin
    fwd_asm_snd_nxt  = read_hot.snd_nxt;
    fwd_asm_out_vseq = read_hot.out_vseq;
    for (int e = 0; e < Entries; e++) begin
      if (entry_q[e].valid && (entry_q[e].session == asm_fwd_session)) begin
        fwd_asm_snd_nxt = entry_q[e].end_seq;
        if (entry_q[e].vseq_valid) begin
          fwd_asm_out_vseq = entry_q[e].vseq_next;
        end
      end
    end
  end

  logic unused_fwd;
  assign unused_fwd = ^{check_hot.tcp_state, check_hot.ven_state, check_hot.port,
                        check_hot.arm_ok, check_hot.snd_una, check_hot.send_limit,
                        check_hot.in_vseq, read_hot.tcp_state, read_hot.ven_state,
                        read_hot.port, read_hot.arm_ok, read_hot.snd_una, read_hot.send_limit,
                        read_hot.in_vseq, txspec_commit.port, txspec_commit.kind,
                        txspec_commit.ack_num, txspec_commit.clid, txspec_commit.status,
                        txspec_commit.ts};

endmodule
