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
    input  gy_fr_rec_in_t rec_d,
    input  logic          app_push_d,
    input  logic          ses_push_d,
    output logic          app_room,
    output logic          ses_room,

    // field buffer state
    input  gy_fr_field_t field_rdata,
    output gy_fr_field_t field_q,

    // segment outcome
    input logic fifo_commit,
    input logic fifo_rollback,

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

  gy_fr_ses_rec_t   carried_ses;
  gy_fr_ses_rec_t   inner0_ses;
  gy_fr_ses_rec_t   inner1_ses;
  gy_fr_ses_entry_t ses_entry;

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

  // Lane order: carried message, then the inner messages
  always_comb begin
    ses_entry         = '0;
    ses_entry.session = rec_q.session;
    if (rec_q.carry_ses) begin
      ses_entry.rec[0] = carried_ses;
      ses_entry.rec[1] = rec_q.inner_ses[0] ? inner0_ses : inner1_ses;
      ses_entry.pair   = rec_q.inner_ses[0] || rec_q.inner_ses[1];
    end else if (rec_q.inner_ses[0]) begin
      ses_entry.rec[0] = inner0_ses;
      ses_entry.rec[1] = inner1_ses;
      ses_entry.pair   = rec_q.inner_ses[1];
    end else begin
      ses_entry.rec[0] = inner1_ses;
    end
  end

  // ---- Commit FIFOs ----------------------------------------------------------

  logic                           mark;
  logic                           app_push;
  logic                           app_full;
  logic                           app_empty;
  logic                           app_pop;
  logic             [AppPtrW-1:0] app_count;
  logic             [AppPtrW-1:0] app_committed;
  logic                           ses_push;
  logic                           ses_full;
  logic                           ses_empty;
  logic                           ses_pop;
  logic             [SesPtrW-1:0] ses_count;
  logic             [SesPtrW-1:0] ses_committed;
  gy_fr_ses_entry_t               ses_head;
  logic                           ses_half_q;

  assign mark = rec_valid_q && rec_q.first;

  // Room is judged from the counts, and full is asserted in the FIFO checker
  logic unused_fifo;
  assign unused_fifo = ^{app_full, app_committed, ses_full, ses_committed};
  assign app_push = rec_valid_q && app_push_q;
  assign ses_push = rec_valid_q && ses_push_q;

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

  gy_fifo #(
      .WIDTH ($bits(gy_fr_ses_entry_t)),
      .DEPTH (GY_FR_SES_DEPTH),
      .COMMIT(1'b1)
  ) u_ses_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (ses_push),
      .push_data      (ses_entry),
      .full           (ses_full),
      .pop            (ses_pop),
      .pop_data       (ses_head),
      .empty          (ses_empty),
      .count          (ses_count),
      .committed_count(ses_committed),
      .mark           (mark),
      .rollback       (fifo_rollback),
      .commit         (fifo_commit)
  );

  // A record decoded now is written next cycle, behind the one in this stage
  assign app_room = ({1'b0, app_count} + (AppPtrW + 1)'(app_push)) < (AppPtrW + 1)'(GY_FR_APP_DEPTH);
  assign ses_room = ({1'b0, ses_count} + (SesPtrW + 1)'(ses_push)) < (SesPtrW + 1)'(GY_FR_SES_DEPTH);

  // ---- Record outputs --------------------------------------------------------

  assign frame_ordtab_rec_valid = !app_empty;
  assign app_pop = frame_ordtab_rec_valid && ordtab_frame_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ses_half_q <= 1'b0;
    end else if (frame_session_rec_valid && session_frame_rec_ready) begin
      ses_half_q <= ses_head.pair && !ses_half_q;
    end
  end

  assign frame_session_rec_valid = !ses_empty;
  assign ses_pop                 = frame_session_rec_valid && session_frame_rec_ready
                                 && (ses_half_q || !ses_head.pair);

  always_comb begin
    frame_session_rec         = '0;
    frame_session_rec.session = ses_head.session;
    frame_session_rec.kind    = ses_head.rec[ses_half_q].kind;
    frame_session_rec.vseq    = ses_head.rec[ses_half_q].vseq;
    frame_session_rec.reason  = ses_head.rec[ses_half_q].reason;
  end

endmodule
