// =============================================================================
// gy_txspec_pkg.sv : Transmit layout constants and checksum arithmetic
// =============================================================================

package gy_txspec_pkg;

  import gy_pkg::*;

  // ---- Frame layout -------------------------------------------------------------

  localparam int unsigned GY_TX_HDR_BYTES = 54;
  localparam int unsigned GY_TX_TAG_BYTES = 4;
  localparam int unsigned GY_TX_IPTCP = 40;
  localparam int unsigned GY_TX_TCP_HDR = 20;
  localparam int unsigned GY_TX_SYN_OPT = 8;
  localparam int unsigned GY_TX_BEAT_W = 6;
  localparam int unsigned GY_TX_WORDS = 32;

  localparam logic [15:0] GY_ETHERTYPE_IP = 16'h0800;
  localparam logic [15:0] GY_ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] GY_IP_VER_IHL = 8'h45;
  localparam logic [15:0] GY_IP_FLAGS_DF = 16'h4000;
  localparam logic [7:0] GY_IP_PROTO_TCP = 8'h06;

  localparam logic [7:0] GY_TCP_FIN = 8'h01;
  localparam logic [7:0] GY_TCP_SYN = 8'h02;
  localparam logic [7:0] GY_TCP_RST = 8'h04;
  localparam logic [7:0] GY_TCP_PSH = 8'h08;
  localparam logic [7:0] GY_TCP_ACK = 8'h10;

  // ---- Message fields (to move into gy_pkg) ---------------------------------------

  localparam int unsigned GY_MOFF_CLID = 3;
  localparam int unsigned GY_MOFF_ORIG = 11;
  localparam int unsigned GY_MOFF_NEW_PRICE = 29;
  localparam int unsigned GY_MOFF_NEW_QTY = 37;
  localparam int unsigned GY_MOFF_REPLACE_PRICE = 19;
  localparam int unsigned GY_MOFF_REPLACE_QTY = 27;
  localparam int unsigned GY_HTPL_ROWS = 8;

  typedef logic [GY_TX_BEAT_W-1:0] gy_tx_step_t;

  // ---- Ones-complement arithmetic -------------------------------------------------
  // Sums are kept modulo 2^16 - 1. A carry-save step wraps the carry out of bit
  // 15 into bit 0, so only the last add of a tree needs an end-around carry.

  typedef struct packed {
    logic [15:0] sum;
    logic [15:0] carry;
  } gy_oc_pair_t;

  function automatic gy_oc_pair_t gy_oc_csa(input logic [15:0] x, input logic [15:0] y,
                                            input logic [15:0] z);
    gy_oc_pair_t result;
    logic [15:0] majority;
    majority     = (x & y) | (x & z) | (y & z);
    result.sum   = x ^ y ^ z;
    result.carry = {majority[14:0], majority[15]};
    return result;
  endfunction

  // The two candidate sums are formed in parallel and the carry out selects
  function automatic logic [15:0] gy_oc_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  function automatic logic [15:0] gy_oc_sum4(input logic [15:0] a, input logic [15:0] b,
                                             input logic [15:0] c, input logic [15:0] d);
    gy_oc_pair_t first;
    gy_oc_pair_t second;
    first  = gy_oc_csa(a, b, c);
    second = gy_oc_csa(first.sum, first.carry, d);
    return gy_oc_add(second.sum, second.carry);
  endfunction

  function automatic logic [15:0] gy_oc_sum6(input logic [15:0] a, input logic [15:0] b,
                                             input logic [15:0] c, input logic [15:0] d,
                                             input logic [15:0] e, input logic [15:0] f);
    gy_oc_pair_t left;
    gy_oc_pair_t right;
    gy_oc_pair_t merged;
    gy_oc_pair_t last;
    left   = gy_oc_csa(a, b, c);
    right  = gy_oc_csa(d, e, f);
    merged = gy_oc_csa(left.sum, left.carry, right.sum);
    last   = gy_oc_csa(merged.sum, merged.carry, right.carry);
    return gy_oc_add(last.sum, last.carry);
  endfunction

  function automatic logic [15:0] gy_oc_sum8(input logic [127:0] words);
    gy_oc_pair_t left;
    gy_oc_pair_t right;
    gy_oc_pair_t tail;
    gy_oc_pair_t merged;
    gy_oc_pair_t last;
    gy_oc_pair_t final_pair;
    left       = gy_oc_csa(words[127:112], words[111:96], words[95:80]);
    right      = gy_oc_csa(words[79:64], words[63:48], words[47:32]);
    tail       = gy_oc_csa(words[31:16], words[15:0], left.sum);
    merged     = gy_oc_csa(left.carry, right.sum, right.carry);
    last       = gy_oc_csa(tail.sum, tail.carry, merged.sum);
    final_pair = gy_oc_csa(last.sum, last.carry, merged.carry);
    return gy_oc_add(final_pair.sum, final_pair.carry);
  endfunction

  // Negative zero is sent as 0x0000, the value a serial adder would give
  function automatic logic [15:0] gy_oc_checksum(input logic [15:0] sum);
    return (sum == 16'h0000) ? 16'h0000 : ~sum;
  endfunction

  // A field that starts at an odd offset has its sum rotated by one byte
  function automatic logic [15:0] gy_oc_swap(input logic [15:0] sum);
    return {sum[7:0], sum[15:8]};
  endfunction

  // ---- Byte order -----------------------------------------------------------------
  // Header fields are built big-endian, first byte in the top bits, and turned
  // into lane order (first byte in lane 0) on the way out.

  function automatic logic [63:0] gy_lanes64(input logic [63:0] big_endian);
    logic [63:0] lanes;
    for (int i = 0; i < 8; i++) begin
      lanes[8*i+:8] = big_endian[8*(7-i)+:8];
    end
    return lanes;
  endfunction

  function automatic logic [31:0] gy_lanes32(input logic [31:0] big_endian);
    logic [31:0] lanes;
    for (int i = 0; i < 4; i++) begin
      lanes[8*i+:8] = big_endian[8*(3-i)+:8];
    end
    return lanes;
  endfunction

  // ---- Send limit -----------------------------------------------------------------

  // SND.NXT plus len is at or below the limit, modulo 2^32
  function automatic logic gy_fits_limit(input gy_seq_t limit, input gy_seq_t snd_nxt,
                                         input gy_len_t len);
    gy_seq_t room;
    room = limit - snd_nxt - gy_seq_t'(len);
    return !room[GY_SEQ_W-1];
  endfunction

  // ---- Recent commits -------------------------------------------------------------

  typedef struct packed {
    logic       valid;
    gy_sess_t   session;
    gy_seq_t    end_seq;
    logic       vseq_valid;
    gy_vseq_t   vseq_next;
    logic [7:0] age;
  } gy_recent_entry_t;

  // ---- Frame kinds ----------------------------------------------------------------

  function automatic logic gy_txk_new_data(input gy_txk_e kind);
    return (kind == GY_TXK_ORDER) || (kind == GY_TXK_LOGIN) || (kind == GY_TXK_LOGOUT)
        || (kind == GY_TXK_HEARTBEAT);
  endfunction

  function automatic logic gy_txk_session_msg(input gy_txk_e kind);
    return (kind == GY_TXK_SYN) || (kind == GY_TXK_FIN) || (kind == GY_TXK_RST)
        || (kind == GY_TXK_LOGIN) || (kind == GY_TXK_LOGOUT) || (kind == GY_TXK_HEARTBEAT)
        || (kind == GY_TXK_KEEPALIVE) || (kind == GY_TXK_ZWP);
  endfunction

  // Message length of a session message that carries new data, else zero
  function automatic gy_len_t gy_txk_msg_len(input gy_txk_e kind);
    case (kind)
      GY_TXK_LOGIN:     return gy_len_t'(GY_VLEN_LOGIN);
      GY_TXK_LOGOUT:    return gy_len_t'(GY_VLEN_LOGOUT);
      GY_TXK_HEARTBEAT: return gy_len_t'(GY_VLEN_HEARTBEAT);
      default:          return '0;
    endcase
  endfunction

  // Template type byte to order kind
  function automatic logic gy_tpl_type_ok(input logic [7:0] type_byte);
    return (type_byte == GY_VMSG_NEW_ORDER) || (type_byte == GY_VMSG_CANCEL)
        || (type_byte == GY_VMSG_REPLACE);
  endfunction

  function automatic gy_okind_e gy_tpl_okind(input logic [7:0] type_byte);
    case (type_byte)
      GY_VMSG_CANCEL:  return GY_OKIND_CANCEL;
      GY_VMSG_REPLACE: return GY_OKIND_REPLACE;
      default:         return GY_OKIND_NEW;
    endcase
  endfunction

  // Bytes of a message template that the engine overwrites, by offset
  function automatic logic gy_tpl_field_byte(input logic [7:0] type_byte,
                                             input int unsigned offset);
    logic hit;
    hit = (offset >= GY_MOFF_CLID) && (offset < GY_MOFF_CLID + 8);
    if ((type_byte == GY_VMSG_CANCEL) || (type_byte == GY_VMSG_REPLACE)) begin
      hit = hit || ((offset >= GY_MOFF_ORIG) && (offset < GY_MOFF_ORIG + 8));
    end
    if (type_byte == GY_VMSG_NEW_ORDER) begin
      hit = hit || ((offset >= GY_MOFF_NEW_PRICE) && (offset < GY_MOFF_NEW_QTY + 4));
    end
    if (type_byte == GY_VMSG_REPLACE) begin
      hit = hit || ((offset >= GY_MOFF_REPLACE_PRICE) && (offset < GY_MOFF_REPLACE_QTY + 4));
    end
    return hit;
  endfunction

endpackage
