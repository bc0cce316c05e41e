// =============================================================================
// gy_ordtab_pipe.sv : Order table update pipeline, sweeps and events
// =============================================================================

module gy_ordtab_pipe
  import gy_pkg::*;
  import gy_ordtab_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS     = GY_LARGE_ORDERS,
    parameter  int unsigned BANKS      = 1,
    parameter  int unsigned BANK       = 0,
    localparam int unsigned SETS       = ORDERS / OT_WAYS,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned ADDR_W     = SET_W - BANK_W,
    localparam int unsigned BANK_SETS  = SETS / BANKS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Venue records -----------------------------------------------------------
    input  logic     [PORTS-1:0] frame_ordtab_rec_valid,
    input  gy_vrec_t [PORTS-1:0] frame_ordtab_rec,
    output logic     [PORTS-1:0] ordtab_frame_rec_ready,

    // ---- Lost-order sweeps ---------------------------------------------------------
    input  gy_ot_sweep_t session_ordtab_sweep,
    output logic         ordtab_session_sweep_done_valid,
    output gy_sess_t     ordtab_session_sweep_done_session,

    // ---- Commit buffer ---------------------------------------------------------------
    input  logic       cb_pending,
    input  ot_commit_t cb_head,
    output logic       cb_issue,
    output logic       cb_release,

    // ---- Retires of originals in the other bank ---------------------------------------
    input  logic       retire_in_valid,
    input  ot_retire_t retire_in,
    output logic       retire_out_valid,
    output ot_retire_t retire_out,
    input  logic       retire_busy_other,
    output logic       retire_busy,

    // ---- Table reads, data one cycle after the address ------------------------------
    output logic     [OT_WAYS-1:0]             pipe_re,
    output logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_raddr,
    input  ot_key_t  [OT_WAYS-1:0]             key_c_rdata,
    input  ot_data_t [OT_WAYS-1:0]             data_rdata,

    // ---- Table writes, one address copy per way and RAM -----------------------------
    output logic     [OT_WAYS-1:0]             pipe_we,
    output logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_a,
    output logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_b,
    output logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_c,
    output logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_data,
    output ot_key_t  [OT_WAYS-1:0]             pipe_wkey,
    output ot_data_t [OT_WAYS-1:0]             pipe_wdata,

    // ---- Events ------------------------------------------------------------------------
    output logic        ord_evt_valid,
    output gy_ord_evt_t ord_evt,

    // ---- Status ------------------------------------------------------------------------
    output logic [      OT_WAYS-1:0] pipe_hit_ways,
    output logic                     pipe_hit_check,
    output logic [OT_RETIRE_PTR_W:0] retire_count,
    output logic                     ordtab_init_done
);

  typedef enum logic [2:0] {
    OP_NONE,
    OP_INIT,
    OP_COMMIT,
    OP_RETIRE,
    OP_SWEEP,
    OP_RECORD
  } op_e;

  typedef ot_retire_t retire_t;

  // ---- Start-up sweep ----------------------------------------------------------
  logic             init_active_q;
  logic [SET_W-1:0] init_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_ptr_q    <= '0;
    end else if (init_active_q) begin
      init_ptr_q <= init_ptr_q + 1'b1;
      if (init_ptr_q == SET_W'(SETS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // ---- Retire queue ------------------------------------------------------------
  // A replace acknowledged by the venue retires its original with a second
  // pass through the pipeline of the original's bank. Records of both banks
  // stop issuing while either queue holds a retire, but the ACKs issued in
  // the two cycles before the first push shows can still push. Each bank can
  // then add three, so up to six retires wait in one ring of eight.
  localparam int unsigned RetirePtrW = OT_RETIRE_PTR_W;

  retire_t                  retire_q       [OT_RETIRE_DEPTH];
  logic    [RetirePtrW-1:0] retire_wr_q;
  logic    [RetirePtrW-1:0] retire_rd_q;
  logic    [  RetirePtrW:0] retire_count_q;
  logic                     retire_push;
  retire_t                  retire_entry;
  logic                     retire_local;
  logic                     retire_pop;
  retire_t                  retire_head;

  assign retire_local     = retire_push && (ot_bank(retire_entry.set, BANKS) == BANK);
  assign retire_out_valid = retire_push && !retire_local;
  assign retire_out       = retire_entry;
  assign retire_busy      = (retire_count_q != '0);
  assign retire_count     = retire_count_q;
  assign retire_head      = retire_q[retire_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_count_q <= '0;
      retire_wr_q    <= '0;
      retire_rd_q    <= '0;
    end else begin
      retire_count_q <= retire_count_q + (RetirePtrW + 1)'(retire_local)
                      + (RetirePtrW + 1)'(retire_in_valid) - (RetirePtrW + 1)'(retire_pop);
      retire_wr_q <= retire_wr_q + RetirePtrW'(retire_local) + RetirePtrW'(retire_in_valid);
      if (retire_pop) begin
        retire_rd_q <= retire_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire_local) begin
      retire_q[retire_wr_q] <= retire_entry;
    end
    if (retire_in_valid) begin
      retire_q[retire_wr_q+RetirePtrW'(retire_local)] <= retire_in;
    end
  end

  // ---- Sweep sequencer ---------------------------------------------------------
  // One session is swept at a time. Each set is read, the first lost entry is
  // freed, and the set is read again while more entries of it are lost.
  logic     [  SESSIONS-1:0] sweep_pending_q;
  gy_vseq_t                  sweep_figure_q    [SESSIONS];
  logic                      sweep_active_q;
  logic     [SESS_IDX_W-1:0] sweep_session_q;
  gy_vseq_t                  sweep_vseq_q;
  logic     [    ADDR_W-1:0] sweep_set_q;
  logic                      sweep_wait_q;
  logic                      sweep_start;
  logic     [SESS_IDX_W-1:0] sweep_next;
  logic                      sweep_req;
  logic                      sweep_issue;
  logic                      sweep_result;
  logic                      sweep_more;
  logic                      sweep_last;
  logic                      sweep_end;
  logic     [SESS_IDX_W-1:0] sweep_req_session;

  assign sweep_req_session = session_ordtab_sweep.session[SESS_IDX_W-1:0];
  assign sweep_start       = !sweep_active_q && (sweep_pending_q != '0);
  assign sweep_req         = sweep_active_q && !sweep_wait_q;
  assign sweep_last        = (sweep_set_q == ADDR_W'(BANK_SETS - 1));
  assign sweep_end         = sweep_result && !sweep_more && sweep_last;

  always_comb begin
    sweep_next = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (sweep_pending_q[s]) begin
        sweep_next = SESS_IDX_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_pending_q <= '0;
    end else begin
      if (sweep_start) begin
        sweep_pending_q[sweep_next] <= 1'b0;
      end
      if (session_ordtab_sweep.valid) begin
        sweep_pending_q[sweep_req_session] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (session_ordtab_sweep.valid) begin
      sweep_figure_q[sweep_req_session] <= session_ordtab_sweep.vseq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q  <= 1'b0;
      sweep_session_q <= '0;
      sweep_vseq_q    <= '0;
      sweep_set_q     <= '0;
      sweep_wait_q    <= 1'b0;
    end else begin
      if (sweep_start) begin
        sweep_active_q  <= 1'b1;
        sweep_session_q <= sweep_next;
        sweep_vseq_q    <= sweep_figure_q[sweep_next];
        sweep_set_q     <= '0;
      end else if (sweep_end) begin
        sweep_active_q <= 1'b0;
      end else if (sweep_result && !sweep_more) begin
        sweep_set_q <= sweep_set_q + 1'b1;
      end
      if (sweep_issue) begin
        sweep_wait_q <= 1'b1;
      end else if (sweep_result) begin
        sweep_wait_q <= 1'b0;
      end
    end
  end

  // A request for the session under way restarts it, so only the newest figure
  // reports done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_session_sweep_done_valid   <= 1'b0;
      ordtab_session_sweep_done_session <= '0;
    end else begin
      ordtab_session_sweep_done_valid   <= sweep_end && !sweep_pending_q[sweep_session_q]
                                         && !(session_ordtab_sweep.valid
                                              && (sweep_req_session == sweep_session_q));
      ordtab_session_sweep_done_session <= gy_sess_t'(sweep_session_q);
    end
  end

  // ---- Issue -------------------------------------------------------------------
  // One operation per cycle. Arm lookups read their own key copies, so the
  // pipeline never waits for them. Commits write blind.
  op_e                            issue_op;
  logic     [          PORTS-1:0] rec_grant;
  logic                           rec_any;
  logic     [$clog2(PORTS+1)-1:0] rec_rr_q;
  ot_set_t                        issue_set;
  gy_vrec_t                       issue_rec;
  logic                           issue_valid;
  logic                           issue_read;

  always_comb begin
    rec_grant = '0;
    rec_any   = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (!rec_any && frame_ordtab_rec_valid[p] && (p >= int'(rec_rr_q))) begin
        rec_grant[p] = 1'b1;
        rec_any      = 1'b1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!rec_any && frame_ordtab_rec_valid[p] && (p < int'(rec_rr_q))) begin
        rec_grant[p] = 1'b1;
        rec_any      = 1'b1;
      end
    end
  end

  always_comb begin
    issue_op = OP_NONE;
    if (init_active_q) begin
      issue_op = OP_INIT;
    end else if (cb_pending) begin
      issue_op = OP_COMMIT;
    end else if (retire_count_q != '0) begin
      issue_op = OP_RETIRE;
    end else if (sweep_req) begin
      issue_op = OP_SWEEP;
    end else if (rec_any && !retire_busy_other) begin
      issue_op = OP_RECORD;
    end
  end

  always_comb begin
    issue_rec = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (rec_grant[p]) begin
        issue_rec = frame_ordtab_rec[p];
      end
    end
  end

  // The clear keeps the one-bank count of SETS cycles, so every set of the
  // bank is written twice and the start-up figure does not move.
  ot_set_t init_set;

  assign init_set = ((ot_set_t'(init_ptr_q) >> BANK_W) << BANK_W) | ot_set_t'(BANK);

  always_comb begin
    case (issue_op)
      OP_INIT:   issue_set = init_set;
      OP_COMMIT: issue_set = cb_head.set;
      OP_RETIRE: issue_set = retire_head.set;
      OP_SWEEP:  issue_set = (ot_set_t'(sweep_set_q) << BANK_W) | ot_set_t'(BANK);
      default:   issue_set = ot_hash(issue_rec.clid, SET_W);
    endcase
  end

  assign issue_valid = (issue_op != OP_NONE);
  assign issue_read = (issue_op == OP_RETIRE) || (issue_op == OP_SWEEP) || (issue_op == OP_RECORD);

  assign ordtab_frame_rec_ready = (issue_op == OP_RECORD) ? rec_grant : '0;
  assign cb_issue = (issue_op == OP_COMMIT);
  assign retire_pop = (issue_op == OP_RETIRE);
  assign sweep_issue = (issue_op == OP_SWEEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rr_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (ordtab_frame_rec_ready[p]) begin
          rec_rr_q <= (p == PORTS - 1) ? '0 : ($clog2(PORTS + 1))'(p + 1);
        end
      end
    end
  end

  // ---- Stage 0: registered set address ---------------------------------------------
  // The set is registered ahead of the RAM read because the record hash and
  // the issue select are too slow to drive the tiles in the same cycle.
  op_e        p0_op_q;
  ot_set_t    p0_set_q;
  gy_vrec_t   p0_rec_q;
  ot_commit_t p0_commit_q;
  retire_t    p0_retire_q;
  gy_sess_t   p0_sweep_session_q;
  gy_vseq_t   p0_sweep_vseq_q;
  logic       p0_init_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_op_q        <= OP_NONE;
      p0_init_last_q <= 1'b0;
    end else begin
      p0_op_q        <= issue_op;
      p0_init_last_q <= (issue_op == OP_INIT) && (init_ptr_q == SET_W'(SETS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      p0_set_q           <= issue_set;
      p0_rec_q           <= issue_rec;
      p0_commit_q        <= cb_head;
      p0_retire_q        <= retire_head;
      p0_sweep_session_q <= gy_sess_t'(sweep_session_q);
      p0_sweep_vseq_q    <= sweep_vseq_q;
    end
  end

  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way_raddr
    // keep stops synthesis from merging the per-way copies into one flop
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pipe_re[w] <= 1'b0;
      end else begin
        pipe_re[w] <= issue_read;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (issue_valid) begin
        pipe_raddr[w] <= issue_set[SET_W-1:BANK_W];
      end
    end
  end : g_way_raddr

  // ---- Stage 1: read data, forwarding and update --------------------------------
  op_e        p1_op_q;
  ot_set_t    p1_set_q;
  gy_vrec_t   p1_rec_q;
  ot_commit_t p1_commit_q;
  retire_t    p1_retire_q;
  gy_sess_t   p1_sweep_session_q;
  gy_vseq_t   p1_sweep_vseq_q;
  logic       p1_fwd2_q;
  logic       p1_fwd3_q;
  logic       p1_init_last_q;

  // Stage 0 compares its set with the writes that will sit in P2 and P3 when
  // it reaches P1, so that P1 only selects.
  logic       p2_valid_q;
  ot_set_t    p2_set_q;
  logic       fwd2_next;
  logic       fwd3_next;

  assign fwd2_next = (p1_op_q != OP_NONE) && (p1_set_q == p0_set_q);
  assign fwd3_next = p2_valid_q && (p2_set_q == p0_set_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_op_q        <= OP_NONE;
      p1_fwd2_q      <= 1'b0;
      p1_fwd3_q      <= 1'b0;
      p1_init_last_q <= 1'b0;
    end else begin
      p1_op_q        <= p0_op_q;
      p1_fwd2_q      <= fwd2_next;
      p1_fwd3_q      <= fwd3_next;
      p1_init_last_q <= p0_init_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_op_q != OP_NONE) begin
      p1_set_q           <= p0_set_q;
      p1_rec_q           <= p0_rec_q;
      p1_commit_q        <= p0_commit_q;
      p1_retire_q        <= p0_retire_q;
      p1_sweep_session_q <= p0_sweep_session_q;
      p1_sweep_vseq_q    <= p0_sweep_vseq_q;
    end
  end

  // ---- Stage 2 and 3 write records ----------------------------------------------
  logic     [OT_WAYS-1:0] p2_wmask_q;
  ot_key_t  [OT_WAYS-1:0] p2_key_q;
  ot_data_t [OT_WAYS-1:0] p2_data_q;
  logic                   p2_commit_q;
  logic     [OT_WAYS-1:0] p3_wmask_q;
  ot_key_t  [OT_WAYS-1:0] p3_key_q;
  ot_data_t [OT_WAYS-1:0] p3_data_q;
  logic                   p3_commit_q;

  // Newest copy of each way: the write in progress, then the one just
  // finished, then the RAM word
  ot_key_t  [OT_WAYS-1:0] view_key;
  ot_data_t [OT_WAYS-1:0] view_data;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      if (p1_fwd2_q && p2_wmask_q[w]) begin
        view_key[w]  = p2_key_q[w];
        view_data[w] = p2_data_q[w];
      end else if (p1_fwd3_q && p3_wmask_q[w]) begin
        view_key[w]  = p3_key_q[w];
        view_data[w] = p3_data_q[w];
      end else begin
        view_key[w]  = key_c_rdata[w];
        view_data[w] = data_rdata[w];
      end
    end
  end

  // ---- Update --------------------------------------------------------------------
  logic     [OT_WAYS-1:0] hit;
  logic     [OT_WAYS-1:0] overfill;
  logic     [OT_WAYS-1:0] lost;
  logic                   found;
  ot_way_t                hit_way;
  ot_way_t                lost_way;
  logic     [        2:0] lost_count;
  ot_data_t               hit_data;
  ot_key_t                retire_key;
  ot_data_t               retire_data;
  logic                   retire_ok;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      hit[w]      = view_key[w].valid && (view_key[w].clid == p1_rec_q.clid)
                  && (view_key[w].session == p1_rec_q.session);
      overfill[w] = view_data[w].live && (p1_rec_q.fill_qty > view_data[w].leaves);
      lost[w] = view_key[w].valid && (view_key[w].session == p1_sweep_session_q) &&
          ($signed(view_data[w].vseq - p1_sweep_vseq_q) >= 0);
    end
  end

  always_comb begin
    hit_way    = '0;
    lost_way   = '0;
    lost_count = '0;
    for (int w = OT_WAYS - 1; w >= 0; w--) begin
      if (hit[w]) begin
        hit_way = ot_way_t'(w);
      end
      if (lost[w]) begin
        lost_way = ot_way_t'(w);
      end
    end
    for (int w = 0; w < OT_WAYS; w++) begin
      lost_count = lost_count + 3'(lost[w]);
    end
  end

  assign found = |hit;
  assign hit_data = view_data[hit_way];
  assign retire_key = view_key[p1_retire_q.way];
  assign retire_data = view_data[p1_retire_q.way];

  // The linked way holds the original only if it is an older order of the
  // same session; a freed and reused way fails this check.
  assign retire_ok = retire_key.valid && (retire_key.session == p1_retire_q.session) && ($signed(
      p1_retire_q.vseq - retire_data.vseq
  ) > 0);

  // Session-layer records never reach the table
  logic rec_order;

  assign rec_order = (p1_rec_q.kind == GY_VREC_ACK) || (p1_rec_q.kind == GY_VREC_FILL)
                   || (p1_rec_q.kind == GY_VREC_REJECT) || (p1_rec_q.kind == GY_VREC_CANCEL_ACK);

  logic                      up_valid;
  logic        [OT_WAYS-1:0] up_wmask;
  ot_key_t     [OT_WAYS-1:0] up_key;
  ot_data_t    [OT_WAYS-1:0] up_data;
  logic                      evt_valid;
  gy_ord_evt_t               evt;

  always_comb begin
    up_valid     = 1'b0;
    up_wmask     = '0;
    up_key       = view_key;
    up_data      = view_data;
    evt_valid    = 1'b0;
    evt          = '0;
    evt.session  = p1_rec_q.session;
    evt.clid     = p1_rec_q.clid;
    retire_push  = 1'b0;
    retire_entry = '0;

    case (p1_op_q)
      OP_INIT: begin
        up_valid = 1'b1;
        up_wmask = '1;
        up_key   = '0;
        up_data  = '0;
      end

      OP_COMMIT: begin
        up_valid = 1'b1;
        up_wmask[p1_commit_q.way] = 1'b1;
        up_key[p1_commit_q.way].valid = 1'b1;
        up_key[p1_commit_q.way].session = p1_commit_q.session;
        up_key[p1_commit_q.way].clid = p1_commit_q.clid;
        up_data[p1_commit_q.way] = '{
            live: 1'b0,
            leaves: '0,
            vseq: p1_commit_q.vseq,
            link_valid: p1_commit_q.link_valid,
            link_set: p1_commit_q.link_set,
            link_way: p1_commit_q.link_way
        };
      end

      OP_RETIRE: begin
        up_valid    = 1'b1;
        evt.session = p1_retire_q.session;
        evt.kind    = GY_OEVT_REPLACED;
        evt.clid    = retire_key.clid;
        evt.leaves  = retire_data.leaves;
        if (retire_ok) begin
          up_wmask[p1_retire_q.way]     = 1'b1;
          up_key[p1_retire_q.way].valid = 1'b0;
          evt_valid                     = 1'b1;
        end
      end

      OP_SWEEP: begin
        up_valid    = 1'b1;
        evt.session = p1_sweep_session_q;
        evt.kind    = GY_OEVT_LOST;
        evt.clid    = view_key[lost_way].clid;
        evt.leaves  = view_data[lost_way].leaves;
        if (lost != '0) begin
          up_wmask[lost_way]     = 1'b1;
          up_key[lost_way].valid = 1'b0;
          evt_valid              = 1'b1;
        end
      end

      OP_RECORD: begin
        up_valid       = 1'b1;
        evt_valid      = rec_order;
        evt.leaves     = p1_rec_q.leaves;
        evt.fill_qty   = p1_rec_q.fill_qty;
        evt.fill_price = p1_rec_q.fill_price;
        if (!found) begin
          evt.kind = GY_OEVT_UNKNOWN_ID;
        end else if (rec_order) begin
          up_wmask[hit_way] = 1'b1;
          case (p1_rec_q.kind)
            GY_VREC_ACK: begin
              evt.kind                    = GY_OEVT_ACK;
              up_data[hit_way].live       = 1'b1;
              up_data[hit_way].leaves     = p1_rec_q.leaves;
              up_data[hit_way].link_valid = 1'b0;
              retire_push                 = hit_data.link_valid;
              retire_entry.set            = hit_data.link_set;
              retire_entry.way            = hit_data.link_way;
              retire_entry.session        = p1_rec_q.session;
              retire_entry.vseq           = hit_data.vseq;
            end
            GY_VREC_FILL: begin
              evt.kind                = overfill[hit_way] ? GY_OEVT_OVERFILL : GY_OEVT_FILL;
              up_data[hit_way].live   = 1'b1;
              up_data[hit_way].leaves = p1_rec_q.leaves;
              up_key[hit_way].valid   = (p1_rec_q.leaves != '0);
            end
            GY_VREC_REJECT: begin
              // A reason of 0x80 or above rejects a cancel, and the original
              // named by the record stays live.
              evt.kind              = GY_OEVT_REJECT;
              evt.leaves            = hit_data.leaves;
              up_key[hit_way].valid = p1_rec_q.reason[7];
            end
            default: begin
              evt.kind              = GY_OEVT_CANCEL_ACK;
              up_key[hit_way].valid = 1'b0;
            end
          endcase
        end
      end

      default: begin
      end
    endcase
  end

  assign sweep_result   = (p1_op_q == OP_SWEEP);
  assign sweep_more     = (lost_count > 3'd1);
  assign pipe_hit_ways  = hit;
  assign pipe_hit_check = (p1_op_q == OP_RECORD);

  // ---- Stage 2: table write and event --------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q    <= 1'b0;
      p2_commit_q   <= 1'b0;
      p2_wmask_q    <= '0;
      ord_evt_valid <= 1'b0;
    end else begin
      p2_valid_q    <= up_valid;
      p2_commit_q   <= (p1_op_q == OP_COMMIT);
      p2_wmask_q    <= up_wmask;
      ord_evt_valid <= evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (up_valid) begin
      p2_set_q  <= p1_set_q;
      p2_key_q  <= up_key;
      p2_data_q <= up_data;
    end
    if (evt_valid) begin
      ord_evt <= evt;
    end
  end

  // The set is copied once per way and RAM. A single register drove every
  // tile and the forwarding compare, and its load alone used most of the cycle.
  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way_waddr
    (* keep *)
    always_ff @(posedge clk) begin
      if (up_valid) begin
        pipe_waddr_key_a[w] <= p1_set_q[SET_W-1:BANK_W];
        pipe_waddr_key_b[w] <= p1_set_q[SET_W-1:BANK_W];
        pipe_waddr_key_c[w] <= p1_set_q[SET_W-1:BANK_W];
        pipe_waddr_data[w]  <= p1_set_q[SET_W-1:BANK_W];
      end
    end
  end : g_way_waddr

  assign pipe_we    = p2_wmask_q;
  assign pipe_wkey  = p2_key_q;
  assign pipe_wdata = p2_data_q;

  // ---- Stage 3: last write, kept for forwarding ------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_commit_q <= 1'b0;
      p3_wmask_q  <= '0;
    end else begin
      p3_commit_q <= p2_commit_q;
      p3_wmask_q  <= p2_wmask_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_key_q  <= p2_key_q;
      p3_data_q <= p2_data_q;
    end
  end

  assign cb_release = p3_commit_q;

  logic unused_pipe;
  assign unused_pipe = ^{p1_rec_q.vseq, p1_rec_q.reason[6:0], p1_commit_q.set, p1_retire_q.set,
                         hit_data.live, retire_data};

  // Done is raised from stage 1 of the last clear, a cycle ahead of its write.
  // An arm cannot read before ready has been seen, and a record that meets the
  // clear in the pipeline is forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordtab_init_done <= 1'b0;
    end else if (p1_init_last_q) begin
      ordtab_init_done <= 1'b1;
    end
  end

endmodule
