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
