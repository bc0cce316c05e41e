// =============================================================================
// gy_tcprx_pkg.sv : Acceptance lane events and receive policy values
// =============================================================================

package gy_tcprx_pkg;

  import gy_pkg::*;

  // ---- Receive window --------------------------------------------------------
  // The unit does not see the session's window scale, so it advertises the
  // unscaled maximum and checks against it. To move once the scale reaches
  // this unit.
  localparam logic [15:0] GY_TRX_WINDOW = 16'hFFFF;
  localparam gy_seq_t GY_TRX_RCV_WND = 32'h0000_FFFF;

  // ---- ACK policy ------------------------------------------------------------
  // A segment of at least the default MSS counts as full size, so every
  // second one is acknowledged at once for any MSS from 536 up.
  localparam int unsigned GY_TRX_FULL_SEG = 536;
  localparam int unsigned GY_TRX_EPOCH_US = 20;
  localparam int unsigned GY_TRX_DELACK_EPOCHS = 2;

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
  } gy_trx_evt_t;

endpackage
