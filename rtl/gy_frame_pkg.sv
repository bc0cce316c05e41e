// =============================================================================
// gy_frame_pkg.sv : Deframer state, stage records and type table
// =============================================================================

package gy_frame_pkg;

  import gy_pkg::*;

  // ---- Sizes -----------------------------------------------------------------

  localparam int unsigned GY_FR_LANES = 8;
  localparam int unsigned GY_FR_REM_W = 10;
  localparam int unsigned GY_FR_LEN_W = 9;
  localparam int unsigned GY_FR_OFF_W = 6;

  // Largest length field: the 512-byte message less its two length bytes
  localparam int unsigned GY_FR_LEN_MAX = GY_MSG_MAX - 2;

  // Captured message bytes, offsets 3 to 26: every record field that is kept
  localparam int unsigned GY_FR_FIELD_FIRST = 3;
  localparam int unsigned GY_FR_FIELD_BYTES = 24;
  localparam int unsigned GY_FR_FIELD_LAST = GY_FR_FIELD_FIRST + GY_FR_FIELD_BYTES - 1;

  // Commit FIFO depths. The application FIFO holds the records of one
  // 1460-byte segment of 12-byte messages (122), the session FIFO those of
  // two segments.
  localparam int unsigned GY_FR_APP_DEPTH = GY_FRAME_APP_RECS;
  localparam int unsigned GY_FR_SES_DEPTH = GY_FRAME_SES_RECS;

  // Session records one connection may make. The next one is a framing
  // error, which bounds what gy_tcprx must find room for in one segment.
  // To move to gy_pkg as GY_FRAME_SES_SEG, shared with gy_tcprx_pkg.
  localparam int unsigned GY_FR_SES_SEG = GY_FRAME_SES_RECS / 2;
  localparam int unsigned GY_FR_SES_SEG_W = $clog2(GY_FR_SES_SEG + 1);

  typedef logic [GY_FR_REM_W-1:0] gy_fr_rem_t;
  typedef logic [GY_FR_LEN_W-1:0] gy_fr_len_t;
  typedef logic [GY_FR_OFF_W-1:0] gy_fr_off_t;
  typedef logic [GY_FR_FIELD_BYTES-1:0][7:0] gy_fr_field_t;
  typedef logic [GY_FR_SES_SEG_W-1:0] gy_fr_ses_t;

  // ---- Carried state ---------------------------------------------------------

  typedef enum logic [1:0] {
    GY_FR_HDR_NONE,
    GY_FR_HDR_L0,
    GY_FR_HDR_LEN,
    GY_FR_HDR_BODY
  } gy_fr_hdr_e;

  // Header part of the per-session state, carried from beat to beat. ses
  // counts the session records of the connection, so the limit on them does
  // not depend on where the segments were cut. vseq counts the sequenced
  // messages committed since reset and survives a clear, as SESSION_IN_VSEQ
  // does. dup counts the replayed duplicates still to drop, hide marks the
  // open message as one of them, and open marks an open message whose first
  // byte was delivered. tail holds the last three bytes taken, oldest in the
  // top byte, for the replay number of a LOGIN_ACCEPT that ends in a beat.
  typedef struct packed {
    logic            err;
    gy_fr_ses_t      ses;
    gy_fr_hdr_e      hdr;
    logic [7:0]      len_hi;
    logic            len_bad;
    gy_fr_len_t      len;
    logic [7:0]      mtype;
    gy_fr_rem_t      rem;
    logic            hide;
    logic            open;
    gy_vseq_t        dup;
    logic [2:0][7:0] tail;
    gy_vseq_t        vseq;
  } gy_fr_carry_t;

  // ---- Precompute stage output -----------------------------------------------

  typedef struct packed {
    logic                        valid;
    gy_sess_t                    session;
    logic                        first;
    logic                        last;
    logic                        drained;
    logic [2:0]                  lo;
    logic [2:0]                  hi;
    logic [3:0]                  nbytes;
    logic [7:0]                  keep;
    logic [63:0]                 data;
    // message starting at lane i
    logic [7:0]                  split;
    logic [7:0]                  type_in;
    logic [7:0]                  next_in;
    logic [7:0]                  next_le;
    logic [7:0][2:0]             next_lane;
    logic [7:0][GY_FR_REM_W-1:0] rout;
    logic [7:0]                  bad;
    logic [7:0][GY_FR_LEN_W-1:0] len;
    logic [7:0]                  len_bad;
    logic [7:0]                  seq_len;
    logic [7:0][7:0]             mtype;
    // message whose first length byte was carried in, per value 0 or 1
    logic [1:0]                  l0_next_in;
    logic [1:0]                  l0_next_le;
    logic [1:0][2:0]             l0_next_lane;
    logic [1:0][GY_FR_REM_W-1:0] l0_rout;
    logic [1:0]                  l0_bad;
    logic [1:0]                  l0_len_bad;
    logic                        l0_type_in;
    logic [7:0]                  l0_type;
    // message whose length was carried in, type byte at lane lo
    logic [7:0]                  lo_type;
    logic                        lo_known;
    gy_fr_len_t                  lo_exp;
    // bytes taken, lane lo first, and the byte in lane hi
    logic [7:0][7:0]             packed_bytes;
    logic [7:0]                  hi_byte;
  } gy_fr_pre_t;

  // ---- Record stage input ----------------------------------------------------

  typedef struct packed {
    logic            valid;
    logic            first;
    gy_sess_t        session;
    logic [2:0]      lo;
    logic [2:0]      hi;
    logic [63:0]     data;
    // message carried into the beat and ending in it
    gy_fr_off_t      carry_off;
    logic            carry_app;
    logic            carry_ses;
    gy_vrec_e        carry_kind;
    gy_vseq_t        carry_vseq;
    // session messages starting and ending in the beat
    logic [1:0]      inner_ses;
    logic [1:0][2:0] inner_lane;
    gy_vrec_e [1:0]  inner_kind;
    // message continuing into the next beat
    logic            cont;
    logic [2:0]      cont_lane;
    gy_fr_off_t      cont_off;
  } gy_fr_rec_in_t;

  // ---- Session record FIFO entry ---------------------------------------------

  typedef struct packed {
    gy_vrec_e   kind;
    gy_vseq_t   vseq;
    logic [7:0] reason;
  } gy_fr_ses_rec_t;

  typedef struct packed {
    gy_sess_t       session;
    gy_fr_ses_rec_t rec;
  } gy_fr_ses_entry_t;

  // ---- Type table ------------------------------------------------------------

  typedef struct packed {
    logic       known;
    gy_fr_len_t len;
    logic       seq;
    logic       app;
    logic       ses;
    gy_vrec_e   kind;
  } gy_fr_type_t;

  // Length field values are the message lengths less the two length bytes
  function automatic gy_fr_type_t gy_fr_type(input logic [7:0] mtype);
    gy_fr_type_t t;
    t = '0;
    case (mtype)
      GY_VMSG_LOGIN_ACCEPT: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_LOGIN_ACCEPT - 2);
        t.ses   = 1'b1;
        t.kind  = GY_VREC_LOGIN_ACCEPT;
      end
      GY_VMSG_LOGIN_REJECT: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_LOGIN_REJECT - 2);
        t.ses   = 1'b1;
        t.kind  = GY_VREC_LOGIN_REJECT;
      end
      GY_VMSG_LOGOUT: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_LOGOUT - 2);
        t.ses   = 1'b1;
        t.kind  = GY_VREC_LOGOUT;
      end
      GY_VMSG_HEARTBEAT: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_HEARTBEAT - 2);
      end
      GY_VMSG_ACK: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_ACK - 2);
        t.seq   = 1'b1;
        t.app   = 1'b1;
        t.kind  = GY_VREC_ACK;
      end
      GY_VMSG_FILL: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_FILL - 2);
        t.seq   = 1'b1;
        t.app   = 1'b1;
        t.kind  = GY_VREC_FILL;
      end
      GY_VMSG_REJECT: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_REJECT - 2);
        t.seq   = 1'b1;
        t.app   = 1'b1;
        t.kind  = GY_VREC_REJECT;
      end
      GY_VMSG_CANCEL_ACK: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_CANCEL_ACK - 2);
        t.seq   = 1'b1;
        t.app   = 1'b1;
        t.kind  = GY_VREC_CANCEL_ACK;
      end
      GY_VMSG_BULLETIN: begin
        t.known = 1'b1;
        t.len   = GY_FR_LEN_W'(GY_VLEN_BULLETIN - 2);
        t.seq   = 1'b1;
      end
      default: t = '0;
    endcase
    return t;
  endfunction

  // Known flag and length field value of a type
  function automatic logic [GY_FR_LEN_W:0] gy_fr_type_len(input logic [7:0] mtype);
    return gy_fr_type(mtype) [$bits(gy_fr_type_t)-1-:GY_FR_LEN_W+1];
  endfunction

  function automatic logic gy_fr_match(input logic [7:0] mtype, input gy_fr_len_t len);
    return gy_fr_type_len(mtype) == {1'b1, len};
  endfunction

  // Length field of a sequenced type. Every such message is longer than a
  // beat, and every session message other than LOGIN_ACCEPT fits in one.
  function automatic logic gy_fr_len_seq(input logic [7:0] len_hi, input logic [7:0] len_lo);
    logic [15:0] len;
    len = {len_hi, len_lo};
    return (len == 16'(GY_VLEN_ACK - 2)) || (len == 16'(GY_VLEN_FILL - 2))
        || (len == 16'(GY_VLEN_REJECT - 2)) || (len == 16'(GY_VLEN_CANCEL_ACK - 2))
        || (len == 16'(GY_VLEN_BULLETIN - 2));
  endfunction

endpackage
