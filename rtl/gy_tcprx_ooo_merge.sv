// =============================================================================
// gy_tcprx_ooo_merge.sv : Run merge and first-run checks of one port
// =============================================================================

module gy_tcprx_ooo_merge
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verdicts of the port
    input gy_ooo_seg_t ooo_seg,
    input logic        adv_valid,
    input gy_sess_t    adv_session,
    input logic        alloc_fail,
    input logic        reset_valid,
    input gy_sess_t    reset_session,

    // run writes of the port
    input logic        recheck_valid,
    input gy_sess_t    recheck_session,
    input logic        end_next,
    input gy_ooo_end_t drain_end,

    // session read port
    output gy_sess_t     rd_session,
    input  gy_ooo_runs_t rd_runs,
    input  gy_seq_t      rd_rcv_nxt,

    output logic         merge_we,
    output gy_sess_t     merge_session,
    output gy_ooo_runs_t merge_runs,
    output logic         merge_done,
    output logic         end_drop,
    output logic         check_valid,
    output gy_sess_t     check_session,
    output logic         check_ready,
    output logic         end_check_valid,
    output gy_sess_t     end_check_session,
    output logic         end_check_ready,
    output gy_cnt_evt_t  ooo_cnt
);

  localparam int unsigned Runs = GY_OOO_RUNS;

  // ============================================================================
  // Read port
  // ============================================================================
  // One read serves, in different cycles, the S1 stage of every verdict of the
  // port, the check of a session one cycle after its merge, and the drain end
  // one cycle before it is applied. The bound checker asserts that no two of
  // them meet.

  typedef struct packed {
    gy_sess_t session;
    logic     merge;
    logic     good;
    gy_seq_t  seq;
    gy_seq_t  fin;
  } s0_t;

  s0_t  s0_q;
  logic s0_valid_q;

  always_comb begin
    rd_session = s0_q.session;
    if (end_next) begin
      rd_session = drain_end.session;
    end else if (recheck_valid) begin
      rd_session = recheck_session;
    end
  end

  // The first run read starts at or below RCV.NXT
  gy_seq_t first_ahead;
  logic    first_ready;

  assign first_ahead   = rd_runs[0].seq - rd_rcv_nxt;
  assign first_ready   = rd_runs[0].valid && (first_ahead[GY_SEQ_W-1] || (first_ahead == '0));

  // Every change of RCV.NXT by a verdict of the port and every merge is
  // followed by a check of the session in the next cycle
  assign check_valid   = (s0_valid_q || recheck_valid) && !end_next;
  assign check_session = rd_session;
  assign check_ready   = first_ready;

  // ============================================================================
  // Drain end
  // ============================================================================
  // The end drops the first run when the run ends at or below the new
  // RCV.NXT, which the run table registers per row for the next cycle. Its
  // check uses the run that then comes first.

  gy_seq_t end_left;
  gy_seq_t end_second;
  logic    end_ready_q;

  // The end's ACK request goes to the ACK unit only
  logic unused_end_ack;
  assign unused_end_ack = drain_end.ack;

  assign end_left   = rd_runs[0].fin - drain_end.rcv_nxt;
  assign end_second = rd_runs[1].seq - drain_end.rcv_nxt;
  assign end_drop   = end_left[GY_SEQ_W-1] || (end_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_ready_q <= 1'b0;
    end else if (end_next) begin
      end_ready_q <= end_drop ? rd_runs[1].valid && (end_second[GY_SEQ_W-1] || (end_second == '0))
                              : rd_runs[0].valid;
    end
  end

  // A reset of the session in the cycle of the end wins over it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_check_valid   <= 1'b0;
      end_check_session <= '0;
    end else begin
      end_check_valid <= drain_end.valid && !(reset_valid && (reset_session == drain_end.session));
      if (drain_end.valid) begin
        end_check_session <= drain_end.session;
      end
    end
  end

  assign end_check_ready = end_ready_q;

  // ============================================================================
  // Merge pipeline
  // ============================================================================
  // S1 takes distances from RCV.NXT, S2 compares them, S3 builds the new runs.
  // All compares are on 32-bit signed distances from RCV.NXT.

  typedef struct packed {
    gy_sess_t                      session;
    logic                          good;
    gy_seq_t from;
    gy_seq_t                       fin;
    gy_seq_t                       na;
    gy_seq_t                       nb;
    gy_ooo_runs_t                  runs;
    logic [Runs-1:0][GY_SEQ_W-1:0] os;
    logic [Runs-1:0][GY_SEQ_W-1:0] oe;
  } s1_t;

  typedef struct packed {
    gy_sess_t        session;
    logic            good;
    gy_seq_t from;
    gy_seq_t         fin;
    gy_ooo_runs_t    runs;
    logic            empty;
    logic [Runs-1:0] touch;
    logic [Runs-1:0] held_in;
    logic [Runs-1:0] below;
    logic [Runs-1:0] lo_run;
    logic [Runs-1:0] hi_run;
  } s2_t;

  s1_t  s1_q;
  s2_t  s2_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s0_merge;
  logic cancel1;
  logic cancel2;
  logic cancel3;

  assign s0_merge = s0_valid_q && s0_q.merge;
  assign cancel1  = reset_valid && (reset_session == s0_q.session);
  assign cancel2  = reset_valid && (reset_session == s1_q.session);
  assign cancel3  = reset_valid && (reset_session == s2_q.session);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= ooo_seg.valid || adv_valid;
      s1_valid_q <= s0_merge;
      s2_valid_q <= s1_valid_q;
    end
  end

  // ---- S0 ----------------------------------------------------------------------
  // A stored verdict and an advance of RCV.NXT never come in one cycle, and
  // both name the session of the frame.

  always_ff @(posedge clk) begin
    if (ooo_seg.valid) begin
      s0_q.session <= ooo_seg.session;
      s0_q.merge   <= 1'b1;
      s0_q.good    <= ooo_seg.good && !(reset_valid && (reset_session == ooo_seg.session));
      s0_q.seq     <= ooo_seg.seq;
      s0_q.fin     <= ooo_seg.fin;
    end else if (adv_valid) begin
      s0_q.session <= adv_session;
      s0_q.merge   <= 1'b0;
    end
  end

  // ---- S1 ----------------------------------------------------------------------

  always_ff @(posedge clk) begin
    gy_seq_t na;
    na = s0_q.seq - rd_rcv_nxt;
    if (s0_merge) begin
      s1_q.session <= s0_q.session;
      s1_q.good    <= s0_q.good && !cancel1;
      s1_q.from    <= na[GY_SEQ_W-1] ? rd_rcv_nxt : s0_q.seq;
      s1_q.fin     <= s0_q.fin;
      s1_q.na      <= na[GY_SEQ_W-1] ? '0 : na;
      s1_q.nb      <= s0_q.fin - rd_rcv_nxt;
      s1_q.runs    <= rd_runs;
      for (int i = 0; i < Runs; i++) begin
        s1_q.os[i] <= rd_runs[i].seq - rd_rcv_nxt;
        s1_q.oe[i] <= rd_runs[i].fin - rd_rcv_nxt;
      end
    end
  end

  // ---- S2 ----------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q.session <= s1_q.session;
      s2_q.good    <= s1_q.good && !cancel2;
      s2_q.from    <= s1_q.from;
      s2_q.fin     <= s1_q.fin;
      s2_q.runs    <= s1_q.runs;
      s2_q.empty   <= ($signed(s1_q.nb) <= $signed(s1_q.na));
      for (int i = 0; i < Runs; i++) begin
        logic v;
        v = s1_q.runs[i].valid;
        s2_q.touch[i] <= v && ($signed(
            s1_q.os[i]
        ) <= $signed(
            s1_q.nb
        )) && ($signed(
            s1_q.na
        ) <= $signed(
            s1_q.oe[i]
        ));
        s2_q.held_in[i] <= v && ($signed(
            s1_q.os[i]
        ) <= $signed(
            s1_q.na
        )) && ($signed(
            s1_q.nb
        ) <= $signed(
            s1_q.oe[i]
        ));
        s2_q.below[i] <= v && ($signed(s1_q.oe[i]) < $signed(s1_q.na));
        s2_q.lo_run[i] <= $signed(s1_q.os[i]) < $signed(s1_q.na);
        s2_q.hi_run[i] <= $signed(s1_q.oe[i]) > $signed(s1_q.nb);
      end
    end
  end

  // ---- S3 ----------------------------------------------------------------------

  logic         [2:0] n_valid;
  logic         [2:0] n_touch;
  logic         [2:0] n_below;
  logic         [1:0] first_touch;
  logic         [1:0] last_touch;
  logic               dup;
  logic               over;
  logic               stored;
  logic               good3;
  gy_ooo_run_t        merged;
  gy_ooo_runs_t       next_runs;

  always_comb begin
    n_valid     = '0;
    n_touch     = '0;
    n_below     = '0;
    first_touch = '0;
    last_touch  = '0;
    for (int i = Runs - 1; i >= 0; i--) begin
      if (s2_q.touch[i]) first_touch = 2'(i);
    end
    for (int i = 0; i < Runs; i++) begin
      n_valid = n_valid + 3'(s2_q.runs[i].valid);
      n_touch = n_touch + 3'(s2_q.touch[i]);
      n_below = n_below + 3'(s2_q.below[i]);
      if (s2_q.touch[i]) last_touch = 2'(i);
    end

    merged.valid = 1'b1;
    merged.seq   = ((n_touch != '0) && s2_q.lo_run[first_touch]) ? s2_q.runs[first_touch].seq
                                                                  : s2_q.from;
    merged.fin   = ((n_touch != '0) && s2_q.hi_run[last_touch]) ? s2_q.runs[last_touch].fin
                                                                 : s2_q.fin;

    for (int k = 0; k < Runs; k++) begin
      logic [3:0] idx;
      idx = 4'(k) - 4'd1 + 4'(n_touch);
      if (3'(k) < n_below) begin
        next_runs[k] = s2_q.runs[k];
      end else if (3'(k) == n_below) begin
        next_runs[k] = merged;
      end else if (idx < 4'(Runs)) begin
        next_runs[k] = s2_q.runs[idx[1:0]];
      end else begin
        next_runs[k] = '0;
      end
    end

    dup    = s2_q.empty || (s2_q.held_in != '0);
    over   = (4'(n_valid) + 4'd1 - 4'(n_touch)) > 4'(Runs);
    good3  = s2_valid_q && s2_q.good && !cancel3;
    stored = good3 && !alloc_fail && !dup && !over;
  end

  assign merge_we      = stored;
  assign merge_session = s2_q.session;
  assign merge_runs    = next_runs;
  assign merge_done    = s2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ooo_cnt <= '0;
    end else begin
      ooo_cnt.valid   <= good3 && !stored;
      ooo_cnt.session <= s2_q.session;
      ooo_cnt.counter <= GY_CNT_DROP;
    end
  end

endmodule
