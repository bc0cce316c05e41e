// =============================================================================
// gy_tcprx_pkg.sv : Acceptance lane events and receive policy values
// =============================================================================

package gy_tcprx_pkg;

  import gy_pkg::*;

  // ---- Receive window --------------------------------------------------------
  // The window field is always the unscaled maximum. The window it stands for
  // is 0xFFFF shifted by the receive scale once the SYN-ACK carried the
  // window-scale option, and the scale is held to 14 as the peer holds it.
  localparam logic [15:0] GY_TRX_WINDOW = 16'hFFFF;
  localparam int unsigned GY_TRX_WSCALE_MAX = 14;

  // ---- ACK policy ------------------------------------------------------------
  // A delivered segment of at least the session's MSS is full size. The MSS
  // reads as the TCP default until the session is configured.
  localparam int unsigned GY_TRX_MSS_DEFAULT = 536;
  localparam int unsigned GY_TRX_EPOCH_US = 20;
  localparam int unsigned GY_TRX_DELACK_EPOCHS = 2;

  // ---- Record room -----------------------------------------------------------
  // The shortest application message (REJECT) is 12 bytes and the shortest
  // session-layer message (LOGOUT) 3 bytes, so len payload bytes make at most
  // ceil(len / 12) application and ceil(len / 3) session records.

  // Session records one segment can make. The deframer takes a fifth one as
  // a framing error, so two segments' worth fit the session FIFO.
  // To move to gy_pkg as GY_FRAME_SES_SEG, shared with gy_frame_pkg.
  localparam int unsigned GY_TRX_SES_SEG = GY_FRAME_SES_RECS / 2;

  // Cycles from an accepted beat leaving the lane to the deframer room that
  // counts its records: deframe, record stage, FIFO pointer, room register.
  localparam int unsigned GY_TRX_ROOM_LAG = 4;

  localparam int unsigned GY_TRX_CEIL3_W = GY_LEN_W;

  // ceil(len / 3) as ((len + 2) * 2731) >> 13, exact for every 11-bit len
  function automatic logic [GY_TRX_CEIL3_W-1:0] gy_trx_ceil3(input gy_len_t len);
    return GY_TRX_CEIL3_W'((((GY_LEN_W + 13)'(len) + (GY_LEN_W + 13)'(2))
                           * (GY_LEN_W + 13)'(2731)) >> 13);
  endfunction

  // Most application records len payload bytes can make: ceil(len / 12),
  // which is (ceil(len / 3) + 3) >> 2
  function automatic logic [7:0] gy_trx_app_need(input gy_len_t len);
    logic [GY_TRX_CEIL3_W:0] sum;
    sum = {1'b0, gy_trx_ceil3(len)} + (GY_TRX_CEIL3_W + 1)'(3);
    return 8'(sum >> 2);
  endfunction

  // Most session records: ceil(len / 3), at most GY_TRX_SES_SEG
  function automatic logic [3:0] gy_trx_ses_need(input gy_len_t len);
    logic [GY_TRX_CEIL3_W-1:0] need;
    need = gy_trx_ceil3(len);
    return (need > GY_TRX_CEIL3_W'(GY_TRX_SES_SEG)) ? 4'(GY_TRX_SES_SEG) : 4'(need);
  endfunction

  // ---- Out-of-order store ----------------------------------------------------
  // Bytes sit in sequence lanes: byte SEQ is lane SEQ[4:0] of word SEQ[31:5],
  // and word SEQ[7:5] of the block that holds window SEQ[31:8].

  localparam int unsigned GY_OOO_LANES = GY_OOO_WORD_BYTES;
  localparam int unsigned GY_OOO_WPB = GY_OOO_BLOCK_BYTES / GY_OOO_WORD_BYTES;
  localparam int unsigned GY_OOO_WIN_W = GY_SEQ_W - $clog2(GY_OOO_BLOCK_BYTES);
  localparam int unsigned GY_OOO_WNUM_W = GY_SEQ_W - $clog2(GY_OOO_WORD_BYTES);
  localparam int unsigned GY_OOO_OFF_W = GY_LEN_W + 1;

  // A drained segment ends by its 183rd transfer, which holds at most 1,464
  // bytes and fits the record need of a full-size live segment
  localparam int unsigned GY_OOO_SEG_BEATS = 183;
  localparam int unsigned GY_OOO_SEG_MAX = 8 * GY_OOO_SEG_BEATS;

  typedef logic [GY_OOO_WIN_W-1:0] gy_ooo_win_t;
  typedef logic [GY_OOO_WNUM_W-1:0] gy_ooo_wnum_t;
  typedef logic [GY_OOO_OFF_W-1:0] gy_ooo_off_t;

  // Held run of contiguous bytes [seq, fin)
  typedef struct packed {
    logic    valid;
    gy_seq_t seq;
    gy_seq_t fin;
  } gy_ooo_run_t;

  typedef gy_ooo_run_t [GY_OOO_RUNS-1:0] gy_ooo_runs_t;

  // New bytes of one payload beat in wire lanes. base is the sequence number
  // that lane 0 would hold.
  typedef struct packed {
    logic        valid;
    gy_sess_t    session;
    logic        first;
    logic        last;
    gy_seq_t     base;
    logic [7:0]  keep;
    logic [63:0] data;
  } gy_ooo_beat_t;

  // One store word of new bytes in sequence lanes
  typedef struct packed {
    gy_sess_t                        session;
    gy_ooo_wnum_t                    wnum;
    logic [GY_OOO_LANES-1:0]         mask;
    logic [GY_OOO_LANES-1:0][7:0]    data;
  } gy_ooo_word_t;

  // Verdict of a frame taken into the store. good is clear for a kill or a
  // cancel by session reset.
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    logic     good;
    gy_seq_t  seq;
    gy_seq_t  fin;
  } gy_ooo_seg_t;

  // End of a drained run or discard: RCV.NXT moves to rcv_nxt, and ack asks
  // for an immediate ACK (clear for a discard)
  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    logic     ack;
    gy_seq_t  rcv_nxt;
  } gy_ooo_end_t;

  // Offset of x from base, clamped to [0, 2^GY_OOO_OFF_W - 1]
  function automatic gy_ooo_off_t gy_ooo_clamp(input gy_seq_t x, input gy_seq_t base);
    gy_seq_t d;
    d = x - base;
    if (d[GY_SEQ_W-1]) return '0;
    if (d[GY_SEQ_W-2:GY_OOO_OFF_W] != '0) return '1;
    return d[GY_OOO_OFF_W-1:0];
  endfunction

  // ---- Lane event at the frame verdict ---------------------------------------

  typedef struct packed {
    logic     valid;
    gy_sess_t session;
    logic     advance;
    gy_seq_t  rcv_nxt;
    logic     ack_now;
    logic     data;
    logic     full;
    logic     clear;
    logic     wscale_on;
  } gy_trx_evt_t;

endpackage
