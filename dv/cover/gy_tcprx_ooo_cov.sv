// =============================================================================
// gy_tcprx_ooo_cov.sv : cover points of the out-of-order store
// =============================================================================

module gy_tcprx_ooo_cov
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = 1,
    parameter int unsigned SESSIONS = 8
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input gy_ooo_seg_t  [PORTS-1:0]               ooo_seg,
    input gy_seq_t      [SESSIONS-1:0]            rcv_nxt,
    input gy_ooo_runs_t [SESSIONS-1:0]            runs_q,
    input logic         [PORTS-1:0]               merge_we,
    input gy_sess_t     [PORTS-1:0]               merge_session,
    input gy_ooo_runs_t [PORTS-1:0]               merge_runs,
    input gy_cnt_evt_t  [PORTS-1:0]               ooo_cnt,
    input gy_ooo_end_t  [PORTS-1:0]               ooo_end
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  function automatic int unsigned run_count(input gy_ooo_runs_t runs);
    int unsigned count = 0;
    for (int i = 0; i < GY_OOO_RUNS; i++) count += int'(runs[i].valid);
    return count;
  endfunction

  // ---- Trimmed segments ------------------------------------------------------
  // The verdict is checked against RCV.NXT and the runs one cycle later, as
  // the store does, and the merge of a stored segment follows two cycles on.

  gy_ooo_seg_t [PORTS-1:0] seg_q;
  logic        [PORTS-1:0] trim_q1;
  logic        [PORTS-1:0] trim_q2;
  gy_sess_t    [PORTS-1:0] trim_session_q1;
  gy_sess_t    [PORTS-1:0] trim_session_q2;
  logic        [PORTS-1:0] trim_now;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      gy_seq_t      r;
      gy_ooo_runs_t runs;
      gy_seq_t      from;
      r    = rcv_nxt[SessW'(seg_q[p].session)];
      runs = runs_q[SessW'(seg_q[p].session)];
      from = seg_q[p].seq - r;
      trim_now[p] = from[GY_SEQ_W-1];
      for (int i = 0; i < GY_OOO_RUNS; i++) begin
        gy_seq_t run_to_end;
        gy_seq_t seg_to_run;
        run_to_end = seg_q[p].fin - runs[i].seq;
        seg_to_run = runs[i].fin - seg_q[p].seq;
        if (runs[i].valid && !run_to_end[GY_SEQ_W-1] && (run_to_end != '0)
            && !seg_to_run[GY_SEQ_W-1] && (seg_to_run != '0)) begin
          trim_now[p] = 1'b1;
        end
      end
      trim_now[p] = trim_now[p] && seg_q[p].valid && seg_q[p].good;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q   <= '0;
      trim_q1 <= '0;
      trim_q2 <= '0;
    end else begin
      seg_q   <= ooo_seg;
      trim_q1 <= trim_now;
      trim_q2 <= trim_q1;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      trim_session_q1[p] <= seg_q[p].session;
      trim_session_q2[p] <= trim_session_q1[p];
    end
  end

  // ---- Outcomes --------------------------------------------------------------

  logic [PORTS-1:0] merged;
  logic [PORTS-1:0] trimmed;
  logic [PORTS-1:0] dropped;
  logic [PORTS-1:0] drained;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      merged[p]  = merge_we[p] && (run_count(merge_runs[p])
                                   <= run_count(runs_q[SessW'(merge_session[p])]));
      trimmed[p] = merge_we[p] && trim_q2[p] && (trim_session_q2[p] == merge_session[p]);
      dropped[p] = ooo_cnt[p].valid;
      drained[p] = ooo_end[p].valid;
    end
  end

  c_store_stored :
  cover property (@(posedge clk) disable iff (!rst_n) |merge_we);

  c_store_merged :
  cover property (@(posedge clk) disable iff (!rst_n) |merged);

  c_store_trimmed :
  cover property (@(posedge clk) disable iff (!rst_n) |trimmed);

  c_store_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |dropped);

  c_store_drained :
  cover property (@(posedge clk) disable iff (!rst_n) |drained);

endmodule

bind gy_tcprx_ooo gy_tcprx_ooo_cov #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_tcprx_ooo_cov (
    .*
);
