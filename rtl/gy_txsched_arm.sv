// =============================================================================
// gy_txsched_arm.sv : Order-request front end and arm checks
// =============================================================================

module gy_txsched_arm
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Order-request port -----------------------------------------------------
    input  logic           ord_arm_valid,
    output logic           ord_arm_ready,
    input  gy_arm_t        ord_arm,
    input  logic           ord_late_valid,
    input  gy_late_t       ord_late,
    input  logic           ord_go_valid,
    input  gy_go_t         ord_go,
    output logic           ord_refuse_valid,
    output gy_refuse_t     ord_refuse,

    // ---- Session, templates and order table ------------------------------------
    input  gy_sess_hot_t   [SESSIONS-1:0] session_hot,
    input  gy_tpl_wr_t                    csr_tpl_wr,
    input  gy_mtpl_wr_t                   csr_mtpl_wr,
    output gy_ot_arm_req_t                txsched_ordtab_arm_req,
    input  gy_ot_arm_rsp_t                ordtab_txsched_arm_rsp,
    output logic                          txsched_ordtab_arm_take,

    // ---- Own commits and frames in flight, per port ----------------------------
    output gy_sess_t             arm_fwd_session,
    input  logic     [PORTS-1:0] fwd_arm_hit,
    input  gy_seq_t  [PORTS-1:0] fwd_arm_snd_nxt,
    input  gy_len_t  [PORTS-1:0] fwd_arm_flight_len,

    // ---- Transmit path ---------------------------------------------------------
    input  gy_tx_commit_t [PORTS-1:0] txspec_commit,
    input  logic          [PORTS-1:0] mac_time_tx_start,
    output logic          [PORTS-1:0] txsched_txspec_late_valid,
    output gy_late_t      [PORTS-1:0] txsched_txspec_late,
    output logic          [PORTS-1:0] txsched_txspec_go_valid,
    output gy_go_t        [PORTS-1:0] txsched_txspec_go,

    // ---- Throttle --------------------------------------------------------------
    output logic                 arm_throttle_check_valid,
    output gy_sess_t             arm_throttle_check_session,
    input  logic                 throttle_arm_fail,
    output logic                 arm_throttle_admit,
    output gy_sess_t             arm_throttle_admit_session,
    input  logic                 throttle_arm_admitted,
    input  logic                 throttle_arm_was_full,
    input  gy_cyc_t              throttle_arm_oldest,
    output logic     [PORTS-1:0] arm_throttle_restore,
    output gy_sess_t [PORTS-1:0] arm_throttle_restore_session,
    output logic     [PORTS-1:0] arm_throttle_restore_was_full,
    output gy_cyc_t  [PORTS-1:0] arm_throttle_restore_oldest,
    input  logic                 throttle_arm_cleared,
    input  gy_sess_t             throttle_arm_cleared_session,

    // ---- Port arbiters ---------------------------------------------------------
    output logic         [   PORTS-1:0] arm_port_reserve,
    output gy_tx_grant_t [   PORTS-1:0] arm_port_order,
    output logic         [SESSIONS-1:0] arm_port_vlan,
    input  logic         [   PORTS-1:0] port_arm_order_grant,

    // ---- Order start reports ---------------------------------------------------
    output logic     [PORTS-1:0] arm_report_start,
    output gy_sess_t [PORTS-1:0] arm_report_session,
    output logic     [PORTS-1:0] arm_report_vlan
);

  localparam int unsigned Templates = GY_MSG_TEMPLATES;

  typedef struct packed {
    gy_sess_t            session;
    logic [GY_TPL_W-1:0] tpl;
    gy_clid_t            clid;
    gy_clid_t            orig_clid;
    gy_len_t             len;
    logic                admitted;
    logic                was_full;
    gy_cyc_t             oldest;
    logic                tpl_written;
  } order_slot_t;

  function automatic logic session_in_range(input gy_sess_t session);
    return 32'(session) < SESSIONS;
  endfunction

  function automatic logic port_in_range(input gy_port_t port);
    return 32'(port) < PORTS;
  endfunction

  // ---- Template snoop ------------------------------------------------------------
  // Word 0 carries the length prefix and the type. The other words of a
  // template must follow in ascending order, and a template is usable once
  // every word up to its length has been written.

  logic [Templates-1:0][         7:0] tpl_type_q;
  logic [Templates-1:0][GY_LEN_W-1:0] tpl_len_q;
  logic [Templates-1:0][         6:0] tpl_next_q;
  logic [Templates-1:0]               tpl_bad_q;
  logic [Templates-1:0]               tpl_usable;

  logic [         16:0]               mtpl_prefix_len;
  logic [ GY_LEN_W-1:0]               mtpl_len;

  assign mtpl_prefix_len = {1'b0, csr_mtpl_wr.data[31:16]} + 17'd2;
  assign mtpl_len        = (mtpl_prefix_len > 17'((1 << GY_LEN_W) - 1))
                         ? '1 : mtpl_prefix_len[GY_LEN_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_type_q <= '0;
      tpl_len_q  <= '0;
      tpl_next_q <= '0;
      tpl_bad_q  <= '0;
    end else if (csr_mtpl_wr.valid) begin
      if (csr_mtpl_wr.word == '0) begin
        tpl_type_q[csr_mtpl_wr.tpl] <= csr_mtpl_wr.data[15:8];
        tpl_len_q[csr_mtpl_wr.tpl]  <= mtpl_len;
        tpl_next_q[csr_mtpl_wr.tpl] <= 7'd1;
        tpl_bad_q[csr_mtpl_wr.tpl]  <= 1'b0;
      end else if (7'(csr_mtpl_wr.word) == tpl_next_q[csr_mtpl_wr.tpl]) begin
        tpl_next_q[csr_mtpl_wr.tpl] <= tpl_next_q[csr_mtpl_wr.tpl] + 7'd1;
      end else begin
        tpl_bad_q[csr_mtpl_wr.tpl] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Templates; t++) begin
      gy_len_t min_len;
      case (tpl_type_q[t])
        GY_VMSG_NEW_ORDER: min_len = gy_len_t'(GY_VLEN_NEW_ORDER);
        GY_VMSG_CANCEL:    min_len = gy_len_t'(GY_VLEN_CANCEL);
        default:           min_len = gy_len_t'(GY_VLEN_REPLACE);
      endcase
      tpl_usable[t] = !tpl_bad_q[t] && gy_tpl_type_ok(tpl_type_q[t]) && (tpl_len_q[t] >= min_len) &&
          (tpl_len_q[t] <= gy_len_t'(GY_ORDER_MSG_MAX)) &&
          ({tpl_next_q[t], 2'b00} >= 9'(tpl_len_q[t]));
    end
  end

  // ---- Message template writes during an order -------------------------------------
  // A write to the template of an order from its cycle 0 until its grant is
  // carried with the order, and the assembler aborts it at the go deadline.

  function automatic logic tpl_write_hits(input logic [GY_TPL_W-1:0] tpl);
    return csr_mtpl_wr.valid && (csr_mtpl_wr.tpl == tpl);
  endfunction

  // ---- Cycle 0: handshake ----------------------------------------------------------

  logic     arm_fire;
  gy_port_t s0_port;

  assign ord_arm_ready = top_ready;
  assign arm_fire      = ord_arm_valid && ord_arm_ready;
  assign s0_port       = session_hot[ord_arm.session[SESS_IDX_W-1:0]].port;

  // ---- Cycle 1: registered arm and order-table request ----------------------------

  logic      s1_valid_q;
  gy_arm_t   s1_arm_q;
  logic      s1_tpl_ok_q;
  logic      s1_tpl_written_q;
  gy_okind_e s1_okind_q;
  gy_len_t   s1_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= arm_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_fire) begin
      s1_arm_q         <= ord_arm;
      s1_tpl_ok_q      <= tpl_usable[ord_arm.tpl];
      s1_tpl_written_q <= tpl_write_hits(ord_arm.tpl);
      s1_okind_q  <= gy_tpl_okind(tpl_type_q[ord_arm.tpl]);
      s1_len_q    <= tpl_len_q[ord_arm.tpl];
    end
  end

  assign txsched_ordtab_arm_req.valid     = s1_valid_q && s1_tpl_ok_q;
  assign txsched_ordtab_arm_req.kind      = s1_okind_q;
  assign txsched_ordtab_arm_req.session   = s1_arm_q.session;
  assign txsched_ordtab_arm_req.clid      = s1_arm_q.clid;
  assign txsched_ordtab_arm_req.orig_clid = s1_arm_q.orig_clid;

  assign arm_throttle_check_valid         = s1_valid_q;
  assign arm_throttle_check_session       = s1_arm_q.session;

  // Session state and send limit, read in cycle 1
  gy_sess_hot_t s1_hot;

  assign s1_hot = session_hot[s1_arm_q.session[SESS_IDX_W-1:0]];

  // ---- Cycle 1: SND.NXT with the session's own frames ------------------------------
  // session_hot lags the commit broadcast by several cycles. SND.NXT is taken
  // from the port's recent commits where session_hot does not show them yet,
  // and a frame of the session already granted adds its length. A session
  // message in flight always commits. An order in flight may still abort,
  // so both fits are formed and cycle 2 picks one from its decision.

  gy_port_t                s1_port;
  logic                    s1_port_ok;
  gy_seq_t                 s1_snd_nxt;
  gy_len_t                 s1_msg_extra;
  logic                    s1_order_flight;
  gy_len_t                 s1_extra;
  logic                    s1_order_commit;

  order_slot_t [PORTS-1:0] flight_q;
  logic        [PORTS-1:0] flight_valid_q;
  logic        [PORTS-1:0] order_decided;

  assign arm_fwd_session = s1_arm_q.session;
  assign s1_port         = s1_hot.port;
  assign s1_port_ok      = port_in_range(s1_port);

  always_comb begin
    s1_snd_nxt      = s1_hot.snd_nxt;
    s1_msg_extra    = '0;
    s1_order_flight = 1'b0;
    s1_extra        = '0;
    s1_order_commit = 1'b0;
    if (s1_port_ok) begin
      if (fwd_arm_hit[s1_port]) begin
        s1_snd_nxt = fwd_arm_snd_nxt[s1_port];
      end
      s1_msg_extra    = fwd_arm_flight_len[s1_port];
      s1_order_flight = flight_valid_q[s1_port] && (flight_q[s1_port].session == s1_arm_q.session);
      s1_extra        = s1_order_flight ? flight_q[s1_port].len : s1_msg_extra;
      s1_order_commit = order_decided[s1_port] && txspec_commit[s1_port].commit;
    end
  end

  // ---- Cycle 2: checks, order-table response and decision --------------------------

  logic     s2_valid_q;
  gy_arm_t  s2_arm_q;
  gy_port_t s2_port_q;
  logic     s2_session_ok_q;
  logic     s2_tpl_ok_q;
  logic     s2_tpl_written_q;
  gy_len_t  s2_len_q;
  logic     s2_fit_plain_q;
  logic     s2_fit_more_q;
  logic     s2_more_sure_q;
  logic     s2_order_flight_q;
  logic     s2_order_commit_q;
  logic     s2_fit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_arm_q <= s1_arm_q;
      s2_port_q <= s1_hot.port;
      s2_session_ok_q <= session_in_range(
          s1_arm_q.session
      ) && port_in_range(
          s1_hot.port
      ) && s1_hot.arm_ok;
      s2_tpl_ok_q <= s1_tpl_ok_q;
      s2_tpl_written_q <= s1_tpl_written_q || tpl_write_hits(s1_arm_q.tpl);
      s2_len_q <= s1_len_q;
      s2_fit_plain_q <= gy_fits_limit(s1_hot.send_limit, s1_snd_nxt, s1_len_q);
      s2_fit_more_q <= gy_fits_limit(s1_hot.send_limit, s1_snd_nxt, s1_len_q + s1_extra);
      s2_more_sure_q <= !s1_order_flight && (s1_msg_extra != '0);
      s2_order_flight_q <= s1_order_flight;
      s2_order_commit_q <= s1_order_flight && s1_order_commit;
    end
  end

  // An order in flight at cycle 1 counts once its commit is broadcast in
  // cycle 1 or 2. Still undecided in cycle 2, it refuses the arm UNDECIDED.
  logic s2_order_commit_now;

  assign s2_order_commit_now = port_in_range(
      s2_port_q
  ) && order_decided[s2_port_q] && txspec_commit[s2_port_q].commit &&
      (txspec_commit[s2_port_q].session == s2_arm_q.session);
  assign s2_fit = (s2_more_sure_q
                   || (s2_order_flight_q && (s2_order_commit_q || s2_order_commit_now)))
                ? s2_fit_more_q : s2_fit_plain_q;

  // Orders decided in this cycle no longer count as undecided

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      order_decided[p] = txspec_commit[p].valid && (txspec_commit[p].kind == GY_TXK_ORDER);
    end
  end

  logic [SESSIONS-1:0] undecided_q;

  function automatic logic still_undecided(input gy_sess_t session);
    logic result;
    result = session_in_range(session) && undecided_q[session[SESS_IDX_W-1:0]];
    for (int p = 0; p < PORTS; p++) begin
      if (order_decided[p] && (txspec_commit[p].session == session)) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  logic       [PORTS-1:0] wait_valid_q;
  logic       [PORTS-1:0] grant_prev_q;
  logic                   s2_port_busy;
  logic                   s2_undecided;
  gy_refuse_e             s2_cause;
  logic                   s2_accept;

  // A port stays busy for a new arm until the order ahead of it is on the
  // wire by cycle 1 of the arm, which keeps every accepted order within 40
  // cycles of its arm.
  assign s2_port_busy = port_in_range(
      s2_port_q
  ) && (wait_valid_q[s2_port_q] || grant_prev_q[s2_port_q]);
  assign s2_undecided = still_undecided(s2_arm_q.session);

  always_comb begin
    if (!s2_session_ok_q) begin
      s2_cause = GY_REFUSE_SESSION;
    end else if (!s2_tpl_ok_q) begin
      s2_cause = GY_REFUSE_TEMPLATE;
    end else if (s2_port_busy) begin
      s2_cause = GY_REFUSE_PORT_BUSY;
    end else if (s2_undecided) begin
      s2_cause = GY_REFUSE_UNDECIDED;
    end else if (!s2_fit) begin
      s2_cause = GY_REFUSE_SEND_LIMIT;
    end else if (throttle_arm_fail) begin
      s2_cause = GY_REFUSE_THROTTLE;
    end else if (ordtab_txsched_arm_rsp.valid) begin
      s2_cause = ordtab_txsched_arm_rsp.cause;
    end else begin
      s2_cause = GY_REFUSE_NONE;
    end
  end

  assign s2_accept                  = s2_valid_q && (s2_cause == GY_REFUSE_NONE);
  assign txsched_ordtab_arm_take    = s2_accept;

  assign arm_throttle_admit         = s2_accept;
  assign arm_throttle_admit_session = s2_arm_q.session;

  // ---- Cycle 3: refusal -------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_refuse_valid <= 1'b0;
      ord_refuse       <= '0;
    end else begin
      ord_refuse_valid <= s2_valid_q && !s2_accept;
      if (s2_valid_q && !s2_accept) begin
        ord_refuse.session <= s2_arm_q.session;
        ord_refuse.cause   <= s2_cause;
      end
    end
  end

  // ---- Undecided orders --------------------------------------------------------------
  // Set at acceptance, cleared by the commit broadcast of the order.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undecided_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (order_decided[p] && session_in_range(txspec_commit[p].session)) begin
          undecided_q[txspec_commit[p].session[SESS_IDX_W-1:0]] <= 1'b0;
        end
      end
      if (s2_accept) begin
        undecided_q[s2_arm_q.session[SESS_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // ---- Waiting and flying orders per port ------------------------------------------------

  order_slot_t [PORTS-1:0] wait_q;
  logic        [PORTS-1:0] flight_start_q;

  order_slot_t             accept_slot;

  always_comb begin
    accept_slot.session   = s2_arm_q.session;
    accept_slot.tpl       = s2_arm_q.tpl;
    accept_slot.clid      = s2_arm_q.clid;
    accept_slot.orig_clid = s2_arm_q.orig_clid;
    accept_slot.len       = s2_len_q;
    accept_slot.admitted  = throttle_arm_admitted;
    accept_slot.was_full  = throttle_arm_was_full;
    accept_slot.oldest    = throttle_arm_oldest;
    accept_slot.tpl_written = s2_tpl_written_q || tpl_write_hits(s2_arm_q.tpl);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_slot
    logic accept_here;
    logic wait_cleared;
    logic flight_cleared;

    assign accept_here = s2_accept && (32'(s2_port_q) == p);
    assign wait_cleared   = throttle_arm_cleared
                          && (wait_q[p].session == throttle_arm_cleared_session);
    assign flight_cleared = throttle_arm_cleared
                          && (flight_q[p].session == throttle_arm_cleared_session);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_valid_q[p]   <= 1'b0;
        flight_valid_q[p] <= 1'b0;
        flight_start_q[p] <= 1'b0;
        grant_prev_q[p]   <= 1'b0;
      end else begin
        grant_prev_q[p] <= port_arm_order_grant[p];
        if (accept_here) begin
          wait_valid_q[p] <= 1'b1;
        end else if (port_arm_order_grant[p]) begin
          wait_valid_q[p] <= 1'b0;
        end
        if (port_arm_order_grant[p]) begin
          flight_valid_q[p] <= 1'b1;
          flight_start_q[p] <= 1'b1;
        end else begin
          if (order_decided[p]) begin
            flight_valid_q[p] <= 1'b0;
          end
          if (mac_time_tx_start[p]) begin
            flight_start_q[p] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p]   <= '0;
        flight_q[p] <= '0;
      end else begin
        if (accept_here) begin
          wait_q[p] <= accept_slot;
        end else begin
          if (wait_cleared) begin
            wait_q[p].admitted <= 1'b0;
          end
          if (tpl_write_hits(wait_q[p].tpl)) begin
            wait_q[p].tpl_written <= 1'b1;
          end
        end
        if (port_arm_order_grant[p]) begin
          flight_q[p] <= wait_q[p];
          if (wait_cleared) begin
            flight_q[p].admitted <= 1'b0;
          end
        end else if (flight_cleared) begin
          flight_q[p].admitted <= 1'b0;
        end
      end
    end

    assign arm_port_order[p].valid = wait_valid_q[p];
    assign arm_port_order[p].kind = GY_TXK_ORDER;
    assign arm_port_order[p].session = wait_q[p].session;
    assign arm_port_order[p].tpl = wait_q[p].tpl;
    assign arm_port_order[p].clid = wait_q[p].clid;
    assign arm_port_order[p].orig_clid = wait_q[p].orig_clid;
    assign arm_port_order[p].tpl_written = wait_q[p].tpl_written || tpl_write_hits(wait_q[p].tpl);

    // An abort gives the throttle slot back
    assign arm_throttle_restore[p]          = order_decided[p] && !txspec_commit[p].commit
                                            && flight_valid_q[p] && flight_q[p].admitted
                                            && !flight_cleared;
    assign arm_throttle_restore_session[p] = flight_q[p].session;
    assign arm_throttle_restore_was_full[p] = flight_q[p].was_full;
    assign arm_throttle_restore_oldest[p] = flight_q[p].oldest;

    // The port is reserved from the arm handshake until the order is granted
    assign arm_port_reserve[p] = wait_valid_q[p]
                               || (arm_fire && (32'(s0_port) == p))
                               || (s1_valid_q && (32'(s1_hot.port) == p))
                               || (s2_valid_q && (32'(s2_port_q) == p));
  end : g_slot

  // ---- Late fields and go ----------------------------------------------------------------
  // Forwarded one cycle after the top input to the port of the session's
  // undecided order. Cycle 1 of an arm reaches this point in cycle 2, where
  // the acceptance itself is still being decided.

  logic     late_valid_q;
  gy_late_t late_q;
  logic     go_valid_q;
  gy_go_t   go_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      go_valid_q   <= 1'b0;
    end else begin
      late_valid_q <= ord_late_valid;
      go_valid_q   <= ord_go_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ord_late_valid) begin
      late_q <= ord_late;
    end
    if (ord_go_valid) begin
      go_q <= ord_go;
    end
  end

  logic     late_target;
  logic     go_target;
  gy_port_t late_port;
  gy_port_t go_port;

  assign late_target = still_undecided(
      late_q.session
  ) || (s2_accept && (s2_arm_q.session == late_q.session));
  assign go_target = still_undecided(
      go_q.session
  ) || (s2_accept && (s2_arm_q.session == go_q.session));
  assign late_port = session_hot[late_q.session[SESS_IDX_W-1:0]].port;
  assign go_port = session_hot[go_q.session[SESS_IDX_W-1:0]].port;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      txsched_txspec_late_valid[p] = late_valid_q && late_target && (32'(late_port) == p);
      txsched_txspec_late[p]       = late_q;
      txsched_txspec_go_valid[p]   = go_valid_q && go_target && (32'(go_port) == p);
      txsched_txspec_go[p]         = go_q;
    end
  end

  // ---- VLAN enable per session ---------------------------------------------------------
  // Snooped from header template word 3, the same write the assemblers take

  localparam int unsigned TplVlanWord = 3;
  localparam int unsigned TplVlanBit = 31;

  logic [SESSIONS-1:0] vlan_q;
  logic                vlan_write;

  assign vlan_write = csr_tpl_wr.valid && (32'(csr_tpl_wr.word) == TplVlanWord)
                   && (32'(csr_tpl_wr.session) < SESSIONS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q <= '0;
    end else if (vlan_write) begin
      vlan_q[csr_tpl_wr.session[SESS_IDX_W-1:0]] <= csr_tpl_wr.data[TplVlanBit];
    end
  end

  // The assembler takes the tag from flops loaded by the same write, so a
  // frame granted in the cycle of a write already carries the new tag.
  always_comb begin
    arm_port_vlan = vlan_q;
    if (vlan_write) begin
      arm_port_vlan[csr_tpl_wr.session[SESS_IDX_W-1:0]] = csr_tpl_wr.data[TplVlanBit];
    end
  end

  // ---- Start of a granted order ------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_report
    assign arm_report_start[p]   = mac_time_tx_start[p] && flight_start_q[p];
    assign arm_report_session[p] = flight_q[p].session;
    assign arm_report_vlan[p]    = vlan_q[flight_q[p].session[SESS_IDX_W-1:0]];
  end : g_report

  logic unused_arm;
  assign unused_arm = ^{s1_hot.tcp_state, s1_hot.ven_state, s1_hot.snd_una,
                        s1_hot.out_vseq, s1_hot.in_vseq, csr_mtpl_wr.data[7:0],
                        csr_tpl_wr.data[TplVlanBit-1:0]};

endmodule
