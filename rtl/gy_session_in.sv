// =============================================================================
// gy_session_in.sv : Session event queues and pipeline arbiter
// =============================================================================

module gy_session_in
  import gy_pkg::*;
  import gy_session_pkg::*;
#(
    parameter int unsigned PORTS     = 2,
    parameter int unsigned SEG_DEPTH = 4,
    parameter int unsigned TXC_DEPTH = 4,
    parameter int unsigned FRC_DEPTH = 8,
    parameter int unsigned REC_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic issue_enable,

    // ---- Event sources -------------------------------------------------------------
    input  gy_rx_seg_t       [PORTS-1:0] tcprx_session_seg,
    input  gy_tx_commit_t    [PORTS-1:0] txspec_commit,
    input  gy_frame_commit_t [PORTS-1:0] frame_session_commit,
    input  logic             [PORTS-1:0] frame_session_rec_valid,
    input  gy_vrec_t         [PORTS-1:0] frame_session_rec,
    output logic             [PORTS-1:0] session_frame_rec_ready,

    input  logic      flag_in_valid,
    input  gy_ss_ev_t flag_in_ev,
    output logic      flag_in_take,

    // ---- Issue -----------------------------------------------------------------------
    output logic      in_pipe_valid,
    output gy_ss_ev_t in_pipe_ev,

    // ---- Queue status for the checker ------------------------------------------------
    output logic [PORTS-1:0]                      seg_overflow,
    output logic [PORTS-1:0]                      txc_overflow,
    output logic [PORTS-1:0]                      frc_overflow,
    output logic [PORTS-1:0][$clog2(SEG_DEPTH):0] seg_count,
    output logic [PORTS-1:0][$clog2(TXC_DEPTH):0] txc_count,
    output logic [PORTS-1:0][$clog2(FRC_DEPTH):0] frc_count
);

  // Queues 3p, 3p+1 and 3p+2 are segment, commit and frame commit of port p.
  // They take every free slot. Venue records and the flag candidate share
  // what is left.
  localparam int unsigned Fast = 3 * PORTS;
  localparam int unsigned Slow = PORTS + 1;
  localparam int unsigned FastW = $clog2(Fast);
  localparam int unsigned SlowW = (Slow > 1) ? $clog2(Slow) : 1;

  // ---- Queues ----------------------------------------------------------------------

  logic       [PORTS-1:0]                      seg_push;
  logic       [PORTS-1:0]                      seg_empty;
  logic       [PORTS-1:0]                      seg_full;
  logic       [PORTS-1:0]                      seg_pop;
  gy_rx_seg_t [PORTS-1:0]                      seg_head;

  logic       [PORTS-1:0]                      txc_push;
  logic       [PORTS-1:0]                      txc_empty;
  logic       [PORTS-1:0]                      txc_full;
  logic       [PORTS-1:0]                      txc_pop;
  gy_ss_txc_t [PORTS-1:0]                      txc_entry;
  gy_ss_txc_t [PORTS-1:0]                      txc_head;

  logic       [PORTS-1:0]                      frc_push;
  logic       [PORTS-1:0]                      frc_empty;
  logic       [PORTS-1:0]                      frc_full;
  logic       [PORTS-1:0]                      frc_pop;
  gy_ss_frc_t [PORTS-1:0]                      frc_entry;
  gy_ss_frc_t [PORTS-1:0]                      frc_head;

  logic       [PORTS-1:0][$clog2(SEG_DEPTH):0] seg_committed;
  logic       [PORTS-1:0][$clog2(TXC_DEPTH):0] txc_committed;
  logic       [PORTS-1:0][$clog2(FRC_DEPTH):0] frc_committed;
  logic       [PORTS-1:0][$clog2(REC_DEPTH):0] rec_count;
  logic       [PORTS-1:0][$clog2(REC_DEPTH):0] rec_committed;
  logic                                        unused_count;

  assign unused_count = ^{seg_committed, txc_committed, frc_committed, rec_count, rec_committed};

  logic     [PORTS-1:0] rec_push;
  logic     [PORTS-1:0] rec_empty;
  logic     [PORTS-1:0] rec_full;
  logic     [PORTS-1:0] rec_pop;
  gy_vrec_t [PORTS-1:0] rec_head;

  for (genvar p = 0; p < PORTS; p++) begin : g_queue
    // Pure ACK and host commits change no session state and are not queued
    assign txc_push[p] = txspec_commit[p].valid && txspec_commit[p].commit && (gy_ss_is_request(
        txspec_commit[p].kind
    ) || (txspec_commit[p].kind == GY_TXK_ORDER) || (txspec_commit[p].kind == GY_TXK_RTX));

    always_comb begin
      txc_entry[p].session = txspec_commit[p].session;
      txc_entry[p].txk = txspec_commit[p].kind;
      txc_entry[p].end_seq   = txspec_commit[p].seq + GY_SEQ_W'(txspec_commit[p].len)
                             + GY_SEQ_W'(txspec_commit[p].syn) + GY_SEQ_W'(txspec_commit[p].fin);
      txc_entry[p].new_data = gy_ss_is_new_data(txspec_commit[p].kind);
      txc_entry[p].sequenced = txspec_commit[p].sequenced;
    end

    assign frc_push[p] = frame_session_commit[p].valid
                      && ((frame_session_commit[p].seq_count != '0)
                          || frame_session_commit[p].activity
                          || frame_session_commit[p].frame_err);

    always_comb begin
      frc_entry[p].session   = frame_session_commit[p].session;
      frc_entry[p].seq_count = frame_session_commit[p].seq_count;
      frc_entry[p].activity  = frame_session_commit[p].activity;
      frc_entry[p].frame_err = frame_session_commit[p].frame_err;
    end

    assign seg_push[p] = tcprx_session_seg[p].valid;
    assign rec_push[p] = frame_session_rec_valid[p] && !rec_full[p];

    assign session_frame_rec_ready[p] = !rec_full[p];

    // A queue that would overflow keeps its contents and drops the new entry
    assign seg_overflow[p] = seg_push[p] && seg_full[p];
    assign txc_overflow[p] = txc_push[p] && txc_full[p];
    assign frc_overflow[p] = frc_push[p] && frc_full[p];

    gy_fifo #(
        .WIDTH($bits(gy_rx_seg_t)),
        .DEPTH(SEG_DEPTH)
    ) u_seg_fifo (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (seg_push[p] && !seg_full[p]),
        .push_data      (tcprx_session_seg[p]),
        .full           (seg_full[p]),
        .pop            (seg_pop[p]),
        .pop_data       (seg_head[p]),
        .empty          (seg_empty[p]),
        .count          (seg_count[p]),
        .committed_count(seg_committed[p]),
        .mark           (1'b0),
        .rollback       (1'b0),
        .commit         (1'b0)
    );

    gy_fifo #(
        .WIDTH($bits(gy_ss_txc_t)),
        .DEPTH(TXC_DEPTH)
    ) u_txc_fifo (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (txc_push[p] && !txc_full[p]),
        .push_data      (txc_entry[p]),
        .full           (txc_full[p]),
        .pop            (txc_pop[p]),
        .pop_data       (txc_head[p]),
        .empty          (txc_empty[p]),
        .count          (txc_count[p]),
        .committed_count(txc_committed[p]),
        .mark           (1'b0),
        .rollback       (1'b0),
        .commit         (1'b0)
    );

    gy_fifo #(
        .WIDTH($bits(gy_ss_frc_t)),
        .DEPTH(FRC_DEPTH)
    ) u_frc_fifo (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (frc_push[p] && !frc_full[p]),
        .push_data      (frc_entry[p]),
        .full           (frc_full[p]),
        .pop            (frc_pop[p]),
        .pop_data       (frc_head[p]),
        .empty          (frc_empty[p]),
        .count          (frc_count[p]),
        .committed_count(frc_committed[p]),
        .mark           (1'b0),
        .rollback       (1'b0),
        .commit         (1'b0)
    );

    gy_fifo #(
        .WIDTH($bits(gy_vrec_t)),
        .DEPTH(REC_DEPTH)
    ) u_rec_fifo (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (rec_push[p]),
        .push_data      (frame_session_rec[p]),
        .full           (rec_full[p]),
        .pop            (rec_pop[p]),
        .pop_data       (rec_head[p]),
        .empty          (rec_empty[p]),
        .count          (rec_count[p]),
        .committed_count(rec_committed[p]),
        .mark           (1'b0),
        .rollback       (1'b0),
        .commit         (1'b0)
    );
  end

  // ---- Arbiter -----------------------------------------------------------------------

  logic [ Fast-1:0] fast_req;
  logic [ Slow-1:0] slow_req;
  logic [FastW-1:0] fast_ptr_q;
  logic [SlowW-1:0] slow_ptr_q;
  logic             fast_found;
  logic [FastW-1:0] fast_pick;
  logic             slow_found;
  logic [SlowW-1:0] slow_pick;

  // A framing error waits for every venue record already committed, so the
  // records of its own segment are taken before the logout or reset
  logic err_behind_rec;

  assign err_behind_rec = (flag_in_ev.kind == GY_SS_EV_ERR)
                       && ((rec_empty != '1) || (frame_session_rec_valid != '0));

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      fast_req[3*p]   = !seg_empty[p];
      fast_req[3*p+1] = !txc_empty[p];
      fast_req[3*p+2] = !frc_empty[p];
      slow_req[p]     = !rec_empty[p];
    end
    slow_req[PORTS] = flag_in_valid && !err_behind_rec;
    if (!issue_enable) begin
      fast_req = '0;
      slow_req = '0;
    end
  end

  // First request at or after the pointer, else the first request
  always_comb begin
    fast_found = 1'b0;
    fast_pick  = '0;
    for (int i = Fast - 1; i >= 0; i--) begin
      if (fast_req[i]) begin
        fast_found = 1'b1;
        fast_pick  = FastW'(i);
      end
    end
    for (int i = Fast - 1; i >= 0; i--) begin
      if (fast_req[i] && (i >= 32'(fast_ptr_q))) begin
        fast_pick = FastW'(i);
      end
    end

    slow_found = 1'b0;
    slow_pick  = '0;
    for (int i = Slow - 1; i >= 0; i--) begin
      if (slow_req[i]) begin
        slow_found = 1'b1;
        slow_pick  = SlowW'(i);
      end
    end
    for (int i = Slow - 1; i >= 0; i--) begin
      if (slow_req[i] && (i >= 32'(slow_ptr_q))) begin
        slow_pick = SlowW'(i);
      end
    end
  end

  logic fast_grant;
  logic slow_grant;

  assign fast_grant = fast_found;
  assign slow_grant = slow_found && !fast_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_ptr_q <= '0;
    end else if (fast_grant) begin
      fast_ptr_q <= (32'(fast_pick) == Fast - 1) ? '0 : fast_pick + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_ptr_q <= '0;
    end else if (slow_grant) begin
      slow_ptr_q <= (32'(slow_pick) == Slow - 1) ? '0 : slow_pick + 1'b1;
    end
  end

  // ---- Pops and issued event -------------------------------------------------------

  always_comb begin
    seg_pop      = '0;
    txc_pop      = '0;
    frc_pop      = '0;
    rec_pop      = '0;
    flag_in_take = 1'b0;
    in_pipe_ev   = '0;

    if (fast_grant) begin
      for (int p = 0; p < PORTS; p++) begin
        if (32'(fast_pick) == 3 * p) begin
          seg_pop[p]         = 1'b1;
          in_pipe_ev.kind    = GY_SS_EV_SEG;
          in_pipe_ev.session = seg_head[p].session;
          in_pipe_ev.seg     = seg_head[p];
        end
        if (32'(fast_pick) == 3 * p + 1) begin
          txc_pop[p]         = 1'b1;
          in_pipe_ev.kind    = GY_SS_EV_TXC;
          in_pipe_ev.session = txc_head[p].session;
          in_pipe_ev.txc     = txc_head[p];
        end
        if (32'(fast_pick) == 3 * p + 2) begin
          frc_pop[p]         = 1'b1;
          in_pipe_ev.kind    = GY_SS_EV_FRC;
          in_pipe_ev.session = frc_head[p].session;
          in_pipe_ev.frc     = frc_head[p];
        end
      end
    end else if (slow_grant) begin
      for (int p = 0; p < PORTS; p++) begin
        if (32'(slow_pick) == p) begin
          rec_pop[p]         = 1'b1;
          in_pipe_ev.kind    = GY_SS_EV_REC;
          in_pipe_ev.session = rec_head[p].session;
          in_pipe_ev.vrec    = rec_head[p].kind;
          in_pipe_ev.vseq    = rec_head[p].vseq;
        end
      end
      if (32'(slow_pick) == PORTS) begin
        flag_in_take = 1'b1;
        in_pipe_ev   = flag_in_ev;
      end
    end
  end

  assign in_pipe_valid = fast_grant || slow_grant;

endmodule
