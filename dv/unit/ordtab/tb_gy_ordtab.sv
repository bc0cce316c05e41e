// =============================================================================
// tb_gy_ordtab.sv : gy_ordtab directed and random unit tests
// =============================================================================

module tb_gy_ordtab;
  import gy_pkg::*;

  parameter bit SMALL = 1'b0;

  localparam int unsigned PORTS = SMALL ? GY_SMALL_PORTS : GY_LARGE_PORTS;
  localparam int unsigned SESSIONS = SMALL ? GY_SMALL_SESSIONS : GY_LARGE_SESSIONS;
  localparam int unsigned ORDERS = SMALL ? GY_SMALL_ORDERS : GY_LARGE_ORDERS;
  localparam int unsigned WAYS = 4;
  localparam int unsigned SETS = ORDERS / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);

  // ---- DUT -------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  logic                       arm0_valid;
  gy_arm_t                    arm0;
  gy_ot_arm_req_t             arm_req;
  gy_ot_arm_rsp_t             arm_rsp;
  logic                       arm_take;
  gy_tx_commit_t  [PORTS-1:0] commit;
  logic           [PORTS-1:0] rec_valid;
  gy_vrec_t       [PORTS-1:0] rec;
  logic           [PORTS-1:0] rec_ready;
  gy_ot_sweep_t               sweep;
  logic                       sweep_done_valid;
  gy_sess_t                   sweep_done_session;
  logic           [PORTS-1:0] evt_valid;
  gy_ord_evt_t    [PORTS-1:0] evt;
  logic                       init_done;

  gy_ordtab #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .ORDERS  (ORDERS)
  ) dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .ord_arm_valid                    (arm0_valid),
      .ord_arm_ready                    (init_done),
      .ord_arm                          (arm0),
      .txsched_ordtab_arm_req           (arm_req),
      .ordtab_txsched_arm_rsp           (arm_rsp),
      .txsched_ordtab_arm_take          (arm_take),
      .txspec_commit                    (commit),
      .frame_ordtab_rec_valid           (rec_valid),
      .frame_ordtab_rec                 (rec),
      .ordtab_frame_rec_ready           (rec_ready),
      .session_ordtab_sweep             (sweep),
      .ordtab_session_sweep_done_valid  (sweep_done_valid),
      .ordtab_session_sweep_done_session(sweep_done_session),
      .ord_evt_valid                    (evt_valid),
      .ord_evt                          (evt),
      .ordtab_init_done                 (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---- Reference model -------------------------------------------------------
  typedef struct {
    int       session;
    bit       live;
    gy_qty_t  leaves;
    gy_vseq_t vseq;
    bit       has_orig;
    gy_clid_t orig;
    longint   since;
  } entry_t;

  typedef struct {
    bit       valid;
    gy_clid_t clid;
    bit       has_orig;
    gy_clid_t orig;
  } res_t;

  // The table as the venue rules define it, written from the specification
  class ordtab_model;
    entry_t          table_m      [gy_clid_t];
    res_t            res_m        [ SESSIONS];
    longint unsigned freed_m      [gy_clid_t];
    int              swept_m      [gy_clid_t];
    gy_ord_evt_t     expect_q     [        $];
    longint unsigned now;
    int              stale_window;

    // Set index: XOR of the ID's SET_W-bit fields, the last one zero-padded
    function int set_of(gy_clid_t id);
      int h;
      h = 0;
      for (int i = 0; i < 64; i += SET_W) begin
        h = h ^ int'((id >> i) & ((64'd1 << SET_W) - 1));
      end
      return h;
    endfunction

    // Lost orders leave the table as the sweep passes their set, so each one
    // may be seen until its sweep is done
    function bit recently_freed(gy_clid_t id);
      return swept_m.exists(id) ||
          (freed_m.exists(id) && ((now - freed_m[id]) <= longint'(stale_window)));
    endfunction

    function void sweep_done(int s);
      gy_clid_t done[$];
      foreach (swept_m[k]) begin
        if (swept_m[k] == s) begin
          done.push_back(k);
        end
      end
      foreach (done[i]) begin
        swept_m.delete(done[i]);
        freed_m[done[i]] = now;
      end
    endfunction

    function void free(gy_clid_t id);
      table_m.delete(id);
      freed_m[id] = now;
    endfunction

    // Expected cause; stale adds orders freed in the last few cycles, which a
    // lookup may still see
    function gy_refuse_e cause(gy_okind_e kind, int s, gy_clid_t id, gy_clid_t orig, bit stale);
      bit present;
      bit orig_ok;
      int used;
      int set;
      set     = set_of(id);
      present = table_m.exists(id) || (stale && recently_freed(id));
      used    = 0;
      foreach (table_m[k]) begin
        if (set_of(k) == set) begin
          used++;
        end
      end
      if (stale) begin
        foreach (freed_m[k]) begin
          if (recently_freed(
                  k
              ) && !swept_m.exists(
                  k
              ) && !table_m.exists(
                  k
              ) && (set_of(
                  k
              ) == set)) begin
            used++;
          end
        end
        foreach (swept_m[k]) begin
          if (set_of(k) == set) begin
            used++;
          end
        end
      end
      for (int x = 0; x < SESSIONS; x++) begin
        if (res_m[x].valid) begin
          if (res_m[x].clid == id) begin
            present = 1'b1;
          end
          if (set_of(res_m[x].clid) == set) begin
            used++;
          end
        end
      end
      orig_ok = (table_m.exists(orig) && (table_m[orig].session == s)) ||
          (stale && recently_freed(orig));
      case (kind)
        GY_OKIND_NEW: begin
          if (present) return GY_REFUSE_DUP_ID;
          if (used >= WAYS) return GY_REFUSE_SET_FULL;
        end
        GY_OKIND_CANCEL: begin
          if (present) return GY_REFUSE_DUP_ID;
          if (!orig_ok) return GY_REFUSE_UNKNOWN_ORIG;
        end
        default: begin
          if (present) return GY_REFUSE_DUP_ID;
          if (!orig_ok) return GY_REFUSE_UNKNOWN_ORIG;
          if (used >= WAYS) return GY_REFUSE_SET_FULL;
        end
      endcase
      return GY_REFUSE_NONE;
    endfunction

    function void expect_evt(int s, gy_oevt_e kind, gy_clid_t id, gy_qty_t leaves,
                             gy_qty_t fill_qty, gy_price_t fill_price);
      gy_ord_evt_t e;
      e.session    = gy_sess_t'(s);
      e.kind       = kind;
      e.clid       = id;
      e.leaves     = leaves;
      e.fill_qty   = fill_qty;
      e.fill_price = fill_price;
      expect_q.push_back(e);
    endfunction

    // A record applied when the table accepts it
    function void record(gy_vrec_t r);
      int s;
      s = int'(r.session);
      if (!table_m.exists(r.clid) || (table_m[r.clid].session != s)) begin
        expect_evt(s, GY_OEVT_UNKNOWN_ID, r.clid, r.leaves, r.fill_qty, r.fill_price);
        return;
      end
      case (r.kind)
        GY_VREC_ACK: begin
          entry_t e;
          e = table_m[r.clid];
          expect_evt(s, GY_OEVT_ACK, r.clid, r.leaves, r.fill_qty, r.fill_price);
          table_m[r.clid].live     = 1'b1;
          table_m[r.clid].leaves   = r.leaves;
          table_m[r.clid].has_orig = 1'b0;
          if (e.has_orig && table_m.exists(
                  e.orig
              ) && (table_m[e.orig].session == s) && ($signed(
                  e.vseq - table_m[e.orig].vseq
              ) > 0)) begin
            expect_evt(s, GY_OEVT_REPLACED, e.orig, table_m[e.orig].leaves, 0, 0);
            free(e.orig);
          end
        end
        GY_VREC_FILL: begin
          bit over;
          over = table_m[r.clid].live && (r.fill_qty > table_m[r.clid].leaves);
          expect_evt(s, over ? GY_OEVT_OVERFILL : GY_OEVT_FILL, r.clid, r.leaves, r.fill_qty,
                     r.fill_price);
          table_m[r.clid].live   = 1'b1;
          table_m[r.clid].leaves = r.leaves;
          if (r.leaves == 0) begin
            free(r.clid);
          end
        end
        GY_VREC_REJECT: begin
          expect_evt(s, GY_OEVT_REJECT, r.clid, table_m[r.clid].leaves, r.fill_qty, r.fill_price);
          if (r.reason < 8'h80) begin
            free(r.clid);
          end
        end
        default: begin
          expect_evt(s, GY_OEVT_CANCEL_ACK, r.clid, r.leaves, r.fill_qty, r.fill_price);
          free(r.clid);
        end
      endcase
    endfunction

    // Login accept: every order of the session at or above the figure is lost
    function void sweep(int s, gy_vseq_t figure);
      gy_clid_t lost[$];
      foreach (table_m[k]) begin
        if ((table_m[k].session == s) && ($signed(table_m[k].vseq - figure) >= 0)) begin
          lost.push_back(k);
        end
      end
      foreach (lost[i]) begin
        expect_evt(s, GY_OEVT_LOST, lost[i], table_m[lost[i]].leaves, 0, 0);
        free(lost[i]);
        swept_m[lost[i]] = s;
      end
    endfunction
  endclass

  ordtab_model m;
  gy_vseq_t    vseq_m      [SESSIONS];
  int          errors;
  string       test_name;
  string       case_name;
  int unsigned rnd_state;
  int          events_seen;
  int          kind_seen   [       8];
  int unsigned seed;

  function automatic int unsigned rnd();
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return rnd_state;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR %s: %s (cycle %0d)", test_name, msg, cycle);
  endtask

  always @(posedge clk) begin
    if (m != null) begin
      m.now = cycle;
    end
  end

  // Events of one order must come in order; orders may interleave, and the
  // banks report on their own ports
  task automatic check_evt(int b, gy_ord_evt_t e);
    int idx;
    idx = -1;
    events_seen++;
    kind_seen[int'(e.kind)]++;
    if (int'(m.set_of(e.clid) % PORTS) != b) begin
      fail($sformatf("event %s clid %0h on the port of bank %0d", e.kind.name(), e.clid, b));
    end
    foreach (m.expect_q[i]) begin
      if ((idx < 0) && (m.expect_q[i].clid == e.clid)) begin
        idx = i;
      end
    end
    if (idx < 0) begin
      fail($sformatf("unexpected event %s clid %0h", e.kind.name(), e.clid));
    end else if (m.expect_q[idx] != e) begin
      fail($sformatf(
           "event %s clid %0h leaves %0d, expected %s leaves %0d",
           e.kind.name(),
           e.clid,
           e.leaves,
           m.expect_q[idx].kind.name(),
           m.expect_q[idx].leaves
           ));
      m.expect_q.delete(idx);
    end else begin
      m.expect_q.delete(idx);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < PORTS; b++) begin
        if (evt_valid[b]) begin
          check_evt(b, evt[b]);
        end
      end
    end
  end

  // Accepted records update the model in acceptance order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (rec_valid[p] && rec_ready[p]) begin
          m.record(rec[p]);
        end
      end
    end
  end

  // ---- Stimulus helpers ------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Arm handshake in cycle 0, as on the engine's arm port
  task automatic arm_port(int s, gy_clid_t id, gy_clid_t orig);
    arm0_valid     = 1'b1;
    arm0           = '0;
    arm0.session   = gy_sess_t'(s);
    arm0.clid      = id;
    arm0.orig_clid = orig;
  endtask

  // Arm lookup in cycle 1, response and take in cycle 2. The take follows the
  // response, as the scheduler would, unless the test declines the order.
  task automatic arm(gy_okind_e kind, int s, gy_clid_t id, gy_clid_t orig, bit want,
                     output gy_refuse_e got);
    gy_refuse_e now_cause;
    gy_refuse_e stale_cause;
    arm_port(s, id, orig);
    tick();
    arm0_valid        = 1'b0;
    arm_req.valid     = 1'b1;
    arm_req.kind      = kind;
    arm_req.session   = gy_sess_t'(s);
    arm_req.clid      = id;
    arm_req.orig_clid = orig;
    tick();
    arm_req     = '0;
    now_cause   = m.cause(kind, s, id, orig, 1'b0);
    stale_cause = m.cause(kind, s, id, orig, 1'b1);
    got         = arm_rsp.cause;
    if (!arm_rsp.valid) begin
      fail("no arm response in cycle 2");
    end else if ((got != now_cause) && (got != stale_cause)) begin
      fail($sformatf(
           "arm %s s%0d id %0h orig %0h: %s, expected %s",
           kind.name(),
           s,
           id,
           orig,
           got.name(),
           now_cause.name()
           ));
    end
    if ((got == GY_REFUSE_NONE) && want) begin
      arm_take = 1'b1;
      if (kind != GY_OKIND_CANCEL) begin
        m.res_m[s].valid    = 1'b1;
        m.res_m[s].clid     = id;
        m.res_m[s].has_orig = (kind == GY_OKIND_REPLACE);
        m.res_m[s].orig     = orig;
      end
    end
    #1;
    @(posedge clk);
    #1;
    arm_take = 1'b0;
  endtask

  // Two lookups back to back: the second reads its set while the first takes
  task automatic arm_pair(int s1, gy_clid_t id1, gy_refuse_e c1, int s2, gy_clid_t id2,
                          gy_refuse_e c2);
    arm_port(s1, id1, '0);
    tick();
    arm_port(s2, id2, '0);
    arm_req         = '0;
    arm_req.valid   = 1'b1;
    arm_req.kind    = GY_OKIND_NEW;
    arm_req.session = gy_sess_t'(s1);
    arm_req.clid    = id1;
    tick();
    arm0_valid = 1'b0;
    if ((arm_rsp.cause != c1) || (m.cause(GY_OKIND_NEW, s1, id1, '0, 1'b0) != c1)) begin
      fail($sformatf("first of pair: %s, expected %s", arm_rsp.cause.name(), c1.name()));
    end
    if (arm_rsp.cause == GY_REFUSE_NONE) begin
      arm_take    = 1'b1;
      m.res_m[s1] = '{valid: 1'b1, clid: id1, has_orig: 1'b0, orig: '0};
    end
    arm_req.session = gy_sess_t'(s2);
    arm_req.clid    = id2;
    tick();
    arm_take = 1'b0;
    arm_req  = '0;
    if ((arm_rsp.cause != c2) || (m.cause(GY_OKIND_NEW, s2, id2, '0, 1'b0) != c2)) begin
      fail($sformatf("second of pair: %s, expected %s", arm_rsp.cause.name(), c2.name()));
    end
    if (arm_rsp.cause == GY_REFUSE_NONE) begin
      arm_take = 1'b1;
      m.res_m[s2] = '{valid: 1'b1, clid: id2, has_orig: 1'b0, orig: '0};
    end
    tick();
    arm_take = 1'b0;
  endtask

  task automatic expect_arm(gy_okind_e kind, int s, gy_clid_t id, gy_clid_t orig, bit want,
                            gy_refuse_e cause);
    gy_refuse_e got;
    arm(kind, s, id, orig, want, got);
    if (got != cause) begin
      fail($sformatf(
           "arm %s id %0h gave %s, test expects %s", kind.name(), id, got.name(), cause.name()));
    end
  endtask

  // Commit or abort of the session's undecided order on its port
  task automatic decide(int s, bit ok);
    int p;
    p                 = s % PORTS;
    commit[p]         = '0;
    commit[p].valid   = 1'b1;
    commit[p].commit  = ok;
    commit[p].port    = gy_port_t'(p);
    commit[p].session = gy_sess_t'(s);
    commit[p].kind    = GY_TXK_ORDER;
    commit[p].vseq    = vseq_m[s];
    if (ok && m.res_m[s].valid) begin
      m.table_m[m.res_m[s].clid] = '{
          session: s,
          live: 1'b0,
          leaves: '0,
          vseq: vseq_m[s],
          has_orig: m.res_m[s].has_orig,
          orig: m.res_m[s].orig,
          since: cycle
      };
    end
    if (ok) begin
      vseq_m[s] = vseq_m[s] + 1;
    end
    m.res_m[s].valid = 1'b0;
    tick();
    commit[p] = '0;
  endtask

  task automatic order(int s, gy_clid_t id);
    expect_arm(GY_OKIND_NEW, s, id, '0, 1'b1, GY_REFUSE_NONE);
    tick(2);
    decide(s, 1'b1);
  endtask

  // Present one record on the session's port and wait for it to be taken
  task automatic send(int s, gy_vrec_e kind, gy_clid_t id, int leaves, int fill_qty = 0,
                      int reason = 0);
    int p;
    p                 = s % PORTS;
    rec_valid[p]      = 1'b1;
    rec[p]            = '0;
    rec[p].session    = gy_sess_t'(s);
    rec[p].kind       = kind;
    rec[p].clid       = id;
    rec[p].leaves     = gy_qty_t'(leaves);
    rec[p].fill_qty   = gy_qty_t'(fill_qty);
    rec[p].fill_price = 64'd1000 + 64'(fill_qty);
    rec[p].reason     = 8'(reason);
    do begin
      @(posedge clk);
    end while (!rec_ready[p]);
    #1;
    rec_valid[p] = 1'b0;
  endtask

  task automatic settle();
    tick(12);
    if (m.expect_q.size() != 0) begin
      fail($sformatf(
           "%0d expected events missing, first %s clid %0h",
           m.expect_q.size(),
           m.expect_q[0].kind.name(),
           m.expect_q[0].clid
           ));
      m.expect_q.delete();
    end
  endtask

  task automatic do_sweep(int s, gy_vseq_t figure);
    m.sweep(s, figure);
    sweep_open[s] = 1'b1;
    sweep_seen[s] = 1'b0;
    sweep.valid   = 1'b1;
    sweep.session = gy_sess_t'(s);
    sweep.vseq    = figure;
    tick();
    sweep = '0;
  endtask

  bit sweep_open[SESSIONS];
  bit sweep_seen[SESSIONS];

  always @(posedge clk) begin
    if (rst_n && sweep_done_valid) begin
      int s;
      s = int'(sweep_done_session);
      if (!sweep_open[s]) begin
        fail($sformatf("sweep done for s%0d, which has no sweep", s));
      end
      sweep_open[s] = 1'b0;
      sweep_seen[s] = 1'b1;
      m.sweep_done(s);
    end
  end

  task automatic wait_sweep_done(int s, int bound);
    for (int i = 0; i < bound; i++) begin
      if (sweep_seen[s]) begin
        return;
      end
      tick();
    end
    fail($sformatf("sweep of s%0d did not finish", s));
  endtask

  // IDs whose XOR fold is zero, so all land in set 0
  function automatic gy_clid_t same_set_id(int k);
    return (gy_clid_t'(k) << SET_W) | gy_clid_t'(k);
  endfunction

  task automatic reset_dut();
    rst_n      = 1'b0;
    arm0_valid = 1'b0;
    arm0       = '0;
    arm_req    = '0;
    arm_take   = 1'b0;
    commit     = '0;
    rec_valid  = '0;
    rec        = '0;
    sweep      = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      m.res_m[s] = '{valid: 1'b0, clid: '0, has_orig: 1'b0, orig: '0};
      vseq_m[s]  = 32'd1;
    end
    tick(3);
    rst_n = 1'b1;
    for (int i = 0; i < SETS + 10; i++) begin
      if (init_done) begin
        break;
      end
      tick();
    end
    if (!init_done) begin
      fail("no init done");
    end
    tick();
  endtask

  // ---- Directed tests ----------------------------------------------------------

  // New order: lookup, reservation, insert at commit, ack
  task automatic test_new();
    order(1, 64'h1000_0001);
    tick(5);
    send(1, GY_VREC_ACK, 64'h1000_0001, 100);
    settle();
    // Refused arms reserve nothing
    expect_arm(GY_OKIND_NEW, 2, 64'h1000_0002, '0, 1'b0, GY_REFUSE_NONE);
    tick(2);
    expect_arm(GY_OKIND_NEW, 3, 64'h1000_0002, '0, 1'b1, GY_REFUSE_NONE);
    tick(2);
    decide(3, 1'b1);
    tick(4);
    send(3, GY_VREC_ACK, 64'h1000_0002, 7);
    settle();
  endtask

  // Duplicate IDs: committed, reserved by another session, released by abort
  task automatic test_dup();
    order(1, 64'hABC);
    tick(4);
    expect_arm(GY_OKIND_NEW, 2, 64'hABC, '0, 1'b1, GY_REFUSE_DUP_ID);
    expect_arm(GY_OKIND_NEW, 2, 64'hDEF, '0, 1'b1, GY_REFUSE_NONE);
    expect_arm(GY_OKIND_NEW, 3, 64'hDEF, '0, 1'b1, GY_REFUSE_DUP_ID);
    // The abort releases the way and the ID in its own cycle
    decide(2, 1'b0);
    expect_arm(GY_OKIND_NEW, 3, 64'hDEF, '0, 1'b1, GY_REFUSE_NONE);
    tick(1);
    decide(3, 1'b1);
    // A replace whose new ID equals a live ID is a duplicate
    expect_arm(GY_OKIND_REPLACE, 1, 64'hDEF, 64'hABC, 1'b1, GY_REFUSE_DUP_ID);
    tick(4);
    send(1, GY_VREC_ACK, 64'hABC, 5);
    send(3, GY_VREC_ACK, 64'hDEF, 6);
    settle();
    // Back to back: the second lookup sees the first one's reservation
    arm_pair(4, 64'hE01, GY_REFUSE_NONE, 5, 64'hE01, GY_REFUSE_DUP_ID);
    decide(4, 1'b1);
    arm_pair(5, same_set_id(1), GY_REFUSE_NONE, 6, same_set_id(2), GY_REFUSE_NONE);
    arm_pair(7, same_set_id(3), GY_REFUSE_NONE, 1, same_set_id(4), GY_REFUSE_NONE);
    arm_pair(2, same_set_id(5), GY_REFUSE_SET_FULL, 3, same_set_id(6), GY_REFUSE_SET_FULL);
    decide(5, 1'b1);
    decide(6, 1'b0);
    decide(7, 1'b1);
    decide(1, 1'b1);
    arm_pair(2, same_set_id(5), GY_REFUSE_NONE, 3, same_set_id(6), GY_REFUSE_SET_FULL);
    decide(2, 1'b1);
    settle();
  endtask

  // Unknown originals and unknown IDs in records
  task automatic test_unknown();
    order(1, 64'h77);
    tick(4);
    expect_arm(GY_OKIND_CANCEL, 1, 64'h78, 64'h99, 1'b1, GY_REFUSE_UNKNOWN_ORIG);
    expect_arm(GY_OKIND_REPLACE, 1, 64'h79, 64'h99, 1'b1, GY_REFUSE_UNKNOWN_ORIG);
    // Another session's order is not a known original
    expect_arm(GY_OKIND_CANCEL, 2, 64'h7A, 64'h77, 1'b1, GY_REFUSE_UNKNOWN_ORIG);
    send(1, GY_VREC_FILL, 64'h99, 0, 5);
    send(2, GY_VREC_ACK, 64'h77, 5);
    send(1, GY_VREC_ACK, 64'h77, 5);
    settle();
  endtask

  // Four orders fill set 0, the fifth is refused until one is freed
  task automatic test_full_set();
    for (int k = 1; k <= 3; k++) begin
      order(k, same_set_id(k));
      tick(2);
    end
    // The fourth way is only reserved, which still fills the set
    expect_arm(GY_OKIND_NEW, 4, same_set_id(4), '0, 1'b1, GY_REFUSE_NONE);
    expect_arm(GY_OKIND_NEW, 5, same_set_id(5), '0, 1'b1, GY_REFUSE_SET_FULL);
    expect_arm(GY_OKIND_REPLACE, 1, same_set_id(6), same_set_id(1), 1'b1, GY_REFUSE_SET_FULL);
    decide(4, 1'b1);
    tick(4);
    expect_arm(GY_OKIND_NEW, 5, same_set_id(5), '0, 1'b1, GY_REFUSE_SET_FULL);
    // A cancel needs no way
    expect_arm(GY_OKIND_CANCEL, 2, 64'h5555, same_set_id(2), 1'b1, GY_REFUSE_NONE);
    decide(2, 1'b1);
    send(2, GY_VREC_CANCEL_ACK, same_set_id(2), 0, 30);
    tick(8);
    expect_arm(GY_OKIND_NEW, 5, same_set_id(5), '0, 1'b1, GY_REFUSE_NONE);
    decide(5, 1'b1);
    tick(4);
    expect_arm(GY_OKIND_NEW, 6, same_set_id(6), '0, 1'b1, GY_REFUSE_SET_FULL);
    settle();
  endtask

  // Replace: the ack of the new ID retires the original; a rejected replace
  // leaves the original live
  task automatic test_replace();
    order(1, 64'h100);
    tick(4);
    send(1, GY_VREC_ACK, 64'h100, 50);
    send(1, GY_VREC_FILL, 64'h100, 40, 10);
    expect_arm(GY_OKIND_REPLACE, 1, 64'h101, 64'h100, 1'b1, GY_REFUSE_NONE);
    tick(3);
    decide(1, 1'b1);
    tick(4);
    send(1, GY_VREC_ACK, 64'h101, 60);
    tick(10);
    expect_arm(GY_OKIND_CANCEL, 1, 64'h102, 64'h100, 1'b1, GY_REFUSE_UNKNOWN_ORIG);
    expect_arm(GY_OKIND_CANCEL, 1, 64'h102, 64'h101, 1'b0, GY_REFUSE_NONE);
    // Rejected replace
    expect_arm(GY_OKIND_REPLACE, 1, 64'h103, 64'h101, 1'b1, GY_REFUSE_NONE);
    decide(1, 1'b1);
    tick(4);
    send(1, GY_VREC_REJECT, 64'h103, 0, 0, 8'h05);
    send(1, GY_VREC_FILL, 64'h101, 20, 40);
    tick(8);
    expect_arm(GY_OKIND_NEW, 2, 64'h103, '0, 1'b0, GY_REFUSE_NONE);
    // A replace reserved and aborted frees its way
    expect_arm(GY_OKIND_REPLACE, 1, 64'h104, 64'h101, 1'b1, GY_REFUSE_NONE);
    decide(1, 1'b0);
    expect_arm(GY_OKIND_NEW, 2, 64'h104, '0, 1'b0, GY_REFUSE_NONE);
    settle();
  endtask

  // Cancel ack frees with leaves; a rejected cancel keeps the original
  task automatic test_cancel();
    order(2, 64'h200);
    order(2, 64'h201);
    tick(4);
    send(2, GY_VREC_ACK, 64'h200, 10);
    send(2, GY_VREC_ACK, 64'h201, 10);
    expect_arm(GY_OKIND_CANCEL, 2, 64'h202, 64'h200, 1'b1, GY_REFUSE_NONE);
    decide(2, 1'b1);
    send(2, GY_VREC_CANCEL_ACK, 64'h200, 0, 10);
    expect_arm(GY_OKIND_CANCEL, 2, 64'h203, 64'h201, 1'b1, GY_REFUSE_NONE);
    decide(2, 1'b1);
    send(2, GY_VREC_REJECT, 64'h201, 0, 0, 8'h81);
    tick(8);
    expect_arm(GY_OKIND_CANCEL, 2, 64'h204, 64'h200, 1'b0, GY_REFUSE_UNKNOWN_ORIG);
    expect_arm(GY_OKIND_CANCEL, 2, 64'h204, 64'h201, 1'b0, GY_REFUSE_NONE);
    send(2, GY_VREC_FILL, 64'h201, 4, 6);
    settle();
  endtask

  // A cancel's own ID must be free on every session, ahead of the original check
  task automatic test_cancel_dup();
    order(1, 64'hC00);
    order(1, 64'hC01);
    tick(4);
    send(1, GY_VREC_ACK, 64'hC00, 10);
    send(1, GY_VREC_ACK, 64'hC01, 10);
    tick(8);
    expect_arm(GY_OKIND_CANCEL, 2, 64'hC00, 64'hC99, 1'b0, GY_REFUSE_DUP_ID);
    expect_arm(GY_OKIND_CANCEL, 1, 64'hC00, 64'hC01, 1'b1, GY_REFUSE_DUP_ID);
    // Reserved by an undecided order
    expect_arm(GY_OKIND_NEW, 3, 64'hC02, '0, 1'b1, GY_REFUSE_NONE);
    expect_arm(GY_OKIND_CANCEL, 1, 64'hC02, 64'hC01, 1'b1, GY_REFUSE_DUP_ID);
    decide(3, 1'b0);
    expect_arm(GY_OKIND_CANCEL, 1, 64'hC02, 64'hC01, 1'b0, GY_REFUSE_NONE);
    send(1, GY_VREC_FILL, 64'hC00, 0, 10);
    send(1, GY_VREC_FILL, 64'hC01, 0, 10);
    settle();
  endtask

  // Fills count down leaves; leaves 0 frees the order
  task automatic test_fill();
    order(1, 64'h300);
    tick(4);
    send(1, GY_VREC_ACK, 64'h300, 100);
    send(1, GY_VREC_FILL, 64'h300, 70, 30);
    send(1, GY_VREC_FILL, 64'h300, 20, 50);
    send(1, GY_VREC_FILL, 64'h300, 0, 20);
    send(1, GY_VREC_FILL, 64'h300, 0, 1);
    tick(8);
    expect_arm(GY_OKIND_NEW, 1, 64'h300, '0, 1'b0, GY_REFUSE_NONE);
    settle();
  endtask

  // A fill above the leaves quantity is flagged
  task automatic test_overfill();
    order(1, 64'h400);
    tick(4);
    send(1, GY_VREC_ACK, 64'h400, 10);
    send(1, GY_VREC_FILL, 64'h400, 0, 11);
    order(1, 64'h401);
    tick(4);
    send(1, GY_VREC_ACK, 64'h401, 10);
    send(1, GY_VREC_FILL, 64'h401, 5, 10);
    send(1, GY_VREC_FILL, 64'h401, 0, 6);
    settle();
  endtask

  // Login accept with expected sequence 8: orders 8 and above are lost, the
  // order committed after the accept is never swept
  task automatic test_sweep();
    for (int i = 0; i < 10; i++) begin
      order(1, 64'h500 + 64'(i));
      tick(1);
    end
    order(2, 64'h600);
    order(2, 64'h601);
    tick(6);
    send(1, GY_VREC_ACK, 64'h506, 9);
    do_sweep(1, 32'd8);
    vseq_m[1] = 32'd8;
    wait_sweep_done(1, 6 * SETS);
    settle();
    order(1, 64'h510);
    tick(4);
    send(1, GY_VREC_ACK, 64'h510, 3);
    send(1, GY_VREC_ACK, 64'h508, 3);
    send(2, GY_VREC_ACK, 64'h601, 3);
    settle();
    // Sweep of a session at a sequence that wrapped
    vseq_m[3] = 32'hFFFF_FFFE;
    for (int i = 0; i < 4; i++) begin
      order(3, 64'h700 + 64'(i));
    end
    do_sweep(3, 32'hFFFF_FFFF);
    wait_sweep_done(3, 6 * SETS);
    settle();
  endtask

  // Back-to-back records from both ports: one accepted per cycle
  int rate_accepted;

  task automatic rate_port(int p, int n);
    for (int i = 0; i < n; i++) begin
      if ((i % SESSIONS) % PORTS == p) begin
        send(i % SESSIONS, GY_VREC_ACK, 64'h9000 + 64'(i), 10 + i + int'(cycle % 7));
        rate_accepted++;
      end
    end
  endtask

  task automatic test_rate();
    int     n;
    longint t0;
    n = 40;
    for (int i = 0; i < n; i++) begin
      order(i % SESSIONS, 64'h9000 + 64'(i));
    end
    tick(6);
    rate_accepted = 0;
    t0            = cycle;
    fork
      rate_port(0, n);
      if (PORTS > 1) begin
        rate_port(PORTS - 1, n);
      end
    join
    $display("INFO %s: %0d records in %0d cycles", test_name, rate_accepted, cycle - t0);
    if ((cycle - t0) > longint'(rate_accepted + 2)) begin
      fail("records not taken one per cycle");
    end
    settle();

    // Arm lookups read their own key copies
    rate_accepted = 0;
    t0            = cycle;
    fork
      arm_flood(n + 4, 1'b0);
      rate_port(0, n);
      if (PORTS > 1) begin
        rate_port(PORTS - 1, n);
      end
    join
    $display("INFO %s: %0d records in %0d cycles beside an arm every cycle", test_name,
             rate_accepted, cycle - t0);
    if ((cycle - t0) > longint'(rate_accepted + 6)) begin
      fail("records not taken one per cycle beside new and cancel arms");
    end
    settle();

    rate_accepted = 0;
    t0            = cycle;
    fork
      arm_flood(n + 4, 1'b1);
      rate_port(0, n);
      if (PORTS > 1) begin
        rate_port(PORTS - 1, n);
      end
    join
    $display("INFO %s: %0d records in %0d cycles beside a replace arm every cycle", test_name,
             rate_accepted, cycle - t0);
    if ((cycle - t0) > longint'(rate_accepted + 6)) begin
      fail("records not taken one per cycle beside replace arms");
    end
    settle();
  endtask

  // ---- Two-bank dispatch --------------------------------------------------------
  // IDs of the form base + 2k + bank keep every higher fold bit at zero, so
  // the bank is bit 0 of the ID.
  function automatic gy_clid_t bank_id(int k, int bank);
    return 64'hA000 + 64'(2 * k + bank);
  endfunction

  task automatic bank_port(int p, gy_clid_t ids[$]);
    foreach (ids[i]) begin
      send(p, GY_VREC_ACK, ids[i], 20 + i);
      rate_accepted++;
    end
  endtask

  task automatic bank_phase(string what, gy_clid_t ids0[$], gy_clid_t ids1[$], int bound);
    longint t0;
    rate_accepted = 0;
    t0            = cycle;
    fork
      bank_port(0, ids0);
      if (PORTS > 1) begin
        bank_port(1, ids1);
      end
    join
    // Count to the last event, because the queues take records ahead of the
    // banks
    for (int i = 0; (i < 4 * bound) && (m.expect_q.size() != 0); i++) begin
      tick();
    end
    $display("INFO %s: %0d records to their events in %0d cycles, %s", test_name, rate_accepted,
             cycle - t0, what);
    if ((cycle - t0) > longint'(bound)) begin
      fail($sformatf("%s took %0d cycles, bound %0d", what, cycle - t0, bound));
    end
    settle();
  endtask

  task automatic test_banks();
    int       n;
    gy_clid_t both0 [$];
    gy_clid_t both1 [$];
    gy_clid_t one0  [$];
    gy_clid_t one1  [$];
    gy_clid_t mixed0[$];
    n = 24;
    // Sessions 0 and 1 sit on ports 0 and 1 (one port in the small build)
    for (int k = 0; k < n; k++) begin
      order(0, bank_id(k, k % 2));
      order(1 % SESSIONS, bank_id(n + k, (k + 1) % 2));
    end
    tick(6);
    for (int k = 0; k < n; k++) begin
      both0.push_back(bank_id(k, k % 2));
      both1.push_back(bank_id(n + k, (k + 1) % 2));
      if (k % 2 == 0) begin
        one0.push_back(bank_id(k, 0));
      end else begin
        one1.push_back(bank_id(n + k, 0));
      end
    end
    if (PORTS == 1) begin
      // One bank takes one record per cycle, wherever the keys fall
      bank_phase("one port, keys in both sets", both0, both1, n + 6);
      both0 = {both0, both1};
      bank_phase("one port, records of two sessions", both0, both1, 2 * n + 6);
    end else begin
      // Keys in both banks: two records per cycle
      bank_phase("both ports, keys in both banks", both0, both1, n + 6);
      // Keys in one bank: one record per cycle
      bank_phase("both ports, keys in bank 0 only", one0, one1, n + 6);
      // Port 0 alternates banks while port 1 keeps bank 0 full. Bank 0 gets
      // 1.5 records per cycle of offer and must stay busy every cycle, and
      // the bank 1 records of port 0 must not wait behind it.
      for (int k = 0; k < n; k++) begin
        mixed0.push_back(bank_id(k, k % 2));
      end
      both1 = {one1, one0, one1};
      bank_phase("port 0 in both banks, port 1 in bank 0", mixed0, both1, (n / 2) + both1.size() + 6);
    end

    // Replace ACKs of both ports at full rate. Every original is in bank 0,
    // the new IDs of port 0 in bank 1 and those of port 1 in bank 0, so the
    // retire queue of bank 0 takes a push from each bank in one cycle.
    mixed0 = {};
    both1  = {};
    for (int k = 0; k < 8; k++) begin
      order(0, bank_id(100 + k, 0));
      order(1 % SESSIONS, bank_id(140 + k, 0));
    end
    tick(6);
    for (int k = 0; k < 8; k++) begin
      expect_arm(GY_OKIND_REPLACE, 0, bank_id(120 + k, 1), bank_id(100 + k, 0), 1'b1,
                 GY_REFUSE_NONE);
      tick(3);
      decide(0, 1'b1);
      expect_arm(GY_OKIND_REPLACE, 1 % SESSIONS, bank_id(160 + k, 0), bank_id(140 + k, 0), 1'b1,
                 GY_REFUSE_NONE);
      tick(3);
      decide(1 % SESSIONS, 1'b1);
      mixed0.push_back(bank_id(120 + k, 1));
      both1.push_back(bank_id(160 + k, 0));
    end
    tick(6);
    if (PORTS == 1) begin
      mixed0 = {mixed0, both1};
    end
    bank_phase("replace ACKs of both ports, originals in bank 0", mixed0, both1, 4 * 8 + 12);
  endtask

  // Lookups that are never taken, one per cycle
  task automatic arm_flood(int n, bit replace);
    for (int i = 0; i <= n; i++) begin
      arm0_valid = 1'b0;
      if (i < n) begin
        arm_port(i % SESSIONS, 64'h7700_0000 + 64'(i), 64'h9000 + 64'(i % 40));
      end
      arm_req = '0;
      if (i > 0) begin
        arm_req.valid = 1'b1;
        arm_req.kind = replace ? GY_OKIND_REPLACE
                     : (((i - 1) % 2 == 0) ? GY_OKIND_NEW : GY_OKIND_CANCEL);
        arm_req.session = gy_sess_t'((i - 1) % SESSIONS);
        arm_req.clid = 64'h7700_0000 + 64'(i - 1);
        arm_req.orig_clid = 64'h9000 + 64'((i - 1) % 40);
      end
      tick();
    end
    arm0_valid = 1'b0;
    arm_req    = '0;
  endtask

  // ---- Random test -------------------------------------------------------------
  bit       undecided      [SESSIONS];
  int       sweeps_running;
  bit       sweeping       [SESSIONS];
  gy_vrec_t rec_q          [   PORTS] [$];
  gy_clid_t next_id;
  int       arms_taken;
  int       arms_refused;
  int       records_sent;

  bit       driver_done;

  task automatic random_port(int p);
    while (!driver_done || (rec_q[p].size() != 0)) begin
      if (rec_q[p].size() != 0) begin
        rec_valid[p] = 1'b1;
        rec[p]       = rec_q[p][0];
      end else begin
        rec_valid[p] = 1'b0;
      end
      tick();
    end
    rec_valid[p] = 1'b0;
  endtask

  // Pop the presented record once it was taken
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && rec_valid[p] && rec_ready[p] && (rec_q[p].size() != 0)) begin
        void'(rec_q[p].pop_front());
      end
    end
  end

  function automatic gy_clid_t pick_entry(int s);
    gy_clid_t found[$];
    foreach (m.table_m[k]) begin
      if ((m.table_m[k].session == s) && ((cycle - m.table_m[k].since) > 4)) begin
        found.push_back(k);
      end
    end
    // Originals of a pending replace are left to the replace
    foreach (m.table_m[k]) begin
      if (m.table_m[k].has_orig) begin
        foreach (found[i]) begin
          if (found[i] == m.table_m[k].orig) begin
            found.delete(i);
            break;
          end
        end
      end
    end
    if (found.size() == 0) begin
      return '0;
    end
    return found[rnd()%found.size()];
  endfunction

  task automatic random_driver(int steps);
    for (int step = 0; step < steps; step++) begin
      int         s;
      int         what;
      bit         want;
      gy_refuse_e got;
      s    = int'(rnd() % ((SESSIONS > 16) ? 16 : SESSIONS));
      what = int'(rnd() % 16);
      if (sweeping[s]) begin
        tick();
        continue;
      end
      if (what < 5) begin
        // Arm: new, cancel or replace
        if (!undecided[s]) begin
          gy_okind_e kind;
          gy_clid_t  orig;
          kind = gy_okind_e'(rnd() % 3);
          orig = pick_entry(s);
          if (rnd() % 8 == 0) begin
            orig = 64'hDEAD_0000 + 64'(rnd() % 16);
          end
          // Many IDs share set 0 so that sets fill up
          if (rnd() % 4 == 0) begin
            next_id = same_set_id(int'(rnd() % 64) + 1);
          end else begin
            next_id = 64'h4000_0000 + 64'(rnd() % 2048);
          end
          want = (rnd() % 8) != 0;
          arm(kind, s, next_id, orig, want, got);
          if (got == GY_REFUSE_NONE && want) begin
            arms_taken++;
            undecided[s] = 1'b1;
          end else begin
            arms_refused++;
          end
        end else begin
          tick();
        end
      end else if (what < 8) begin
        if (undecided[s]) begin
          decide(s, (rnd() % 5) != 0);
          undecided[s] = 1'b0;
        end else begin
          tick();
        end
      end else if (what < 15) begin
        gy_clid_t id;
        gy_vrec_t r;
        id = pick_entry(s);
        if (rnd() % 10 == 0) begin
          id = 64'hBAD0 + 64'(rnd() % 8);
        end
        if (id != 0) begin
          r         = '0;
          r.session = gy_sess_t'(s);
          r.clid    = id;
          case (rnd() % 20)
            0, 1, 2, 3, 4, 5, 6, 7: r.kind = GY_VREC_ACK;
            8, 9, 10, 11, 12, 13:   r.kind = GY_VREC_FILL;
            14, 15, 16:             r.kind = GY_VREC_REJECT;
            default:                r.kind = GY_VREC_CANCEL_ACK;
          endcase
          r.leaves   = gy_qty_t'(rnd() % 8);
          r.fill_qty = gy_qty_t'(rnd() % 6);
          r.reason   = 8'(rnd() % 256);
          rec_q[s%PORTS].push_back(r);
          records_sent++;
        end
        tick();
      end else begin
        // Login accept: sweep once the session is quiet
        if (!undecided[s] && (rec_q[s%PORTS].size() == 0) && (sweeps_running < 2)) begin
          sweeping[s] = 1'b1;
          sweeps_running++;
          fork
            begin
              automatic int ss = s;
              tick(2);
              do_sweep(ss, vseq_m[ss] - gy_vseq_t'(rnd() % 12));
              wait_sweep_done(ss, 8 * SETS);
              sweeping[ss] = 1'b0;
              sweeps_running--;
            end
          join_none
        end
        tick();
      end
    end
  endtask

  task automatic test_random();
    m.stale_window = 8;
    arms_taken = 0;
    arms_refused = 0;
    records_sent = 0;
    sweeps_running = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      undecided[s] = 1'b0;
      sweeping[s]  = 1'b0;
    end
    driver_done = 1'b0;
    fork
      begin
        random_driver(4000);
        driver_done = 1'b1;
      end
      random_port(0);
      if (PORTS > 1) begin
        random_port(PORTS - 1);
      end
    join
    tick(8 * SETS);
    settle();
    $display("INFO %s: %0d arms (%0d taken), %0d records, %0d events, %0d table entries", test_name,
             arms_taken + arms_refused, arms_taken, records_sent, events_seen, m.table_m.num());
    $display("INFO %s: events ack %0d fill %0d reject %0d cancel_ack %0d replaced %0d lost %0d",
             test_name, kind_seen[0], kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[4],
             kind_seen[5]);
    $display("INFO %s: events overfill %0d unknown_id %0d", test_name, kind_seen[6], kind_seen[7]);
  endtask

  // ---- Main ------------------------------------------------------------------
  initial begin
    m              = new;
    errors         = 0;
    cycle          = 0;
    m.stale_window = 0;
    events_seen    = 0;
    seed           = 1;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "new";
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = {"ordtab_", case_name};
    end
    void'($value$plusargs("seed=%d", seed));
    rnd_state = seed * 32'h9E37_79B9 + 32'h1234_5677;
    reset_dut();
    case (case_name)
      "new":      test_new();
      "dup":      test_dup();
      "unknown":  test_unknown();
      "full_set": test_full_set();
      "replace":  test_replace();
      "cancel":   test_cancel();
      "cancel_dup": test_cancel_dup();
      "fill":     test_fill();
      "overfill": test_overfill();
      "sweep":    test_sweep();
      "rate":     test_rate();
      "banks":    test_banks();
      "random":   test_random();
      default:    fail("unknown test");
    endcase
    tick(5);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s", test_name);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL: %s (time-out)", test_name);
    $finish;
  end

endmodule
