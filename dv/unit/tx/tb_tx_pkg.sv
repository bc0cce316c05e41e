// =============================================================================
// tb_tx_pkg.sv : Reference frame checks for the transmit unit tests
// =============================================================================

// The testbench drives and samples with blocking assignments at clock edges,
// passes loop indices as int and keeps whole structures it reads in part.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package tb_tx_pkg;

  typedef byte unsigned bytes_t[$];

  // ---- Venue and frame constants ---------------------------------------------------
  // Typed in from the interface specification, section "Venue protocol"

  localparam byte unsigned TypeNew = 8'h4E;
  localparam byte unsigned TypeCancel = 8'h58;
  localparam byte unsigned TypeReplace = 8'h52;

  // ---- CRC-32 of IEEE 802.3 --------------------------------------------------------

  function automatic bit [31:0] crc32(input bytes_t data, input int count);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // ---- Internet checksum -----------------------------------------------------------
  // Plain 32-bit accumulation of big-endian words, folded at the end

  function automatic bit [31:0] sum_bytes(input bytes_t data, input int first, input int count);
    bit [31:0] sum;
    sum = 0;
    for (int i = 0; i < count; i += 2) begin
      bit [15:0] word;
      word = {data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00};
      sum  = sum + 32'(word);
    end
    return sum;
  endfunction

  function automatic bit [15:0] fold(input bit [31:0] sum);
    bit [31:0] value;
    value = sum;
    while (value[31:16] != 0) begin
      value = 32'(value[15:0]) + 32'(value[31:16]);
    end
    return value[15:0];
  endfunction

  // ---- Parsed frame -----------------------------------------------------------------

  typedef struct {
    bit        ok;
    string     error;
    bit        vlan;
    bit [15:0] tci;
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    bit [7:0]  tos;
    bit [7:0]  ttl;
    bit [15:0] ip_len;
    bit [31:0] src_ip;
    bit [31:0] dst_ip;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit [31:0] seq;
    bit [31:0] ack;
    bit [7:0]  offset;
    bit [7:0]  flags;
    bit [15:0] window;
    bit [15:0] mss;
    bit [7:0]  wscale;
    bit        has_opts;
    bytes_t    payload;
  } frame_t;

  // Checks FCS, IP header checksum and TCP checksum of a captured frame
  // (destination address through FCS) and extracts its fields.
  function automatic frame_t parse_frame(input bytes_t raw);
    frame_t        f;
    int            n;
    int            ip;
    int            tcp;
    int            tcp_len;
    int            hdr_len;
    bit     [31:0] fcs;
    bit     [31:0] sum;
    f.ok    = 1'b0;
    f.error = "";
    n       = raw.size();
    if (n < 64) begin
      f.error = $sformatf("frame of %0d bytes", n);
      return f;
    end
    fcs = {raw[n-1], raw[n-2], raw[n-3], raw[n-4]};
    if (fcs != crc32(raw, n - 4)) begin
      f.error = $sformatf("FCS %08h, expected %08h", fcs, crc32(raw, n - 4));
      return f;
    end
    f.dst_mac = {raw[0], raw[1], raw[2], raw[3], raw[4], raw[5]};
    f.src_mac = {raw[6], raw[7], raw[8], raw[9], raw[10], raw[11]};
    f.vlan    = ({raw[12], raw[13]} == 16'h8100);
    ip        = f.vlan ? 18 : 14;
    if (f.vlan) begin
      f.tci = {raw[14], raw[15]};
    end
    if ({raw[ip-2], raw[ip-1]} != 16'h0800 || raw[ip] != 8'h45 || raw[ip+9] != 8'h06) begin
      f.error = "not IPv4 TCP without options";
      return f;
    end
    f.tos    = raw[ip+1];
    f.ip_len = {raw[ip+2], raw[ip+3]};
    f.ttl    = raw[ip+8];
    f.src_ip = {raw[ip+12], raw[ip+13], raw[ip+14], raw[ip+15]};
    f.dst_ip = {raw[ip+16], raw[ip+17], raw[ip+18], raw[ip+19]};
    if ({raw[ip+6], raw[ip+7]} != 16'h4000) begin
      f.error = "IP flags not DF";
      return f;
    end
    if (fold(sum_bytes(raw, ip, 20)) != 16'hFFFF) begin
      f.error = $sformatf("IP checksum %04h bad", {raw[ip+10], raw[ip+11]});
      return f;
    end
    if (ip + int'(f.ip_len) > n - 4) begin
      f.error = "IP length past the frame";
      return f;
    end
    tcp     = ip + 20;
    tcp_len = int'(f.ip_len) - 20;
    sum     = sum_bytes(raw, ip + 12, 8) + 32'h6 + 32'(tcp_len) + sum_bytes(raw, tcp, tcp_len);
    if (fold(sum) != 16'hFFFF) begin
      f.error = $sformatf("TCP checksum %04h bad, folded sum %04h", {raw[tcp+16], raw[tcp+17]},
                          fold(sum));
      return f;
    end
    f.src_port = {raw[tcp], raw[tcp+1]};
    f.dst_port = {raw[tcp+2], raw[tcp+3]};
    f.seq      = {raw[tcp+4], raw[tcp+5], raw[tcp+6], raw[tcp+7]};
    f.ack      = {raw[tcp+8], raw[tcp+9], raw[tcp+10], raw[tcp+11]};
    f.offset   = raw[tcp+12];
    f.flags    = raw[tcp+13];
    f.window   = {raw[tcp+14], raw[tcp+15]};
    hdr_len    = 4 * int'(f.offset[7:4]);
    f.has_opts = (hdr_len > 20);
    if (hdr_len == 28) begin
      if (raw[tcp+20] != 8'h02 || raw[tcp+21] != 8'h04 || raw[tcp+24] != 8'h01
          || raw[tcp+25] != 8'h03 || raw[tcp+26] != 8'h03) begin
        f.error = "SYN options malformed";
        return f;
      end
      f.mss    = {raw[tcp+22], raw[tcp+23]};
      f.wscale = raw[tcp+27];
    end
    for (int i = tcp + hdr_len; i < ip + int'(f.ip_len); i++) begin
      f.payload.push_back(raw[i]);
    end
    f.ok = 1'b1;
    return f;
  endfunction

  // ---- Expected order message ------------------------------------------------------

  function automatic void put_be(inout bytes_t msg, input int at, input bit [63:0] value,
                                 input int width);
    for (int i = 0; i < width; i++) begin
      msg[at+i] = value[8*(width-1-i)+:8];
    end
  endfunction

  function automatic bytes_t order_message(input bytes_t tpl, input bit [63:0] clid,
                                           input bit [63:0] orig, input bit [63:0] price,
                                           input bit [31:0] qty);
    bytes_t msg;
    msg = tpl;
    put_be(msg, 3, clid, 8);
    case (tpl[2])
      TypeNew: begin
        put_be(msg, 29, price, 8);
        put_be(msg, 37, 64'(qty), 4);
      end
      TypeCancel: put_be(msg, 11, orig, 8);
      TypeReplace: begin
        put_be(msg, 11, orig, 8);
        put_be(msg, 19, price, 8);
        put_be(msg, 27, 64'(qty), 4);
      end
      default: begin
      end
    endcase
    return msg;
  endfunction

  function automatic string bytes_str(input bytes_t data);
    string text;
    text = "";
    foreach (data[i]) begin
      text = {text, $sformatf("%02h", data[i])};
    end
    return text;
  endfunction

endpackage
