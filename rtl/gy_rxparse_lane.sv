// =============================================================================
// gy_rxparse_lane.sv : header parse and checksums for one receive port
// =============================================================================

module gy_rxparse_lane
  import gy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gy_rx_beat_t mac_rxparse_beat,
    input gy_rx_end_t  mac_rxparse_end,

    output logic            lane_cam_search,
    output logic     [31:0] lane_cam_remote_ip,
    output logic     [31:0] lane_cam_local_ip,
    output logic     [15:0] lane_cam_remote_port,
    output logic     [15:0] lane_cam_local_port,
    input  logic            cam_lane_hit,
    input  gy_sess_t        cam_lane_session,

    output gy_rxp_beat_t   rxparse_tcprx_beat,
    output gy_rx_hdr_t     rxparse_tcprx_hdr,
    output gy_rx_verdict_t rxparse_verdict
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned PosW = 12;
  localparam int unsigned BeatW = PosW - 3;
  localparam int unsigned StoreFirst = 1;
  localparam int unsigned StoreLast = 5;
  localparam int unsigned IpBeat = 3;
  localparam int unsigned PseudoBeat = 4;

  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherArp = 16'h0806;
  localparam logic [7:0] ProtoIcmp = 8'd1;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] TpidHigh = 8'h81;
  localparam logic [7:0] TpidLow = 8'h00;

  // Frame offsets of an untagged frame, IPv4 header without options
  localparam int unsigned OffEther = 12;
  localparam int unsigned OffIp = 14;
  localparam int unsigned OffIpLen = 16;
  localparam int unsigned OffFrag = 20;
  localparam int unsigned OffProto = 23;
  localparam int unsigned OffSrcIp = 26;
  localparam int unsigned OffDstIp = 30;
  localparam int unsigned OffSrcPort = 34;
  localparam int unsigned OffDstPort = 36;
  localparam int unsigned OffSeq = 38;
  localparam int unsigned OffAck = 42;
  localparam int unsigned OffDoff = 46;
  localparam int unsigned OffFlags = 47;
  localparam int unsigned OffWindow = 48;
  localparam int unsigned TcpHdrMin = 20;
  localparam int unsigned FcsBytes = 4;

  typedef logic [StoreLast:StoreFirst][63:0] store_t;
  typedef logic [PosW-1:0] pos_t;
  typedef logic [BeatW-1:0] beat_t;

  // ---- Helpers -----------------------------------------------------------------

  // Byte at wire position pos, in the cycle that beat cur_beat is on the input
  function automatic logic [7:0] pick(input store_t store, input logic [63:0] cur,
                                      input int unsigned pos, input int unsigned cur_beat);
    if ((pos >> 3) == cur_beat) begin
      return cur[8*(pos&7)+:8];
    end
    return store[pos>>3][8*(pos&7)+:8];
  endfunction

  function automatic logic [15:0] pick16(input store_t store, input logic [63:0] cur,
                                         input int unsigned pos, input int unsigned cur_beat);
    return {pick(store, cur, pos, cur_beat), pick(store, cur, pos + 1, cur_beat)};
  endfunction

  function automatic logic [31:0] pick32(input store_t store, input logic [63:0] cur,
                                         input int unsigned pos, input int unsigned cur_beat);
    return {pick16(store, cur, pos, cur_beat), pick16(store, cur, pos + 2, cur_beat)};
  endfunction

  function automatic logic [Lanes-1:0] range_mask(input beat_t beat, input pos_t lo,
                                                  input pos_t hi);
    logic [Lanes-1:0] mask;
    pos_t             pos;
    for (int unsigned i = 0; i < Lanes; i++) begin
      pos     = {beat, 3'(i)};
      mask[i] = (pos >= lo) && (pos < hi);
    end
    return mask;
  endfunction

  // ---- Beat position -----------------------------------------------------------

  gy_rx_beat_t        in;
  beat_t              beat_q;
  beat_t              beat;
  logic               lane4_q;
  logic               lane4;
  logic               vlan_q;
  logic               vlan;
  logic               tpid_now;
  logic        [ 1:0] shift;
  logic        [63:0] data;

  assign in = mac_rxparse_beat;
  assign data = in.data;
  assign beat = in.sof ? '0 : beat_q;
  assign lane4 = in.sof ? in.lane4 : lane4_q;

  // The tag sits in beat 1 lanes 4-5, or beat 2 lanes 0-1 for a lane-4 start
  assign tpid_now = lane4 ? (data[7:0] == TpidHigh && data[15:8] == TpidLow)
                          : (data[39:32] == TpidHigh && data[47:40] == TpidLow);

  always_comb begin
    if (beat == (lane4 ? beat_t'(2) : beat_t'(1))) begin
      vlan = tpid_now;
    end else if (beat > (lane4 ? beat_t'(2) : beat_t'(1))) begin
      vlan = vlan_q;
    end else begin
      vlan = 1'b0;
    end
  end

  // Header fields sit 4 bytes later per lane-4 start and per tag
  assign shift = {1'b0, lane4} + {1'b0, vlan};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      lane4_q <= 1'b0;
      vlan_q  <= 1'b0;
    end else if (in.valid) begin
      beat_q  <= (beat == '1) ? beat : beat + beat_t'(1);
      lane4_q <= lane4;
      vlan_q  <= vlan;
    end
  end

  // ---- Header store --------------------------------------------------------------

  store_t store_q;

  for (genvar b = StoreFirst; b <= StoreLast; b++) begin : g_store
    always_ff @(posedge clk) begin
      if (in.valid && beat == beat_t'(b)) begin
        store_q[b] <= data;
      end
    end
  end

  // ---- IPv4 fields (beat 3) ----------------------------------------------------------

  typedef struct packed {
    logic       ipv4_type;
    logic       arp;
    logic       version4;
    logic [3:0] ihl;
    logic       fragment;
    logic [7:0] proto;
  } ip_fields_t;

  logic       [15:0] ether_type;
  logic       [ 7:0] version_ihl;
  logic       [15:0] ip_total_len;
  logic       [13:0] frag_field;
  logic       [ 7:0] ip_proto;
  ip_fields_t        ip_now;
  ip_fields_t        ip_q;
  logic       [ 5:0] ip_hdr_bytes;
  logic       [16:0] ip_end_full;
  pos_t              ip_end_now;
  pos_t              ip_end_q;
  pos_t              tcp_lo_now;
  pos_t              tcp_lo_q;
  logic       [15:0] tcp_len_now;
  logic       [15:0] tcp_len_q;
  logic              ip_beat;

  always_comb begin
    unique case (shift)
      2'd0: begin
        ether_type   = pick16(store_q, data, OffEther, IpBeat);
        version_ihl  = pick(store_q, data, OffIp, IpBeat);
        ip_total_len = pick16(store_q, data, OffIpLen, IpBeat);
        frag_field   = 14'(pick16(store_q, data, OffFrag, IpBeat));
        ip_proto     = pick(store_q, data, OffProto, IpBeat);
      end
      2'd1: begin
        ether_type   = pick16(store_q, data, OffEther + 4, IpBeat);
        version_ihl  = pick(store_q, data, OffIp + 4, IpBeat);
        ip_total_len = pick16(store_q, data, OffIpLen + 4, IpBeat);
        frag_field   = 14'(pick16(store_q, data, OffFrag + 4, IpBeat));
        ip_proto     = pick(store_q, data, OffProto + 4, IpBeat);
      end
      default: begin
        ether_type   = pick16(store_q, data, OffEther + 8, IpBeat);
        version_ihl  = pick(store_q, data, OffIp + 8, IpBeat);
        ip_total_len = pick16(store_q, data, OffIpLen + 8, IpBeat);
        frag_field   = 14'(pick16(store_q, data, OffFrag + 8, IpBeat));
        ip_proto     = pick(store_q, data, OffProto + 8, IpBeat);
      end
    endcase
  end

  assign ip_now.ipv4_type = (ether_type == EtherIpv4);
  assign ip_now.arp       = (ether_type == EtherArp);
  assign ip_now.version4  = (version_ihl[7:4] == 4'd4);
  assign ip_now.ihl       = version_ihl[3:0];
  assign ip_now.fragment  = frag_field[13] || (frag_field[12:0] != '0);
  assign ip_now.proto     = ip_proto;

  assign ip_hdr_bytes     = {ip_now.ihl, 2'b00};
  assign ip_end_full      = 17'(OffIp) + 17'({shift, 2'b00}) + {1'b0, ip_total_len};
  assign ip_end_now       = (ip_end_full > 17'({PosW{1'b1}})) ? '1 : ip_end_full[PosW-1:0];
  assign tcp_lo_now       = pos_t'(OffIp) + pos_t'({shift, 2'b00}) + pos_t'(ip_hdr_bytes);
  assign tcp_len_now      = ip_total_len - 16'(ip_hdr_bytes);
  assign ip_beat          = in.valid && beat == beat_t'(IpBeat);

  always_ff @(posedge clk) begin
    if (ip_beat) begin
      ip_q      <= ip_now;
      ip_end_q  <= ip_end_now;
      tcp_lo_q  <= tcp_lo_now;
      tcp_len_q <= tcp_len_now;
    end
  end

  // ---- Session key (beat 4, or 5 when shifted) ---------------------------------------

  beat_t key_beat;
  beat_t hdr_beat;

  assign key_beat = (shift == 2'd0) ? beat_t'(4) : beat_t'(5);
  assign hdr_beat = key_beat + beat_t'(1);

  always_comb begin
    unique case (shift)
      2'd0: begin
        lane_cam_remote_ip   = pick32(store_q, data, OffSrcIp, 4);
        lane_cam_local_ip    = pick32(store_q, data, OffDstIp, 4);
        lane_cam_remote_port = pick16(store_q, data, OffSrcPort, 4);
        lane_cam_local_port  = pick16(store_q, data, OffDstPort, 4);
      end
      2'd1: begin
        lane_cam_remote_ip   = pick32(store_q, data, OffSrcIp + 4, 5);
        lane_cam_local_ip    = pick32(store_q, data, OffDstIp + 4, 5);
        lane_cam_remote_port = pick16(store_q, data, OffSrcPort + 4, 5);
        lane_cam_local_port  = pick16(store_q, data, OffDstPort + 4, 5);
      end
      default: begin
        lane_cam_remote_ip   = pick32(store_q, data, OffSrcIp + 8, 5);
        lane_cam_local_ip    = pick32(store_q, data, OffDstIp + 8, 5);
        lane_cam_remote_port = pick16(store_q, data, OffSrcPort + 8, 5);
        lane_cam_local_port  = pick16(store_q, data, OffDstPort + 8, 5);
      end
    endcase
  end

  assign lane_cam_search = in.valid && (beat == key_beat);

  // ---- Checksums --------------------------------------------------------------------
  // The TCP sum takes the IP addresses as they pass, and the protocol and TCP
  // length at beat 4.

  logic [Lanes-1:0] ip_mask;
  logic [Lanes-1:0] tcp_mask;
  pos_t             ip_lo;
  pos_t             ip_hi;
  pos_t             addr_lo;
  logic [     15:0] pseudo_len;
  logic [     15:0] pseudo_proto;
  logic             csum_ip_ok;
  logic             csum_tcp_ok;
  logic             ip_known;

  assign ip_known = beat > beat_t'(IpBeat);
  assign ip_lo = pos_t'(OffIp) + pos_t'({shift, 2'b00});
  assign ip_hi = ip_known ? tcp_lo_q : ip_lo + pos_t'(TcpHdrMin);
  assign addr_lo = pos_t'(OffSrcIp) + pos_t'({shift, 2'b00});

  assign ip_mask = in.keep & range_mask(beat, ip_lo, ip_hi);
  assign tcp_mask = in.keep & (range_mask(
      beat, addr_lo, addr_lo + pos_t'(8)
  ) | (ip_known ? range_mask(
      beat, tcp_lo_q, ip_end_q
  ) : '0));

  assign pseudo_len = (beat == beat_t'(PseudoBeat)) ? tcp_len_q : '0;
  assign pseudo_proto = (beat == beat_t'(PseudoBeat)) ? {8'h00, ProtoTcp} : '0;

  gy_rxparse_csum u_csum (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (in.valid),
      .beat_sof    (in.sof),
      .beat_data   (data),
      .ip_mask     (ip_mask),
      .tcp_mask    (tcp_mask),
      .pseudo_len  (pseudo_len),
      .pseudo_proto(pseudo_proto),
      .csum_ip_ok  (csum_ip_ok),
      .csum_tcp_ok (csum_tcp_ok)
  );

  // ---- TCP header (beat 5, or 6 when shifted) -------------------------------------------

  logic     [31:0] seg_seq;
  logic     [31:0] seg_ack;
  logic     [ 3:0] seg_doff;
  logic     [ 7:0] seg_flags;
  logic     [15:0] seg_window;
  logic     [ 5:0] tcp_hdr_bytes;
  logic     [15:0] pay_len_full;
  pos_t            pay_start_now;
  gy_host_e        host_now;
  logic            tcp_len_ok_now;
  logic            deliver_now;
  logic            hdr_done_q;
  logic            hdr_done;
  logic            hdr_fire;
  logic            hdr_full;

  always_comb begin
    unique case (shift)
      2'd0: begin
        seg_seq   = pick32(store_q, data, OffSeq, 5);
        seg_ack   = pick32(store_q, data, OffAck, 5);
        seg_doff  = 4'(pick(store_q, data, OffDoff, 5) >> 4);
        seg_flags = pick(store_q, data, OffFlags, 5);
      end
      2'd1: begin
        seg_seq   = pick32(store_q, data, OffSeq + 4, 6);
        seg_ack   = pick32(store_q, data, OffAck + 4, 6);
        seg_doff  = 4'(pick(store_q, data, OffDoff + 4, 6) >> 4);
        seg_flags = pick(store_q, data, OffFlags + 4, 6);
      end
      default: begin
        seg_seq   = pick32(store_q, data, OffSeq + 8, 6);
        seg_ack   = pick32(store_q, data, OffAck + 8, 6);
        seg_doff  = 4'(pick(store_q, data, OffDoff + 8, 6) >> 4);
        seg_flags = pick(store_q, data, OffFlags + 8, 6);
      end
    endcase
  end

  // PSH, URG and ECN flags are not used
  logic unused_seg_flags;

  assign unused_seg_flags = ^{seg_flags[7:5], seg_flags[3]};

  assign tcp_hdr_bytes = {seg_doff, 2'b00};
  assign pay_len_full = tcp_len_q - 16'(tcp_hdr_bytes);
  assign pay_start_now = tcp_lo_q + pos_t'(tcp_hdr_bytes);
  assign tcp_len_ok_now = (seg_doff >= 4'd5) && (tcp_len_q >= 16'(tcp_hdr_bytes));

  always_comb begin
    if (!ip_q.ipv4_type) begin
      host_now = ip_q.arp ? GY_HOST_ARP : GY_HOST_OTHER;
    end else if (!ip_q.version4 || ip_q.ihl < 4'd5) begin
      host_now = GY_HOST_OTHER;
    end else if (ip_q.fragment) begin
      host_now = GY_HOST_FRAGMENT;
    end else if (ip_q.ihl != 4'd5) begin
      host_now = GY_HOST_IP_OPTIONS;
    end else if (ip_q.proto == ProtoIcmp) begin
      host_now = GY_HOST_ICMP;
    end else if (ip_q.proto != ProtoTcp) begin
      host_now = GY_HOST_NON_TCP;
    end else if (!cam_lane_hit) begin
      host_now = GY_HOST_UNMATCHED;
    end else begin
      host_now = GY_HOST_NONE;
    end
  end

  // The IP header of an untagged lane-0 frame ends in beat 4, so its sum is
  // complete in the accumulator by beat 5 and gates the first payload beat.
  assign deliver_now = (host_now == GY_HOST_NONE) && csum_ip_ok && tcp_len_ok_now;

  // One header pulse per frame, early at the end of a frame too short to
  // reach the TCP flags
  assign hdr_done = in.sof ? 1'b0 : hdr_done_q;
  assign hdr_full = in.valid && !hdr_done && (beat == hdr_beat);
  assign hdr_fire = in.valid && !hdr_done && ((beat == hdr_beat) || in.eof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_done_q <= 1'b0;
    end else if (in.valid) begin
      hdr_done_q <= hdr_done || hdr_fire;
    end
  end

  // ---- Header output ----------------------------------------------------------------------

  logic                       hdr_valid_q;
  logic                       hdr_hit_q;
  gy_sess_t                   hdr_session_q;
  logic                       hdr_vlan_q;
  logic     [            3:0] hdr_flags_q;
  logic     [           31:0] hdr_seq_q;
  logic     [           31:0] hdr_ack_q;
  logic     [           15:0] hdr_window_q;
  gy_len_t                    hdr_pay_len_q;
  gy_host_e                   hdr_host_q;
  logic                       tcp_len_ok_q;
  logic                       tcp_class_q;
  logic                       ipv4_q;
  logic                       window_beat;
  logic                       opt_mss_valid;
  logic     [           15:0] opt_mss;
  logic                       opt_wscale_valid;
  logic     [GY_WSCALE_W-1:0] opt_wscale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
    end else begin
      hdr_valid_q <= hdr_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      hdr_hit_q <= hdr_full && (host_now == GY_HOST_NONE);
      hdr_session_q <= cam_lane_session;
      hdr_vlan_q <= vlan;
      hdr_flags_q <= hdr_full ? {seg_flags[4], seg_flags[2:0]} : '0;
      hdr_seq_q <= seg_seq;
      hdr_ack_q <= seg_ack;
      hdr_pay_len_q <= (!hdr_full || !tcp_len_ok_now) ? '0 :
                       (pay_len_full > 16'({GY_LEN_W{1'b1}})) ? '1 :
                       pay_len_full[GY_LEN_W-1:0];
      hdr_host_q <= hdr_full ? host_now : GY_HOST_OTHER;
      tcp_len_ok_q <= hdr_full && tcp_len_ok_now;
      tcp_class_q <= hdr_full && ((host_now == GY_HOST_NONE) || (host_now == GY_HOST_UNMATCHED));
      ipv4_q <= hdr_full && ip_q.ipv4_type && ip_q.version4 && (ip_q.ihl >= 4'd5);
    end
  end

  // The window arrives one beat after the header pulse unless exactly one
  // of lane 4 and tag is present
  assign window_beat = in.valid && hdr_done && (beat == ((shift == 2'd2) ? beat_t'(7) : beat_t'(6)));

  always_comb begin
    unique case (shift)
      2'd0:    seg_window = pick16(store_q, data, OffWindow, 6);
      2'd1:    seg_window = pick16(store_q, data, OffWindow + 4, 6);
      default: seg_window = pick16(store_q, data, OffWindow + 8, 7);
    endcase
  end

  always_ff @(posedge clk) begin
    if (window_beat || (hdr_full && shift == 2'd1)) begin
      hdr_window_q <= seg_window;
    end
  end

  assign rxparse_tcprx_hdr.valid        = hdr_valid_q;
  assign rxparse_tcprx_hdr.hit          = hdr_hit_q;
  assign rxparse_tcprx_hdr.session      = hdr_session_q;
  assign rxparse_tcprx_hdr.vlan         = hdr_vlan_q;
  assign rxparse_tcprx_hdr.syn          = hdr_flags_q[1];
  assign rxparse_tcprx_hdr.ack          = hdr_flags_q[3];
  assign rxparse_tcprx_hdr.fin          = hdr_flags_q[0];
  assign rxparse_tcprx_hdr.rst          = hdr_flags_q[2];
  assign rxparse_tcprx_hdr.seq          = hdr_seq_q;
  assign rxparse_tcprx_hdr.ack_num      = hdr_ack_q;
  assign rxparse_tcprx_hdr.window       = hdr_window_q;
  assign rxparse_tcprx_hdr.pay_len      = hdr_pay_len_q;
  assign rxparse_tcprx_hdr.mss_valid    = opt_mss_valid;
  assign rxparse_tcprx_hdr.mss          = opt_mss;
  assign rxparse_tcprx_hdr.wscale_valid = opt_wscale_valid;
  assign rxparse_tcprx_hdr.wscale       = opt_wscale;
  assign rxparse_tcprx_hdr.host         = hdr_host_q;

  // ---- TCP options ------------------------------------------------------------------------

  gy_rxparse_opt u_opt (
      .clk             (clk),
      .rst_n           (rst_n),
      .arm             (hdr_fire),
      .arm_options     (hdr_full && tcp_len_ok_now && (seg_doff > 4'd5)),
      .arm_start       (tcp_lo_q + pos_t'(TcpHdrMin)),
      .arm_end         (pay_start_now),
      .beat_valid      (in.valid),
      .beat_index      (beat),
      .beat_data       (data),
      .opt_mss_valid   (opt_mss_valid),
      .opt_mss         (opt_mss),
      .opt_wscale_valid(opt_wscale_valid),
      .opt_wscale      (opt_wscale)
  );

  // ---- Payload lanes ------------------------------------------------------------------------

  logic             deliver_q;
  logic             deliver;
  pos_t             pay_start_q;
  logic             pay_started_q;
  logic             pay_started;
  logic             pay_closed_q;
  logic             pay_closed;
  logic [Lanes-1:0] pay_keep;
  logic             pay_first;
  logic             pay_last;
  logic             pay_ends_here;
  logic [   PosW:0] beat_next_pos;

  assign deliver = in.sof ? 1'b0 : deliver_q;
  assign pay_started = in.sof ? 1'b0 : pay_started_q;
  assign pay_closed = in.sof ? 1'b0 : pay_closed_q;

  assign pay_keep = (deliver && !pay_closed) ? (in.keep & range_mask(
      beat, pay_start_q, ip_end_q
  )) : '0;
  assign beat_next_pos = {1'b0, beat, 3'b000} + (PosW + 1)'(Lanes);
  assign pay_ends_here = {1'b0, ip_end_q} <= beat_next_pos;
  assign pay_first = (pay_keep != '0) && !pay_started;
  assign pay_last      = deliver && !pay_closed
                      && (((pay_keep != '0) && pay_ends_here)
                          || (in.eof && (pay_started || (pay_keep != '0))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_q     <= 1'b0;
      pay_started_q <= 1'b0;
      pay_closed_q  <= 1'b0;
    end else if (in.valid) begin
      deliver_q     <= hdr_full ? deliver_now : deliver;
      pay_started_q <= pay_started || pay_first;
      pay_closed_q  <= pay_closed || pay_last;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_full) begin
      pay_start_q <= pay_start_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxparse_tcprx_beat.valid     <= 1'b0;
      rxparse_tcprx_beat.sof       <= 1'b0;
      rxparse_tcprx_beat.eof       <= 1'b0;
      rxparse_tcprx_beat.pay_first <= 1'b0;
      rxparse_tcprx_beat.pay_last  <= 1'b0;
      rxparse_tcprx_beat.pay_keep  <= '0;
    end else begin
      rxparse_tcprx_beat.valid     <= in.valid;
      rxparse_tcprx_beat.sof       <= in.valid && in.sof;
      rxparse_tcprx_beat.eof       <= in.valid && in.eof;
      rxparse_tcprx_beat.pay_first <= in.valid && pay_first;
      rxparse_tcprx_beat.pay_last  <= in.valid && pay_last;
      rxparse_tcprx_beat.pay_keep  <= in.valid ? pay_keep : '0;
    end
  end

  logic [63:0] out_data_q;

  always_ff @(posedge clk) begin
    if (in.valid) begin
      out_data_q <= data;
    end
  end

  assign rxparse_tcprx_beat.data = out_data_q;

  // ---- Frame length (terminate beat) ----------------------------------------------------------

  logic       frame_end;
  logic [3:0] end_lanes;
  pos_t       frame_end_pos;
  logic       len_ok_q;
  logic       frame_end_q;

  assign frame_end = in.valid && in.eof;

  always_comb begin
    end_lanes = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (in.keep[i]) begin
        end_lanes = 4'(i + 1);
      end
    end
  end

  assign frame_end_pos = {beat, 3'b000} + pos_t'(end_lanes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end_q <= 1'b0;
    end else begin
      frame_end_q <= frame_end;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      len_ok_q <= hdr_done && tcp_len_ok_q
               && ({1'b0, ip_end_q} + (PosW + 1)'(FcsBytes) <= {1'b0, frame_end_pos});
    end
  end

  // ---- Verdict (cycle t+3) ---------------------------------------------------------------------

  logic ip_ok_final;
  logic tcp_ok_final;

  assign ip_ok_final  = csum_ip_ok;
  assign tcp_ok_final = csum_tcp_ok;

  logic           verdict_valid_q;
  gy_rx_verdict_t verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= frame_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end_q) begin
      verdict_q.valid <= 1'b1;
      verdict_q.good         <= mac_rxparse_end.valid && mac_rxparse_end.good && len_ok_q
                             && (hdr_host_q == GY_HOST_NONE) && hdr_hit_q
                             && ip_ok_final && tcp_ok_final;
      verdict_q.hit <= hdr_hit_q;
      verdict_q.session <= hdr_session_q;
      verdict_q.drop <= mac_rxparse_end.valid ? mac_rxparse_end.drop : GY_RXDROP_ERROR;
      verdict_q.ip_csum_bad <= ipv4_q && !ip_ok_final;
      verdict_q.tcp_csum_bad <= tcp_class_q && len_ok_q && !tcp_ok_final;
      verdict_q.host <= hdr_host_q;
    end
  end

  always_comb begin
    rxparse_verdict       = verdict_q;
    rxparse_verdict.valid = verdict_valid_q;
  end

endmodule
