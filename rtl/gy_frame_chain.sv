// =============================================================================
// gy_frame_chain.sv : Deframe stage, boundary chain and carried state
// =============================================================================

module gy_frame_chain
  import gy_pkg::*;
  import gy_frame_pkg::*;
(
    input  gy_fr_pre_t                               pre,
    input  gy_fr_carry_t                             carry_in,
    input  logic          [GY_FR_SES_SEG_W-1:0]      ses_left,
    input  logic                                     split_seq,
    output gy_fr_carry_t                             carry_out,
    output logic          [                7:0]      lanes,
    output logic          [                7:0]      keep,
    output logic          [                7:0]      msg_start,
    output logic          [                7:0]      msg_end,
    output logic          [                2:0][7:0] end_type,
    output logic                                     err_found,
    output logic                                     seq_end,
    output logic                                     any_end,
    output logic                                     app_rec,
    output logic          [                1:0]      ses_count,
    output gy_fr_rec_in_t                            rec
);

  localparam int unsigned Lanes = GY_FR_LANES;

  logic [Lanes-1:0][7:0] lane_byte;
  logic                  live;

  assign lane_byte = pre.data;
  // An empty last beat carries no bytes and leaves the state as it was
  assign live      = pre.valid && !carry_in.err && (pre.keep != '0);

  // ---- Carried message -------------------------------------------------------

  logic                         carried;
  logic                         carried_in;
  logic                         carried_le;
  logic                         carried_bad;
  logic                         carried_err;
  logic         [          2:0] carried_err_lane;
  logic         [          7:0] carried_type;
  logic         [          2:0] b1;
  gy_fr_off_t                   carried_off;
  gy_fr_carry_t                 carried_next;

  logic                         l0_sel;
  logic                         l0_bad_hi;
  logic                         l0_len_err;
  logic                         rem_in;
  logic                         rem_le;
  logic         [          2:0] rem_lane;
  gy_fr_rem_t                   rem_out;
  logic         [GY_FR_REM_W:0] body_off;

  assign l0_sel     = carry_in.len_hi[0];
  assign l0_bad_hi  = (carry_in.len_hi[7:1] != 7'd0);
  assign l0_len_err = l0_bad_hi || pre.l0_len_bad[l0_sel];
  assign rem_in     = (carry_in.rem < GY_FR_REM_W'(pre.nbytes));
  assign rem_le     = (carry_in.rem <= GY_FR_REM_W'(pre.nbytes));
  assign rem_lane   = pre.lo + carry_in.rem[2:0];
  assign rem_out    = carry_in.rem - GY_FR_REM_W'(pre.nbytes);
  assign body_off   = {2'b00, carry_in.len} + (GY_FR_REM_W + 1)'(2) - {1'b0, carry_in.rem};

  always_comb begin
    carried          = 1'b0;
    carried_in       = 1'b1;
    carried_le       = 1'b0;
    carried_bad      = 1'b0;
    carried_err      = 1'b0;
    carried_err_lane = pre.lo;
    carried_type     = '0;
    b1               = pre.lo;
    carried_off      = '0;
    carried_next     = carry_in;

    unique case (carry_in.hdr)
      GY_FR_HDR_NONE: begin
        carried_next.hdr = GY_FR_HDR_NONE;
      end

      GY_FR_HDR_L0: begin
        carried              = 1'b1;
        carried_in           = pre.l0_next_in[l0_sel] && !l0_bad_hi;
        carried_le           = pre.l0_next_le[l0_sel] && !l0_bad_hi;
        carried_bad          = l0_bad_hi || pre.l0_bad[l0_sel];
        carried_err          = l0_len_err || (carried_bad && pre.l0_type_in);
        carried_err_lane     = l0_len_err ? pre.lo : pre.lo + 3'd1;
        carried_type         = pre.l0_type;
        b1                   = pre.l0_next_lane[l0_sel];
        carried_off          = gy_fr_off_t'(1);
        carried_next.hdr     = pre.l0_type_in ? GY_FR_HDR_BODY : GY_FR_HDR_LEN;
        carried_next.len     = {l0_sel, pre.lo_type};
        carried_next.len_bad = l0_bad_hi || pre.l0_len_bad[l0_sel];
        carried_next.mtype   = pre.l0_type;
        carried_next.rem     = l0_bad_hi ? GY_FR_REM_W'(1) : pre.l0_rout[l0_sel];
      end

      GY_FR_HDR_LEN: begin
        carried            = 1'b1;
        carried_in         = rem_in;
        carried_le         = rem_le;
        carried_bad        = carry_in.len_bad || !pre.lo_known || (pre.lo_exp != carry_in.len);
        carried_err        = carried_bad;
        carried_type       = pre.lo_type;
        b1                 = rem_lane;
        carried_off        = gy_fr_off_t'(2);
        carried_next.hdr   = GY_FR_HDR_BODY;
        carried_next.mtype = pre.lo_type;
        carried_next.rem   = rem_out;
      end

      GY_FR_HDR_BODY: begin
        carried = 1'b1;
        carried_in = rem_in;
        carried_le = rem_le;
        carried_type = carry_in.mtype;
        b1 = rem_lane;
        carried_off      = (body_off > (GY_FR_REM_W + 1)'(GY_FR_FIELD_LAST + 1))
                         ? gy_fr_off_t'(GY_FR_FIELD_LAST + 1) : gy_fr_off_t'(body_off);
        carried_next.rem = rem_out;
      end

      default: begin
        carried_next = carry_in;
      end
    endcase
  end

  // ---- Boundary chain --------------------------------------------------------
  // b1 is the first message start in the beat, b2 and b3 follow along the
  // precomputed next-start table. A fourth start never fits in eight lanes.

  logic       c1;
  logic       c2;
  logic       c3;
  logic       s1;
  logic       s2;
  logic       s3;
  logic [2:0] b2;
  logic [2:0] b3;
  logic [2:0] last_start;
  logic       e1;
  logic       e2;
  logic [2:0] end0_lane;
  logic [2:0] end1_lane;
  logic [2:0] end2_lane;
  logic       carried_end;

  assign c1          = carried_in;
  assign s1          = c1 && !pre.split[b1];
  assign b2          = pre.next_lane[b1];
  assign c2          = s1 && pre.next_in[b1];
  assign s2          = c2 && !pre.split[b2];
  assign b3          = pre.next_lane[b2];
  assign c3          = s2 && pre.next_in[b2];
  assign s3          = c3 && !pre.split[b3];

  assign last_start  = c3 ? b3 : (c2 ? b2 : b1);

  assign carried_end = carried && carried_le && !carried_bad;
  assign e1          = s1 && pre.next_le[b1] && !pre.bad[b1];
  assign e2          = s2 && pre.next_le[b2] && !pre.bad[b2];
  assign end0_lane   = b1 - 3'd1;
  assign end1_lane   = b2 - 3'd1;
  assign end2_lane   = b3 - 3'd1;

  // ---- Replayed duplicates ---------------------------------------------------
  // Sequenced messages and the 11-byte LOGIN_ACCEPT never fit in one beat, so
  // only the carried message can be one of them when it ends here, and only
  // from the body state. The messages that start in the beat all see the
  // count left after it. A start is a duplicate when that count is not zero
  // and its length field is that of a sequenced type.

  gy_fr_type_t             info0;
  logic        [10:0][7:0] window;
  logic        [ 2:0]      replay_at;
  gy_vseq_t                replay;
  gy_vseq_t                next_seq;
  logic                    accept_end;
  logic                    replay_low;
  logic                    replay_high;
  logic                    dup_end;
  logic                    dup_left;
  gy_vseq_t                dup_after;
  logic                    h1;
  logic                    h2;
  logic                    h3;
  logic                    hide_last;

  always_comb begin
    window[0] = carry_in.tail[2];
    window[1] = carry_in.tail[1];
    window[2] = carry_in.tail[0];
    for (int k = 0; k < Lanes; k++) begin
      window[3+k] = pre.packed_bytes[k];
    end
  end

  // Offsets 7 to 10 of a LOGIN_ACCEPT whose last byte is byte rem of the beat
  assign replay_at = carry_in.rem[2:0] - 3'd1;

  always_comb begin
    replay = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (replay_at == 3'(k)) begin
        replay = {window[k], window[k+1], window[k+2], window[k+3]};
      end
    end
  end

  // N wraps with the count, as SESSION_IN_VSEQ + 1 does
  assign next_seq = carry_in.vseq + 1'b1;
  assign accept_end  = (carry_in.hdr == GY_FR_HDR_BODY) && rem_le
                    && (carry_in.mtype == GY_VMSG_LOGIN_ACCEPT);
  assign replay_low = replay < next_seq;
  assign replay_high = replay > next_seq;
  assign dup_end = (carry_in.hdr == GY_FR_HDR_BODY) && rem_le && carry_in.hide && info0.seq;

  always_comb begin
    if (accept_end) begin
      dup_left  = replay_low;
      dup_after = replay_low ? (next_seq - replay) : '0;
    end else begin
      dup_left  = dup_end ? (carry_in.dup[GY_VSEQ_W-1:1] != '0) : (carry_in.dup != '0);
      dup_after = carry_in.dup - GY_VSEQ_W'(dup_end);
    end
  end

  // A start in lane hi has only its first length byte here
  logic [7:0] start_seq;

  assign start_seq = (pre.seq_len & ~pre.split) | (pre.split & {8{split_seq}});
  assign h1        = dup_left && start_seq[b1];
  assign h2        = dup_left && start_seq[b2];
  assign h3        = dup_left && start_seq[b3];
  assign hide_last = c3 ? h3 : (c2 ? h2 : h1);

  // Lanes of duplicate messages
  logic [7:0] hidden;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      if (!c1 || (3'(j) < b1)) begin
        hidden[j] = carried && carry_in.hide;
      end else if (!c2 || (3'(j) < b2)) begin
        hidden[j] = h1;
      end else if (!c3 || (3'(j) < b3)) begin
        hidden[j] = h2;
      end else begin
        hidden[j] = h3;
      end
    end
  end

  // ---- Framing errors --------------------------------------------------------
  // A length of 0 or above GY_FR_LEN_MAX is a fault at its second byte, and a
  // type that is unknown or does not match the length a fault at the type
  // byte. A session-layer message that would be the connection's
  // (GY_FR_SES_SEG + 1)th session record is a fault at its last byte. Nothing
  // is delivered from the first fault lane on.

  logic [2:0] err_lane;
  logic [7:0] lane_ok;
  logic       form_err;
  logic [2:0] form_err_lane;
  logic       form_err_hide;
  logic       err_hide;
  logic       late0;
  logic       limit_hide;
  logic       r0;
  logic       r1;
  logic       r2;
  logic [1:0] upto1;
  logic [1:0] upto2;
  logic       over0;
  logic       over1;
  logic       over2;
  logic       limit_err;
  logic [2:0] limit_lane;
  logic       ses0;
  logic       ses1;
  logic       ses2;

  always_comb begin
    form_err      = 1'b0;
    form_err_lane = '0;
    form_err_hide = 1'b0;
    if (carried_err) begin
      form_err      = 1'b1;
      form_err_lane = carried_err_lane;
      form_err_hide = carry_in.hide;
    end else if (s1 && pre.bad[b1] && (pre.len_bad[b1] || pre.type_in[b1])) begin
      form_err      = 1'b1;
      form_err_lane = b1 + (pre.len_bad[b1] ? 3'd1 : 3'd2);
      form_err_hide = h1;
    end else if (s2 && pre.bad[b2] && (pre.len_bad[b2] || pre.type_in[b2])) begin
      form_err      = 1'b1;
      form_err_lane = b2 + (pre.len_bad[b2] ? 3'd1 : 3'd2);
      form_err_hide = h2;
    end else if (s3 && pre.bad[b3] && (pre.len_bad[b3] || pre.type_in[b3])) begin
      form_err      = 1'b1;
      form_err_lane = b3 + (pre.len_bad[b3] ? 3'd1 : 3'd2);
      form_err_hide = h3;
    end
  end

  // Session-layer ends before masking, in lane order
  assign r0         = carried_end && ses0;
  assign r1         = e1 && ses1;
  assign r2         = e2 && ses2;
  assign upto1      = 2'(r0) + 2'(r1);
  assign upto2      = upto1 + 2'(r2);
  assign over0      = r0 && (ses_left == '0);
  assign over1      = r1 && (GY_FR_SES_SEG_W'(upto1) > ses_left);
  assign over2      = r2 && (GY_FR_SES_SEG_W'(upto2) > ses_left);
  // A LOGIN_ACCEPT that asks to skip messages fails at its last byte too
  assign late0      = over0 || (accept_end && replay_high);
  assign limit_err  = late0 || over1 || over2;
  assign limit_lane = late0 ? end0_lane : (over1 ? end1_lane : end2_lane);
  assign limit_hide = late0 ? carry_in.hide : (over1 ? h1 : h2);

  always_comb begin
    err_found = form_err;
    err_lane  = form_err_lane;
    err_hide  = form_err_hide;
    if (limit_err && (!form_err || (limit_lane < form_err_lane))) begin
      err_found = 1'b1;
      err_lane  = limit_lane;
      err_hide  = limit_hide;
    end
    err_found = err_found && live;
  end

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      lane_ok[j] = live && pre.keep[j] && !(err_found && (3'(j) >= err_lane));
    end
  end

  // ---- Marks and types -------------------------------------------------------

  logic              fe0;
  logic              fe1;
  logic              fe2;
  logic        [7:0] type1;
  logic        [7:0] type2;
  gy_fr_type_t       info1;
  gy_fr_type_t       info2;

  assign fe0   = carried_end && lane_ok[end0_lane];
  assign fe1   = e1 && lane_ok[end1_lane];
  assign fe2   = e2 && lane_ok[end2_lane];
  assign type1 = pre.mtype[b1];
  assign type2 = pre.mtype[b2];
  assign info0 = gy_fr_type(carried_type);
  assign info1 = gy_fr_type(type1);
  assign info2 = gy_fr_type(type2);
  assign ses0  = info0.ses;
  assign ses1  = info1.ses;
  assign ses2  = info2.ses;

  // Lengths were checked in the precompute stage
  logic unused_info;
  assign unused_info = ^{info0.known, info0.len, info1.known, info1.len, info1.seq, info1.app,
                         info2.known, info2.len, info2.seq, info2.app, pre.last, pre.drained, s3,
                         pre.hi_byte};
  always_comb begin
    logic [7:0] starts;
    logic [7:0] ends;
    starts = '0;
    ends   = '0;
    if (c1) begin
      starts[b1] = 1'b1;
    end
    if (c2) begin
      starts[b2] = 1'b1;
    end
    if (c3) begin
      starts[b3] = 1'b1;
    end
    if (fe0) begin
      ends[end0_lane] = 1'b1;
    end
    if (fe1) begin
      ends[end1_lane] = 1'b1;
    end
    if (fe2) begin
      ends[end2_lane] = 1'b1;
    end
    msg_start = starts & lane_ok & ~hidden;
    msg_end   = ends & ~hidden;
    keep      = lane_ok & ~hidden;
    lanes     = lane_ok;
  end

  // Ends in lane order: the carried message, then the chain messages. A
  // duplicate keeps its place with a zero type.
  logic [7:0] shown0;
  logic [7:0] shown1;
  logic [7:0] shown2;

  assign shown0 = carry_in.hide ? 8'h00 : carried_type;
  assign shown1 = h1 ? 8'h00 : type1;
  assign shown2 = h2 ? 8'h00 : type2;

  always_comb begin
    end_type = '0;
    if (fe0) begin
      end_type[0] = shown0;
      end_type[1] = fe1 ? shown1 : '0;
      end_type[2] = (fe1 && fe2) ? shown2 : '0;
    end else begin
      end_type[0] = fe1 ? shown1 : '0;
      end_type[1] = (fe1 && fe2) ? shown2 : '0;
    end
  end

  assign any_end   = fe0 || fe1 || fe2;
  assign seq_end   = fe0 && info0.seq && !carry_in.hide;
  assign app_rec   = fe0 && info0.app && !carry_in.hide;
  assign ses_count = 2'(fe0 && info0.ses) + 2'(fe1 && info1.ses) + 2'(fe2 && info2.ses);

  // ---- Carried state out -----------------------------------------------------

  always_comb begin
    carry_out = carried_next;

    if (c1) begin
      carry_out.len_bad = 1'b0;
      if (pre.split[last_start]) begin
        carry_out.hdr    = GY_FR_HDR_L0;
        carry_out.len_hi = lane_byte[last_start];
      end else if (!pre.type_in[last_start]) begin
        carry_out.hdr     = GY_FR_HDR_LEN;
        carry_out.len     = pre.len[last_start];
        carry_out.len_bad = pre.len_bad[last_start];
        carry_out.rem     = pre.rout[last_start];
      end else if (pre.next_le[last_start]) begin
        carry_out.hdr = GY_FR_HDR_NONE;
      end else begin
        carry_out.hdr   = GY_FR_HDR_BODY;
        carry_out.len   = pre.len[last_start];
        carry_out.mtype = pre.mtype[last_start];
        carry_out.rem   = pre.rout[last_start];
      end
    end else if (carried && carried_le) begin
      carry_out.hdr = GY_FR_HDR_NONE;
    end

    carry_out.vseq = carry_in.vseq + GY_VSEQ_W'(seq_end);
    carry_out.ses = carry_in.ses + GY_FR_SES_SEG_W'(ses_count);
    carry_out.err = carry_in.err || err_found;
    carry_out.dup = dup_after;
    carry_out.hide = (carry_out.hdr != GY_FR_HDR_NONE) && (c1 ? hide_last : carry_in.hide);
    carry_out.open = err_found ? !err_hide : ((carry_out.hdr != GY_FR_HDR_NONE) && !carry_out.hide);
    for (int k = 0; k < 3; k++) begin
      carry_out.tail[2-k] = window[4'(pre.nbytes)+4'(k)];
    end

    if (!live) begin
      carry_out = carry_in;
    end
  end

  // ---- Record stage input ----------------------------------------------------

  always_comb begin
    rec = '0;
    rec.valid = pre.valid;
    rec.first = pre.first;
    rec.session = pre.session;
    rec.lo = pre.lo;
    rec.hi = pre.hi;
    rec.data = pre.data;
    rec.carry_off = carried_off;
    rec.carry_app = app_rec;
    rec.carry_ses = fe0 && info0.ses;
    rec.carry_kind = info0.kind;
    rec.carry_vseq = carry_in.vseq + GY_VSEQ_W'(1);
    rec.inner_ses[0] = fe1 && info1.ses;
    rec.inner_lane[0] = b1;
    rec.inner_kind[0] = info1.kind;
    rec.inner_ses[1] = fe2 && info2.ses;
    rec.inner_lane[1] = b2;
    rec.inner_kind[1] = info2.kind;
    rec.cont          = live && !err_found
                     && ((carry_out.hdr == GY_FR_HDR_LEN) || (carry_out.hdr == GY_FR_HDR_BODY));
    rec.cont_lane = c1 ? last_start : pre.lo;
    rec.cont_off = c1 ? gy_fr_off_t'(0) : carried_off;
  end

endmodule
