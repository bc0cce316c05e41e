// =============================================================================
// gy_txspec_order.sv : Order late fields, go or abort and field bytes
// =============================================================================

module gy_txspec_order
  import gy_pkg::*;
  import gy_txspec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Strategy inputs from the scheduler ------------------------------------
    input logic     txsched_txspec_late_valid,
    input gy_late_t txsched_txspec_late,
    input logic     txsched_txspec_go_valid,
    input gy_go_t   txsched_txspec_go,

    // ---- Frame on the wire -----------------------------------------------------
    input logic         asm_order_new_frame,
    input logic         asm_order_grant,
    input logic         asm_order_busy,
    input gy_sess_t     asm_order_session,
    input logic         asm_order_tpl_written,
    input logic         asm_order_tpl_write,
    input gy_tx_step_t  asm_order_step,
    input gy_tx_step_t  asm_order_decide_step,
    input gy_tx_step_t  asm_order_check_step,
    input logic         asm_order_committed,
    input logic         asm_order_closed,
    input gy_sess_hot_t asm_order_hot,
    input gy_okind_e    asm_order_kind,
    input gy_len_t      asm_order_len,
    input gy_seq_t      asm_order_seq,
    input gy_clid_t     asm_order_clid,
    input gy_clid_t     asm_order_orig,
    input gy_tx_step_t  asm_order_word,

    // ---- Results ---------------------------------------------------------------
    output logic             order_asm_late_now,
    output gy_price_t        order_asm_price,
    output gy_qty_t          order_asm_qty,
    output logic      [ 7:0] order_asm_field_keep,
    output logic      [63:0] order_asm_field_data,
    output logic             order_asm_decide,
    output gy_ostat_e        order_asm_status,
    output logic             order_asm_kill
);

  localparam gy_tx_step_t LateStep = gy_tx_step_t'(5);

  // ---- Late fields and go ------------------------------------------------------------
  // Late fields and go for the order on the wire apply to it up to their
  // deadlines. Any other arrival belongs to the order waiting for this port
  // and is held until its grant. The order stays open through the cycle of
  // its commit, so an arrival forwarded in that cycle is dropped.

  logic      order_open_q;
  gy_sess_t  order_session_q;
  logic      cur_late_q;
  gy_price_t cur_price_q;
  gy_qty_t   cur_qty_q;
  logic      cur_go_q;
  logic      cur_abort_q;
  logic      next_late_q;
  gy_price_t next_price_q;
  gy_qty_t   next_qty_q;
  logic      next_go_q;
  logic      next_abort_q;

  logic      late_cur;
  logic      go_cur;
  logic      late_other;
  logic      go_other;
  logic      late_in_time;
  logic      go_in_time;

  assign late_cur     = txsched_txspec_late_valid && order_open_q
                     && (txsched_txspec_late.session == order_session_q);
  assign go_cur       = txsched_txspec_go_valid && order_open_q
                     && (txsched_txspec_go.session == order_session_q);
  assign late_other = txsched_txspec_late_valid && !late_cur;
  assign go_other = txsched_txspec_go_valid && !go_cur;
  assign late_in_time = late_cur && (asm_order_step <= LateStep);
  assign go_in_time = go_cur && !asm_order_committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_open_q <= 1'b0;
      cur_late_q   <= 1'b0;
      cur_go_q     <= 1'b0;
      cur_abort_q  <= 1'b0;
      next_late_q  <= 1'b0;
      next_go_q    <= 1'b0;
      next_abort_q <= 1'b0;
    end else if (asm_order_grant) begin
      order_open_q <= 1'b1;
      cur_late_q   <= next_late_q || late_other;
      cur_go_q     <= next_go_q || (go_other && !txsched_txspec_go.abort);
      cur_abort_q  <= next_abort_q || (go_other && txsched_txspec_go.abort);
      next_late_q  <= 1'b0;
      next_go_q    <= 1'b0;
      next_abort_q <= 1'b0;
    end else begin
      if (asm_order_closed) begin
        order_open_q <= 1'b0;
      end
      if (late_in_time) begin
        cur_late_q <= 1'b1;
      end
      if (go_in_time) begin
        cur_go_q    <= cur_go_q || !txsched_txspec_go.abort;
        cur_abort_q <= cur_abort_q || txsched_txspec_go.abort;
      end
      if (late_other) begin
        next_late_q <= 1'b1;
      end
      if (go_other) begin
        next_go_q    <= next_go_q || !txsched_txspec_go.abort;
        next_abort_q <= next_abort_q || txsched_txspec_go.abort;
      end
    end
  end

  // A copy of the session of the granted order keeps the late-field match
  // off the assembler's widely loaded session register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_session_q <= '0;
    end else if (asm_order_grant) begin
      order_session_q <= asm_order_session;
    end
  end

  always_ff @(posedge clk) begin
    if (asm_order_grant) begin
      cur_price_q <= late_other ? txsched_txspec_late.price : next_price_q;
      cur_qty_q   <= late_other ? txsched_txspec_late.qty : next_qty_q;
    end else if (late_in_time) begin
      cur_price_q <= txsched_txspec_late.price;
      cur_qty_q   <= txsched_txspec_late.qty;
    end
    if (late_other && !asm_order_grant) begin
      next_price_q <= txsched_txspec_late.price;
      next_qty_q   <= txsched_txspec_late.qty;
    end
  end

  // Held values, and whether the late fields of this cycle replace them
  assign order_asm_late_now = late_in_time;
  assign order_asm_price    = cur_price_q;
  assign order_asm_qty      = cur_qty_q;

  // ---- Field bytes ----------------------------------------------------------------------
  // Bytes of message word m (offsets 8m to 8m+7) that carry the client order
  // IDs and the late fields, in lane order. Words are used from step 6, after
  // the late fields are final.

  int unsigned price_at;
  int unsigned qty_at;

  assign price_at = (asm_order_kind == GY_OKIND_REPLACE) ? GY_MOFF_REPLACE_PRICE : GY_MOFF_NEW_PRICE;
  assign qty_at = (asm_order_kind == GY_OKIND_REPLACE) ? GY_MOFF_REPLACE_QTY : GY_MOFF_NEW_QTY;

  always_comb begin
    order_asm_field_keep = '0;
    order_asm_field_data = '0;
    for (int i = 0; i < 8; i++) begin
      int unsigned offset;
      offset = 8 * int'(asm_order_word) + i;
      if ((offset >= GY_MOFF_CLID) && (offset < GY_MOFF_CLID + 8)) begin
        order_asm_field_keep[i]      = 1'b1;
        order_asm_field_data[8*i+:8] = asm_order_clid[8*(GY_MOFF_CLID+7-offset)+:8];
      end else if ((asm_order_kind != GY_OKIND_NEW) && (offset >= GY_MOFF_ORIG)
                   && (offset < GY_MOFF_ORIG + 8)) begin
        order_asm_field_keep[i]      = 1'b1;
        order_asm_field_data[8*i+:8] = asm_order_orig[8*(GY_MOFF_ORIG+7-offset)+:8];
      end else if ((asm_order_kind != GY_OKIND_CANCEL) && (offset >= price_at)
                   && (offset < price_at + 8)) begin
        order_asm_field_keep[i]      = 1'b1;
        order_asm_field_data[8*i+:8] = cur_price_q[8*(price_at+7-offset)+:8];
      end else if ((asm_order_kind != GY_OKIND_CANCEL) && (offset >= qty_at)
                   && (offset < qty_at + 4)) begin
        order_asm_field_keep[i]      = 1'b1;
        order_asm_field_data[8*i+:8] = cur_qty_q[8*(qty_at+3-offset)+:8];
      end
    end
  end

  // ---- Go or abort ------------------------------------------------------------------------
  // The decision falls in the last cycle in which gy_mac samples kill, F-1,
  // which is step 1 + (N + 4*lane4)/8. On a lane-4 start with N mod 8 of 4 or
  // more this is the cycle after the FCS is formed, while the upper FCS lanes
  // wait in the lane shifter. The session and send-limit checks read the
  // state of the cycle before the decision.

  logic session_ok_q;
  logic fit_q;
  logic tpl_written_q;
  logic tpl_ok_q;
  logic kill_q;
  logic kill_now;
  logic abort_seen;
  logic go_seen;

  always_ff @(posedge clk) begin
    if (asm_order_busy && (asm_order_step == asm_order_check_step)) begin
      session_ok_q <= (asm_order_hot.tcp_state == GY_TCP_ESTABLISHED)
                    && (asm_order_hot.ven_state == GY_VEN_LIVE);
      fit_q <= gy_fits_limit(asm_order_hot.send_limit, asm_order_seq, asm_order_len);
      tpl_ok_q <= !tpl_written_q && !asm_order_tpl_write;
    end
  end

  // Template writes from the grant to the go deadline, added to those the
  // scheduler saw from the arm to the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_written_q <= 1'b0;
    end else if (asm_order_grant) begin
      tpl_written_q <= asm_order_tpl_written;
    end else if (asm_order_busy && asm_order_tpl_write) begin
      tpl_written_q <= 1'b1;
    end
  end

  assign order_asm_decide = asm_order_busy && (asm_order_step == asm_order_decide_step)
                          && !asm_order_committed;
  assign abort_seen = cur_abort_q || (go_in_time && txsched_txspec_go.abort);
  assign go_seen = cur_go_q || (go_in_time && !txsched_txspec_go.abort);

  always_comb begin
    if (abort_seen) begin
      order_asm_status = GY_OSTAT_ABORT_STRATEGY;
    end else if (!cur_late_q && (asm_order_kind != GY_OKIND_CANCEL)) begin
      order_asm_status = GY_OSTAT_ABORT_LATE;
    end else if (!go_seen) begin
      order_asm_status = GY_OSTAT_ABORT_GO;
    end else if (!session_ok_q) begin
      order_asm_status = GY_OSTAT_ABORT_SESSION;
    end else if (!fit_q) begin
      order_asm_status = GY_OSTAT_ABORT_SEND_LIMIT;
    end else if (!tpl_ok_q) begin
      order_asm_status = GY_OSTAT_ABORT_TEMPLATE;
    end else begin
      order_asm_status = GY_OSTAT_SENT;
    end
  end

  // The kill of the decision cycle is combinational because gy_mac samples
  // it in that same cycle; it is held until the next frame is granted.
  assign kill_now = order_asm_decide && (order_asm_status != GY_OSTAT_SENT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
    end else if (asm_order_new_frame) begin
      kill_q <= 1'b0;
    end else if (kill_now) begin
      kill_q <= 1'b1;
    end
  end

  assign order_asm_kill = kill_q || kill_now;

  logic unused_order;
  assign unused_order = ^{asm_order_hot.port, asm_order_hot.arm_ok, asm_order_hot.snd_una,
                          asm_order_hot.snd_nxt,
                          asm_order_hot.out_vseq, asm_order_hot.in_vseq};

endmodule
