// =============================================================================
// gy_tcprx_ooo_release.sv : Block release check, one session a cycle
// =============================================================================

module gy_tcprx_ooo_release
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = GY_MAX_PORTS,
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS,
    parameter int unsigned BLOCKS   = 64,
    localparam int unsigned SessW   = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // sessions whose runs or pending blocks change
    input logic        [   PORTS-1:0] merge_done,
    input gy_sess_t    [   PORTS-1:0] merge_session,
    input gy_ooo_end_t [   PORTS-1:0] drain_end,
    input logic                       reset_valid,
    input gy_sess_t                   reset_session,
    input logic        [SESSIONS-1:0] run_written,

    // run read port
    output logic [SessW-1:0] rel_session,
    input gy_ooo_runs_t rel_runs,

    // block tags
    input logic        [BLOCKS-1:0] tag_valid,
    input gy_sess_t    [BLOCKS-1:0] tag_session,
    input gy_ooo_win_t [BLOCKS-1:0] tag_win,
    input logic        [BLOCKS-1:0] tag_pend,

    output logic [BLOCKS-1:0] release_now
);

  localparam int unsigned Runs = GY_OOO_RUNS;

  // ============================================================================
  // Requests
  // ============================================================================
  // Sessions whose runs or pending blocks changed ask for a release. One
  // session per cycle is checked in three stages, and F3 frees every block
  // of the session that is neither pending nor inside a run. A check whose
  // runs were rewritten during F1 or F2 is dropped, and the writer has asked
  // again.

  logic [SESSIONS-1:0] free_req_q;
  logic [   SessW-1:0] f_pick;
  logic                f_any;
  logic [SESSIONS-1:0] free_ask_now;

  always_comb begin
    f_any  = 1'b0;
    f_pick = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (free_req_q[s]) begin
        f_any  = 1'b1;
        f_pick = SessW'(s);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      free_ask_now[s] = reset_valid && (reset_session == GY_SESS_W'(s));
      for (int p = 0; p < PORTS; p++) begin
        free_ask_now[s] = free_ask_now[s]
                       || (merge_done[p] && (merge_session[p] == GY_SESS_W'(s)))
                       || (drain_end[p].valid && (drain_end[p].session == GY_SESS_W'(s)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_req_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (free_ask_now[s]) begin
          free_req_q[s] <= 1'b1;
        end else if (f_any && (f_pick == SessW'(s))) begin
          free_req_q[s] <= 1'b0;
        end
      end
    end
  end

  // ============================================================================
  // Check pipeline
  // ============================================================================
  // The run windows are read in F2. A check that survives to F3 saw no write
  // of the runs in X, X + 1 or X + 2, so the runs read in X + 2 are those of
  // X, and F1 and F2 carry the session alone.

  logic                    f1_valid_q;
  logic        [SessW-1:0] f1_session_q;
  logic                    f2_valid_q;
  logic        [SessW-1:0] f2_session_q;
  logic                    f3_valid_q;
  logic        [SessW-1:0] f3_session_q;
  logic        [ Runs-1:0] f3_run_q;
  gy_ooo_win_t [ Runs-1:0] f3_first_q;
  gy_ooo_win_t [ Runs-1:0] f3_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f_any && !run_written[f_pick];
      f2_valid_q <= f1_valid_q && !run_written[f1_session_q];
      f3_valid_q <= f2_valid_q && !run_written[f2_session_q];
    end
  end

  assign rel_session = f2_session_q;

  always_ff @(posedge clk) begin
    if (f_any) begin
      f1_session_q <= f_pick;
    end
    if (f1_valid_q) begin
      f2_session_q <= f1_session_q;
    end
    if (f2_valid_q) begin
      f3_session_q <= f2_session_q;
      for (int i = 0; i < Runs; i++) begin
        f3_run_q[i]   <= rel_runs[i].valid;
        f3_first_q[i] <= rel_runs[i].seq[GY_SEQ_W-1:GY_SEQ_W-GY_OOO_WIN_W];
        f3_last_q[i]  <= GY_OOO_WIN_W'((rel_runs[i].fin - GY_SEQ_W'(1)) >> 8);
      end
    end
  end

  // ---- F3 ----------------------------------------------------------------------
  // A window lies in a run when it is neither below the run's first window
  // nor above its last, each taken from the sign of a 24-bit difference. This
  // equals the modulo-2^24 interval test because a run spans fewer than 2^23
  // windows, and it needs two carry chains instead of a subtract and a
  // compare.

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic covered;
      covered = 1'b0;
      for (int i = 0; i < Runs; i++) begin
        gy_ooo_win_t above_first;
        gy_ooo_win_t below_last;
        above_first = tag_win[b] - f3_first_q[i];
        below_last = f3_last_q[i] - tag_win[b];
        covered = covered || (f3_run_q[i] && !above_first[GY_OOO_WIN_W-1]
                              && !below_last[GY_OOO_WIN_W-1]);
      end
      release_now[b] = f3_valid_q && tag_valid[b] && !tag_pend[b]
                    && (tag_session[b] == GY_SESS_W'(f3_session_q)) && !covered;
    end
  end

endmodule
