// =============================================================================
// gy_frame_rec.sv : Field capture, venue records and commit FIFOs
// =============================================================================

module gy_frame_rec
  import gy_pkg::*;
  import gy_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // deframe stage
    input  gy_fr_rec_in_t       rec_d,
    input  logic                app_push_d,
    input  logic                ses_push_d,
    output logic                app_room,
    output logic          [3:0] ses_free,

    // field buffer state
    input  gy_fr_field_t field_rdata,
    output gy_fr_field_t field_q,

    // segment outcome
    input logic fifo_commit,
    input logic fifo_rollback,

    // FIFO room and session FIFO pointers for the checker
    output gy_room_t                             frame_tcprx_room,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_count,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_committed,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_wr_ptr_q,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_commit_ptr_q,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_mark_ptr_q,
    output logic     [$clog2(GY_FR_SES_DEPTH):0] ses_pop_ptr_q,
    output logic     [                      1:0] ses_push_count,

    // records
    output logic     frame_session_rec_valid,
    output gy_vrec_t frame_session_rec,
    input  logic     session_frame_rec_ready,
    output logic     frame_ordtab_rec_valid,
    output gy_vrec_t frame_ordtab_rec,
    input  logic     ordtab_frame_rec_ready
);

  localparam int unsigned Lanes = GY_FR_LANES;
  localparam int unsigned AppPtrW = $clog2(GY_FR_APP_DEPTH) + 1;
  localparam int unsigned SesPtrW = $clog2(GY_FR_SES_DEPTH) + 1;
  localparam int unsigned SesIdxW = SesPtrW - 1;
  localparam int unsigned FieldFirst = GY_FR_FIELD_FIRST;

  // ---- Stage register --------------------------------------------------------

  gy_fr_rec_in_t rec_q;
  logic          rec_valid_q;
  logic          app_push_q;
  logic          ses_push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      app_push_q  <= 1'b0;
      ses_push_q  <= 1'b0;
    end else begin
      rec_valid_q <= rec_d.valid;
      app_push_q  <= rec_d.valid && app_push_d;
      ses_push_q  <= rec_d.valid && ses_push_d;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_d.valid) begin
      rec_q <= rec_d;
    end
  end

  logic [Lanes-1:0][7:0] lane_byte;
  assign lane_byte = rec_q.data;

  logic unused_rec;
  assign unused_rec = ^{rec_q.valid, rec_q.carry_app};

  // ---- Message bytes at offsets 3 to 26 --------------------------------------
  // Bytes of the message that ends here come from earlier beats through the
  // buffer, or from this beat. The buffer then takes the bytes of the message
  // that continues into the next beat.

  gy_fr_field_t field_cur;
  gy_fr_field_t field_msg;
  gy_fr_field_t field_next;

  assign field_cur = rec_q.first ? field_rdata : field_q;

  always_comb begin
    for (int k = 0; k < GY_FR_FIELD_BYTES; k++) begin
      logic [GY_FR_OFF_W:0] rel;
      logic [GY_FR_OFF_W:0] lane;

      rel  = (GY_FR_OFF_W + 1)'(k + FieldFirst) - {1'b0, rec_q.carry_off};
      lane = rel + (GY_FR_OFF_W + 1)'(rec_q.lo);
      if (gy_fr_off_t'(k + FieldFirst) < rec_q.carry_off) begin
        field_msg[k] = field_cur[k];
      end else begin
        field_msg[k] = lane_byte[lane[2:0]];
      end

      rel  = (GY_FR_OFF_W + 1)'(k + FieldFirst) - {1'b0, rec_q.cont_off};
      lane = rel + (GY_FR_OFF_W + 1)'(rec_q.cont_lane);
      if (rec_q.cont
          && (gy_fr_off_t'(k + FieldFirst) >= rec_q.cont_off)
          && (lane <= (GY_FR_OFF_W + 1)'(rec_q.hi))) begin
        field_next[k] = lane_byte[lane[2:0]];
      end else begin
        field_next[k] = field_cur[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid_q) begin
      field_q <= field_next;
    end
  end

  // ---- Application record ----------------------------------------------------

  function automatic logic [63:0] field_be(input gy_fr_field_t field, input int unsigned offset,
                                           input int unsigned bytes);
    logic [63:0] value;
    value = '0;
    for (int unsigned n = 0; n < bytes; n++) begin
      value = {value[55:0], field[offset-FieldFirst+n]};
    end
    return value;
  endfunction

  // gy_ordtab relies on two fields that differ from their names: a CANCEL_ACK
  // carries its cancelled quantity in fill_qty, and an ACK its flags byte in
  // reason.
  gy_vrec_t app_rec;

  always_comb begin
    app_rec         = '0;
    app_rec.session = rec_q.session;
    app_rec.kind    = rec_q.carry_kind;
    app_rec.clid    = field_be(field_msg, 3, 8);
    app_rec.vseq    = rec_q.carry_vseq;
    unique case (rec_q.carry_kind)
      GY_VREC_ACK: begin
        app_rec.leaves = GY_QTY_W'(field_be(field_msg, 11, 4));
        app_rec.reason = 8'(field_be(field_msg, 15, 1));
      end
      GY_VREC_FILL: begin
        app_rec.fill_qty   = GY_QTY_W'(field_be(field_msg, 11, 4));
        app_rec.fill_price = field_be(field_msg, 15, 8);
        app_rec.leaves     = GY_QTY_W'(field_be(field_msg, 23, 4));
      end
      GY_VREC_REJECT: begin
        app_rec.reason = 8'(field_be(field_msg, 11, 1));
      end
      GY_VREC_CANCEL_ACK: begin
        app_rec.leaves   = GY_QTY_W'(field_be(field_msg, 11, 4));
        app_rec.fill_qty = GY_QTY_W'(field_be(field_msg, 15, 4));
      end
      default: begin
        app_rec.leaves = '0;
      end
    endcase
  end

  // ---- Session records -------------------------------------------------------

  function automatic gy_fr_ses_rec_t inner_rec(input logic [Lanes-1:0][7:0] bytes,
                                               input logic [2:0] start, input gy_vrec_e kind);
    gy_fr_ses_rec_t       r;
    logic           [3:0] lane;
    r      = '0;
    r.kind = kind;
    for (int n = 0; n < 4; n++) begin
      lane   = {1'b0, start} + 4'(3 + n);
      r.vseq = {r.vseq[23:0], lane[3] ? 8'h00 : bytes[lane[2:0]]};
    end
    lane     = {1'b0, start} + 4'd3;
    r.reason = lane[3] ? 8'h00 : bytes[lane[2:0]];
    if (kind != GY_VREC_LOGIN_ACCEPT) begin
      r.vseq = '0;
    end
    if (kind != GY_VREC_LOGIN_REJECT) begin
      r.reason = '0;
    end
    return r;
  endfunction

  gy_fr_ses_rec_t carried_ses;
  gy_fr_ses_rec_t inner0_ses;
  gy_fr_ses_rec_t inner1_ses;

  always_comb begin
    carried_ses      = '0;
    carried_ses.kind = rec_q.carry_kind;
    if (rec_q.carry_kind == GY_VREC_LOGIN_ACCEPT) begin
      carried_ses.vseq = GY_VSEQ_W'(field_be(field_msg, 3, 4));
    end
    if (rec_q.carry_kind == GY_VREC_LOGIN_REJECT) begin
      carried_ses.reason = 8'(field_be(field_msg, 3, 1));
    end
  end

  assign inner0_ses = inner_rec(lane_byte, rec_q.inner_lane[0], rec_q.inner_kind[0]);
  assign inner1_ses = inner_rec(lane_byte, rec_q.inner_lane[1], rec_q.inner_kind[1]);

  // Records of one beat in lane order: carried message, then the inner ones
  gy_fr_ses_entry_t [2:0] ses_slot;

  always_comb begin
    gy_fr_ses_rec_t rec0;
    gy_fr_ses_rec_t rec1;
    rec0 = rec_q.carry_ses ? carried_ses : (rec_q.inner_ses[0] ? inner0_ses : inner1_ses);
    rec1 = (rec_q.carry_ses && rec_q.inner_ses[0]) ? inner0_ses : inner1_ses;
    ses_slot[0] = '{session: rec_q.session, rec: rec0};
    ses_slot[1] = '{session: rec_q.session, rec: rec1};
    ses_slot[2] = '{session: rec_q.session, rec: inner1_ses};
  end

  // ---- Application commit FIFO -----------------------------------------------

  logic               mark;
  logic               app_push;
  logic               app_full;
  logic               app_empty;
  logic               app_pop;
  logic [AppPtrW-1:0] app_count;
  logic [AppPtrW-1:0] app_committed;

  assign mark = rec_valid_q && rec_q.first;

  // Room is judged from the counts, and full is asserted in the FIFO checker
  logic unused_fifo;
  assign unused_fifo = ^{app_full, app_committed};
  assign app_push = rec_valid_q && app_push_q;

  gy_fifo #(
      .WIDTH ($bits(gy_vrec_t)),
      .DEPTH (GY_FR_APP_DEPTH),
      .COMMIT(1'b1)
  ) u_app_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (app_push),
      .push_data      (app_rec),
      .full           (app_full),
      .pop            (app_pop),
      .pop_data       (frame_ordtab_rec),
      .empty          (app_empty),
      .count          (app_count),
      .committed_count(app_committed),
      .mark           (mark),
      .rollback       (fifo_rollback),
      .commit         (fifo_commit)
  );

  // ---- Session commit FIFO ---------------------------------------------------
  // One record per entry and up to three writes per cycle. Mark, rollback
  // and commit act before the writes of the same cycle, as in gy_fifo.

  logic                           ses_pop;
  logic                           ses_empty;
  logic             [SesPtrW-1:0] ses_wr_base;
  gy_fr_ses_entry_t               ses_mem_q   [GY_FR_SES_DEPTH];
  gy_fr_ses_entry_t               ses_head;

  assign ses_push_count = ses_push_q ? (2'(rec_q.carry_ses) + 2'(rec_q.inner_ses[0])
                                        + 2'(rec_q.inner_ses[1])) : 2'd0;
  assign ses_wr_base = fifo_rollback ? ses_mark_ptr_q : ses_wr_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_wr_ptr_q <= '0;
    end else if ((ses_push_count != 2'd0) || fifo_rollback) begin
      ses_wr_ptr_q <= ses_wr_base + SesPtrW'(ses_push_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_commit_ptr_q <= '0;
    end else if (fifo_commit) begin
      ses_commit_ptr_q <= ses_wr_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_mark_ptr_q <= '0;
    end else if (mark || fifo_commit) begin
      ses_mark_ptr_q <= mark ? ses_wr_base : ses_wr_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_pop_ptr_q <= '0;
    end else if (ses_pop) begin
      ses_pop_ptr_q <= ses_pop_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      logic [SesIdxW-1:0] slot;
      slot = ses_wr_base[SesIdxW-1:0] + SesIdxW'(i);
      if (2'(i) < ses_push_count) begin
        ses_mem_q[slot] <= ses_slot[i];
      end
    end
  end

  assign ses_count     = ses_wr_ptr_q - ses_pop_ptr_q;
  assign ses_committed = ses_commit_ptr_q - ses_pop_ptr_q;
  assign ses_empty     = (ses_committed == '0);
  assign ses_head      = ses_mem_q[ses_pop_ptr_q[SesIdxW-1:0]];

  // ---- Room ------------------------------------------------------------------
  // Records decided now are written next cycle, behind those in this stage,
  // which the overflow backstop counts. gy_tcprx sees the registered free
  // entries after every record written, committed or not.

  logic [AppPtrW:0] app_used;
  logic [SesPtrW:0] ses_used;

  assign app_used = {1'b0, app_count} + (AppPtrW + 1)'(app_push);
  assign ses_used = {1'b0, ses_count} + (SesPtrW + 1)'(ses_push_count);
  assign app_room = app_used < (AppPtrW + 1)'(GY_FR_APP_DEPTH);
  assign ses_free = (ses_used >= (SesPtrW + 1)'(GY_FR_SES_DEPTH)) ? 4'd0
                  : 4'((SesPtrW + 1)'(GY_FR_SES_DEPTH) - ses_used);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tcprx_room.app <= GY_ROOM_APP_W'(GY_FR_APP_DEPTH);
      frame_tcprx_room.ses <= 4'(GY_FR_SES_DEPTH);
    end else begin
      frame_tcprx_room.app <= GY_ROOM_APP_W'(GY_FR_APP_DEPTH - app_count);
      frame_tcprx_room.ses <= 4'(GY_FR_SES_DEPTH - ses_count);
    end
  end

  // ---- Record outputs --------------------------------------------------------

  assign frame_ordtab_rec_valid  = !app_empty;
  assign app_pop                 = frame_ordtab_rec_valid && ordtab_frame_rec_ready;

  assign frame_session_rec_valid = !ses_empty;
  assign ses_pop                 = frame_session_rec_valid && session_frame_rec_ready;

  always_comb begin
    frame_session_rec         = '0;
    frame_session_rec.session = ses_head.session;
    frame_session_rec.kind    = ses_head.rec.kind;
    frame_session_rec.vseq    = ses_head.rec.vseq;
    frame_session_rec.reason  = ses_head.rec.reason;
  end

endmodule
