// =============================================================================
// gy_ordtab_arm.sv : Order table arm lookup, reservations and commits
// =============================================================================

module gy_ordtab_arm
  import gy_pkg::*;
  import gy_ordtab_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS     = GY_LARGE_ORDERS,
    parameter  int unsigned BANKS      = 1,
    localparam int unsigned SETS       = ORDERS / OT_WAYS,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Arm handshake of cycle 0 ----------------------------------------------
    input logic    ord_arm_valid,
    input logic    ord_arm_ready,
    input gy_arm_t ord_arm,

    // ---- Arm lookup ------------------------------------------------------------
    input  gy_ot_arm_req_t txsched_ordtab_arm_req,
    output gy_ot_arm_rsp_t ordtab_txsched_arm_rsp,
    input  logic           txsched_ordtab_arm_take,

    // ---- Key reads, address in cycle 1 and data in cycle 2 -----------------------
    output logic    [OT_WAYS-1:0]              arm_key_re,
    output logic    [OT_WAYS-1:0][  SET_W-1:0] arm_new_raddr,
    output logic    [OT_WAYS-1:0][  SET_W-1:0] arm_orig_raddr,
    input  ot_key_t [  BANKS-1:0][OT_WAYS-1:0] key_new_rdata,
    input  ot_key_t [  BANKS-1:0][OT_WAYS-1:0] key_orig_rdata,

    // ---- Commits -----------------------------------------------------------------
    input gy_tx_commit_t [PORTS-1:0] txspec_commit,

    // ---- Commit buffer to the update pipeline ---------------------------------------
    output logic       cb_pending,
    output ot_commit_t cb_head,
    input  logic       cb_issue,
    input  logic       cb_release,

    // ---- Status ----------------------------------------------------------------------
    output logic [ SESSIONS-1:0] res_valid,
    output logic [OT_CB_PTR_W:0] cb_count,
    output logic [          1:0] cb_push_count
);

  // ---- Cycle 0: key read addresses ----------------------------------------------
  // Both sets are hashed from the arm port and registered once per way, so that
  // in cycle 1 every way's key tiles have their own address flops. The template
  // kind is not known yet, so both copies are read for every accepted arm.
  logic             arm_fire;
  logic [SET_W-1:0] early_new_set;
  logic [SET_W-1:0] early_orig_set;

  assign arm_fire       = ord_arm_valid && ord_arm_ready;
  assign early_new_set  = SET_W'(ot_hash(ord_arm.clid, SET_W));
  assign early_orig_set = SET_W'(ot_hash(ord_arm.orig_clid, SET_W));

  logic unused_early;
  assign unused_early = ^{ord_arm.session, ord_arm.tpl};

  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way_addr
    // keep stops synthesis from merging the per-way copies into one flop
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arm_key_re[w] <= 1'b0;
      end else begin
        arm_key_re[w] <= arm_fire;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (arm_fire) begin
        arm_new_raddr[w]  <= early_new_set;
        arm_orig_raddr[w] <= early_orig_set;
      end
    end
  end : g_way_addr

  // ---- Cycle 1: arm request ------------------------------------------------------
  typedef struct packed {
    logic      valid;
    gy_okind_e kind;
    gy_sess_t  session;
    gy_clid_t  clid;
    gy_clid_t  orig_clid;
    ot_set_t   new_set;
    ot_set_t   orig_set;
  } arm_t;

  arm_t arm_q;
  arm_t arm_d;

  assign arm_d.valid     = txsched_ordtab_arm_req.valid;
  assign arm_d.kind      = txsched_ordtab_arm_req.kind;
  assign arm_d.session   = txsched_ordtab_arm_req.session;
  assign arm_d.clid      = txsched_ordtab_arm_req.clid;
  assign arm_d.orig_clid = txsched_ordtab_arm_req.orig_clid;
  assign arm_d.new_set   = ot_hash(txsched_ordtab_arm_req.clid, SET_W);
  assign arm_d.orig_set  = ot_hash(txsched_ordtab_arm_req.orig_clid, SET_W);


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= '0;
    end else begin
      arm_q <= arm_d;
    end
  end

  // ---- Reservations, one per session -------------------------------------------------
  logic     [SESSIONS-1:0] res_valid_q;
  gy_clid_t                res_clid_q      [SESSIONS];
  ot_set_t                 res_set_q       [SESSIONS];
  ot_way_t                 res_way_q       [SESSIONS];
  logic                    res_link_valid_q[SESSIONS];
  ot_set_t                 res_link_set_q  [SESSIONS];
  ot_way_t                 res_link_way_q  [SESSIONS];

  // The take arrives late in cycle 2, so it only loads the take stage. The
  // reservation table is written from the stage one cycle later, and the stage
  // counts as a reservation meanwhile.
  typedef struct packed {
    gy_sess_t session;
    gy_clid_t clid;
    ot_set_t  set;
    ot_way_t  way;
    logic     link_valid;
    ot_set_t  link_set;
    ot_way_t  link_way;
  } res_t;

  logic                  take_valid_q;
  res_t                  take_q;
  res_t                  take_d;
  logic [SESS_IDX_W-1:0] staged_session;

  assign staged_session = take_q.session[SESS_IDX_W-1:0];
  assign res_valid      = res_valid_q;

  // ---- Commit buffer -------------------------------------------------------------
  // A committed order stays visible here until one cycle after its table write,
  // so every lookup finds it here or in the keys it read.
  ot_commit_t                   cb_q           [OT_CB_DEPTH];
  logic       [OT_CB_DEPTH-1:0] cb_valid_q;
  logic       [  OT_CB_PTR_W:0] cb_wr_ptr_q;
  logic       [  OT_CB_PTR_W:0] cb_issue_ptr_q;
  logic       [  OT_CB_PTR_W:0] cb_rd_ptr_q;

  assign cb_count   = cb_wr_ptr_q - cb_rd_ptr_q;
  assign cb_pending = (cb_issue_ptr_q != cb_wr_ptr_q);
  assign cb_head    = cb_q[cb_issue_ptr_q[OT_CB_PTR_W-1:0]];

  // ---- Cycle 2: response -------------------------------------------------------------
  // Both banks were read at the bank-local set, and each ID takes the ways of
  // its own bank.
  ot_key_t [OT_WAYS-1:0] new_key;
  ot_key_t [OT_WAYS-1:0] orig_key;

  assign new_key  = key_new_rdata[ot_bank(arm_q.new_set, BANKS)];
  assign orig_key = key_orig_rdata[ot_bank(arm_q.orig_set, BANKS)];

  logic                     new_present;
  logic       [OT_WAYS-1:0] occupied;
  logic                     set_full;
  ot_way_t                  free_way;
  logic                     orig_found;
  ot_set_t                  orig_loc_set;
  ot_way_t                  orig_loc_way;
  gy_refuse_e               cause;

  always_comb begin
    new_present  = 1'b0;
    occupied     = '0;
    orig_found   = 1'b0;
    orig_loc_set = arm_q.orig_set;
    orig_loc_way = '0;

    // Table ways
    for (int w = 0; w < OT_WAYS; w++) begin
      if (new_key[w].valid) begin
        occupied[w] = 1'b1;
        if (new_key[w].clid == arm_q.clid) begin
          new_present = 1'b1;
        end
      end
      if (orig_key[w].valid && (orig_key[w].clid == arm_q.orig_clid)
          && (orig_key[w].session == arm_q.session) && !orig_found) begin
        orig_found   = 1'b1;
        orig_loc_way = ot_way_t'(w);
      end
    end

    // Reserved ways of undecided orders
    for (int s = 0; s < SESSIONS; s++) begin
      if (res_valid_q[s]) begin
        if (res_clid_q[s] == arm_q.clid) begin
          new_present = 1'b1;
        end
        if (res_set_q[s] == arm_q.new_set) begin
          occupied[res_way_q[s]] = 1'b1;
        end
      end
    end

    if (take_valid_q) begin
      if (take_q.clid == arm_q.clid) begin
        new_present = 1'b1;
      end
      if (take_q.set == arm_q.new_set) begin
        occupied[take_q.way] = 1'b1;
      end
    end

    // Committed orders not yet readable in the table
    for (int i = 0; i < OT_CB_DEPTH; i++) begin
      if (cb_valid_q[i]) begin
        if (cb_q[i].clid == arm_q.clid) begin
          new_present = 1'b1;
        end
        if (cb_q[i].set == arm_q.new_set) begin
          occupied[cb_q[i].way] = 1'b1;
        end
        if ((cb_q[i].clid == arm_q.orig_clid) && (cb_q[i].session == arm_q.session)
            && !orig_found) begin
          orig_found   = 1'b1;
          orig_loc_set = cb_q[i].set;
          orig_loc_way = cb_q[i].way;
        end
      end
    end
  end

  always_comb begin
    free_way = '0;
    for (int w = OT_WAYS - 1; w >= 0; w--) begin
      if (!occupied[w]) begin
        free_way = ot_way_t'(w);
      end
    end
  end

  assign set_full = &occupied;

  always_comb begin
    cause = GY_REFUSE_NONE;
    case (arm_q.kind)
      GY_OKIND_NEW: begin
        if (new_present) begin
          cause = GY_REFUSE_DUP_ID;
        end else if (set_full) begin
          cause = GY_REFUSE_SET_FULL;
        end
      end
      GY_OKIND_CANCEL: begin
        if (new_present) begin
          cause = GY_REFUSE_DUP_ID;
        end else if (!orig_found) begin
          cause = GY_REFUSE_UNKNOWN_ORIG;
        end
      end
      default: begin
        if (new_present) begin
          cause = GY_REFUSE_DUP_ID;
        end else if (!orig_found) begin
          cause = GY_REFUSE_UNKNOWN_ORIG;
        end else if (set_full) begin
          cause = GY_REFUSE_SET_FULL;
        end
      end
    endcase
  end

  assign ordtab_txsched_arm_rsp.valid = arm_q.valid;
  assign ordtab_txsched_arm_rsp.cause = cause;

  // ---- Reservation updates -------------------------------------------------------------
  logic                             take;
  logic [PORTS-1:0]                 order_done;
  logic [PORTS-1:0]                 order_insert;
  logic [PORTS-1:0]                 done_staged;
  logic [PORTS-1:0][SESS_IDX_W-1:0] done_session;
  res_t [PORTS-1:0]                 done_res;
  logic                             staged_kept;

  assign take = txsched_ordtab_arm_take && arm_q.valid && (arm_q.kind != GY_OKIND_CANCEL);

  assign take_d.session = arm_q.session;
  assign take_d.clid = arm_q.clid;
  assign take_d.set = arm_q.new_set;
  assign take_d.way = free_way;
  assign take_d.link_valid = (arm_q.kind == GY_OKIND_REPLACE);
  assign take_d.link_set = orig_loc_set;
  assign take_d.link_way = orig_loc_way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    take_q <= take_d;
  end

  // A commit or abort meets the reservation in the table or in the take stage
  always_comb begin
    staged_kept = take_valid_q;
    for (int p = 0; p < PORTS; p++) begin
      done_session[p] = txspec_commit[p].session[SESS_IDX_W-1:0];
      order_done[p] = txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_ORDER);
      done_staged[p] = take_valid_q && (staged_session == done_session[p]);
      order_insert[p] = order_done[p] && txspec_commit[p].commit
                      && (res_valid_q[done_session[p]] || done_staged[p]);
      if (done_staged[p]) begin
        done_res[p] = take_q;
      end else begin
        done_res[p].session    = txspec_commit[p].session;
        done_res[p].clid       = res_clid_q[done_session[p]];
        done_res[p].set        = res_set_q[done_session[p]];
        done_res[p].way        = res_way_q[done_session[p]];
        done_res[p].link_valid = res_link_valid_q[done_session[p]];
        done_res[p].link_set   = res_link_set_q[done_session[p]];
        done_res[p].link_way   = res_link_way_q[done_session[p]];
      end
      if (order_done[p] && done_staged[p]) begin
        staged_kept = 1'b0;
      end
    end
  end

  // A cancel reserved nothing, so its commit finds no reservation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (order_done[p]) begin
          res_valid_q[done_session[p]] <= 1'b0;
        end
      end
      if (staged_kept) begin
        res_valid_q[staged_session] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid_q) begin
      res_clid_q[staged_session]       <= take_q.clid;
      res_set_q[staged_session]        <= take_q.set;
      res_way_q[staged_session]        <= take_q.way;
      res_link_valid_q[staged_session] <= take_q.link_valid;
      res_link_set_q[staged_session]   <= take_q.link_set;
      res_link_way_q[staged_session]   <= take_q.link_way;
    end
  end

  // ---- Commit buffer updates -------------------------------------------------------------
  ot_commit_t [PORTS-1:0] insert_entry;
  logic [OT_CB_PTR_W:0] push_ptr[PORTS+1];

  always_comb begin
    push_ptr[0] = cb_wr_ptr_q;
    for (int p = 0; p < PORTS; p++) begin
      insert_entry[p].session    = txspec_commit[p].session;
      insert_entry[p].clid       = done_res[p].clid;
      insert_entry[p].set        = done_res[p].set;
      insert_entry[p].way        = done_res[p].way;
      insert_entry[p].vseq       = txspec_commit[p].vseq;
      insert_entry[p].link_valid = done_res[p].link_valid;
      insert_entry[p].link_set   = done_res[p].link_set;
      insert_entry[p].link_way   = done_res[p].link_way;
      push_ptr[p+1]              = push_ptr[p] + (OT_CB_PTR_W + 1)'(order_insert[p]);
    end
  end

  always_comb begin
    cb_push_count = '0;
    for (int p = 0; p < PORTS; p++) begin
      cb_push_count = cb_push_count + 2'(order_insert[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_wr_ptr_q    <= '0;
      cb_issue_ptr_q <= '0;
      cb_rd_ptr_q    <= '0;
    end else begin
      cb_wr_ptr_q <= push_ptr[PORTS];
      if (cb_issue) begin
        cb_issue_ptr_q <= cb_issue_ptr_q + 1'b1;
      end
      if (cb_release) begin
        cb_rd_ptr_q <= cb_rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_valid_q <= '0;
    end else begin
      if (cb_release) begin
        cb_valid_q[cb_rd_ptr_q[OT_CB_PTR_W-1:0]] <= 1'b0;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (order_insert[p]) begin
          cb_valid_q[push_ptr[p][OT_CB_PTR_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (order_insert[p]) begin
        cb_q[push_ptr[p][OT_CB_PTR_W-1:0]] <= insert_entry[p];
      end
    end
  end

endmodule
