// =============================================================================
// gy_mac_rx.sv : XGMII receive, CRC check and frame drop
// =============================================================================

module gy_mac_rx
  import gy_pkg::*;
  import gy_crc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    input logic [63:0] xgmii_rx_data,
    input logic [ 7:0] xgmii_rx_ctrl,

    output gy_rx_beat_t mac_rxparse_beat,
    output gy_rx_end_t  mac_rxparse_end,
    output logic        mac_time_rx_start,
    output logic        mac_time_rx_lane4,
    output logic        mac_csr_rx_good,
    output logic        mac_csr_rx_drop_valid,
    output gy_rxdrop_e  mac_csr_rx_drop
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned LenW = GY_LEN_W;
  localparam int unsigned MinFrame = 64;
  localparam int unsigned MaxUntagged = 1518;
  localparam int unsigned MaxTagged = 1522;
  localparam logic [7:0] TpidHigh = 8'h81;
  localparam logic [7:0] TpidLow = 8'h00;

  localparam gy_crc_matrix_t CrcBeat = gy_crc_matrix(GY_BEAT_BYTES);

  typedef logic [Lanes-1:0][GY_CRC_W-1:0] residue_table_t;

  function automatic residue_table_t residue_table();
    residue_table_t table_value;
    for (int unsigned k = 0; k < Lanes; k++) begin
      table_value[k] = gy_crc_residue(k);
    end
    return table_value;
  endfunction

  localparam residue_table_t CrcResidue = residue_table();

  // ---- Lane decode (cycle c) -------------------------------------------------

  logic [Lanes-1:0][7:0] rx_byte;
  logic [Lanes-1:0]      is_term;
  logic [Lanes-1:0]      is_error;
  logic [Lanes-1:0]      is_pre;
  logic                  start_lane0;
  logic                  start_lane4;
  logic                  sfd_lane3;
  logic                  sfd_lane7;

  assign rx_byte = xgmii_rx_data;

  for (genvar i = 0; i < Lanes; i++) begin : g_decode
    assign is_term[i]  = xgmii_rx_ctrl[i] && (rx_byte[i] == GY_XGMII_TERM);
    assign is_error[i] = xgmii_rx_ctrl[i] && (rx_byte[i] == GY_XGMII_ERROR);
    assign is_pre[i]   = !xgmii_rx_ctrl[i] && (rx_byte[i] == GY_PREAMBLE);
  end

  assign start_lane0 = xgmii_rx_ctrl[0] && (rx_byte[0] == GY_XGMII_START);
  assign start_lane4 = xgmii_rx_ctrl[4] && (rx_byte[4] == GY_XGMII_START);
  assign sfd_lane3   = !xgmii_rx_ctrl[3] && (rx_byte[3] == GY_SFD);
  assign sfd_lane7   = !xgmii_rx_ctrl[7] && (rx_byte[7] == GY_SFD);

  // Frame state: pend_q marks the beat after a start, which is the sof beat
  logic             pend_q;
  logic             body_q;
  logic             lane4_q;
  logic             discard_q;
  logic             pre_error_q;

  logic             in_frame;
  logic [Lanes-1:0] frame_lane;
  logic [Lanes-1:0] stop_lane;
  logic [Lanes-1:0] stop_seen;
  logic [Lanes-1:0] keep;
  logic             stop_found;
  logic [      2:0] stop_index;
  logic             stop_is_term;
  logic             lane_error;
  logic             sof4_pre_ok;
  logic             start0;
  logic             start4;
  logic             start_pre_ok;
  logic [      3:0] keep_count;

  assign in_frame     = pend_q || body_q;

  // The first four lanes of a lane-4 sof beat carry preamble and SFD
  assign frame_lane   = !in_frame ? '0 : (pend_q && lane4_q) ? 8'hF0 : 8'hFF;

  // Any control character but /E/ ends the frame, /T/ normally
  assign stop_lane    = frame_lane & xgmii_rx_ctrl & ~is_error;

  assign stop_seen[0] = stop_lane[0];

  for (genvar i = 1; i < Lanes; i++) begin : g_stop_seen
    assign stop_seen[i] = stop_seen[i-1] || stop_lane[i];
  end

  assign keep       = frame_lane & ~stop_seen;
  assign stop_found = stop_seen[Lanes-1];

  always_comb begin
    stop_index = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (stop_lane[i]) begin
        stop_index = 3'(i);
      end
    end
  end

  assign stop_is_term = |(stop_lane & is_term & ~(stop_seen << 1));
  assign sof4_pre_ok = is_pre[0] && is_pre[1] && is_pre[2] && sfd_lane3;
  assign lane_error   = |(keep & is_error)
                     || (stop_found && !stop_is_term)
                     || (pend_q && lane4_q && !sof4_pre_ok);

  always_comb begin
    keep_count = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      keep_count = keep_count + 4'(keep[i]);
    end
  end

  // A start may share its beat with the end of the frame before it
  assign start0 = start_lane0 && (!in_frame || (stop_found && stop_index == 3'd0));
  assign start4 = start_lane4 && !start0 && (!in_frame || (stop_found && stop_index <= 3'd4));

  assign start_pre_ok = start4 ? (is_pre[5] && is_pre[6] && is_pre[7])
                               : (is_pre[1] && is_pre[2] && is_pre[3] && is_pre[4]
                                  && is_pre[5] && is_pre[6] && sfd_lane7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      body_q      <= 1'b0;
      lane4_q     <= 1'b0;
      discard_q   <= 1'b0;
      pre_error_q <= 1'b0;
    end else if (start0 || start4) begin
      pend_q      <= 1'b1;
      body_q      <= 1'b0;
      lane4_q     <= start4;
      discard_q   <= !top_ready;
      pre_error_q <= !start_pre_ok;
    end else if (in_frame) begin
      pend_q <= 1'b0;
      body_q <= !stop_found;
    end
  end

  // ---- Stage 1 register (cycle c+1) ------------------------------------------

  logic               emit;
  gy_rx_beat_t        beat_q;
  logic        [63:0] beat_data_q;
  logic               beat_error_q;
  logic        [ 2:0] stop_index_q;
  logic        [ 3:0] keep_count_q;

  assign emit = in_frame && !discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q.valid <= 1'b0;
      beat_q.sof   <= 1'b0;
      beat_q.eof   <= 1'b0;
      beat_q.lane4 <= 1'b0;
      beat_q.keep  <= '0;
    end else begin
      beat_q.valid <= emit;
      beat_q.sof   <= emit && pend_q;
      beat_q.eof   <= emit && stop_found;
      beat_q.lane4 <= emit && lane4_q;
      beat_q.keep  <= emit ? keep : '0;
    end
  end

  assign beat_q.data = beat_data_q;

  always_ff @(posedge clk) begin
    if (emit) begin
      beat_data_q  <= xgmii_rx_data;
      beat_error_q <= lane_error || (pend_q && pre_error_q);
      stop_index_q <= stop_index;
      keep_count_q <= keep_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_time_rx_start <= 1'b0;
      mac_time_rx_lane4 <= 1'b0;
    end else begin
      mac_time_rx_start <= (start0 || start4) && top_ready;
      mac_time_rx_lane4 <= start4 && top_ready;
    end
  end

  assign mac_rxparse_beat = beat_q;

  // ---- Receive CRC -----------------------------------------------------------
  // A lane-4 frame begins with four bytes from the preset register. Those
  // bytes absorb the whole register, so the preset is folded into the data
  // and the update starts from zero. The last beat is zero-padded after its
  // final byte, so a good frame leaves one of eight fixed residues.

  logic [ GY_CRC_W-1:0] crc_q;
  logic [ GY_CRC_W-1:0] crc_state;
  logic [GY_BEAT_W-1:0] crc_data;
  logic [ GY_CRC_W-1:0] crc_next;
  logic [GY_BEAT_W-1:0] keep_mask;
  logic                 fcs_ok;

  for (genvar i = 0; i < Lanes; i++) begin : g_keep_mask
    assign keep_mask[8*i+:8] = {8{beat_q.keep[i]}};
  end

  always_comb begin
    crc_state = crc_q;
    crc_data  = beat_q.data & keep_mask;
    if (beat_q.sof) begin
      if (beat_q.lane4) begin
        crc_state = '0;
        crc_data  = crc_data ^ {GY_CRC_PRESET, 32'h0};
      end else begin
        crc_state = GY_CRC_PRESET;
      end
    end
  end

  assign crc_next = gy_crc_apply(CrcBeat, crc_state, crc_data);
  assign fcs_ok   = (crc_next == CrcResidue[stop_index_q]);

  always_ff @(posedge clk) begin
    if (beat_q.valid) begin
      crc_q <= crc_next;
    end
  end

  // ---- Length, tag and errors --------------------------------------------------

  logic [LenW-1:0] len_q;
  logic [LenW-1:0] len_base;
  logic [  LenW:0] len_sum;
  logic [LenW-1:0] len_total;
  logic [     1:0] beat_index_q;
  logic [     1:0] beat_index;
  logic            vlan_q;
  logic            vlan_base;
  logic            tag_now;
  logic            vlan_now;
  logic            error_q;
  logic            error_now;

  assign beat_index = beat_q.sof ? 2'd0 : beat_index_q;
  assign len_base = beat_q.sof ? '0 : len_q;
  assign vlan_base = beat_q.sof ? 1'b0 : vlan_q;
  assign len_sum = {1'b0, len_base} + (LenW + 1)'(keep_count_q);
  assign len_total = len_sum[LenW] ? '1 : len_sum[LenW-1:0];

  // Ethertype bytes 12 and 13 sit in beat 1 lanes 4-5, or beat 2 lanes 0-1
  assign tag_now = beat_q.lane4
                 ? (beat_index == 2'd2 && beat_q.data[7:0] == TpidHigh
                    && beat_q.data[15:8] == TpidLow)
                 : (beat_index == 2'd1 && beat_q.data[39:32] == TpidHigh
                    && beat_q.data[47:40] == TpidLow);
  assign vlan_now = vlan_base || tag_now;
  assign error_now = (!beat_q.sof && error_q) || beat_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_q        <= '0;
      beat_index_q <= '0;
      vlan_q       <= 1'b0;
      error_q      <= 1'b0;
    end else if (beat_q.valid) begin
      len_q        <= len_total;
      beat_index_q <= (beat_index == 2'd3) ? beat_index : beat_index + 2'd1;
      vlan_q       <= vlan_now;
      error_q      <= error_now;
    end
  end

  // ---- Frame verdict (cycle t+2) ----------------------------------------------

  logic       runt;
  logic       oversize;
  gy_rxdrop_e drop;

  assign runt     = len_total < LenW'(MinFrame);
  assign oversize = len_total > (vlan_now ? LenW'(MaxTagged) : LenW'(MaxUntagged));

  // One cause per frame, error characters first
  always_comb begin
    if (error_now) begin
      drop = GY_RXDROP_ERROR;
    end else if (runt) begin
      drop = GY_RXDROP_RUNT;
    end else if (oversize) begin
      drop = GY_RXDROP_OVERSIZE;
    end else if (!fcs_ok) begin
      drop = GY_RXDROP_FCS;
    end else begin
      drop = GY_RXDROP_NONE;
    end
  end

  logic frame_end;

  assign frame_end = beat_q.valid && beat_q.eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_rxparse_end       <= '0;
      mac_csr_rx_good       <= 1'b0;
      mac_csr_rx_drop_valid <= 1'b0;
      mac_csr_rx_drop       <= GY_RXDROP_NONE;
    end else begin
      mac_rxparse_end.valid <= frame_end;
      mac_rxparse_end.good  <= frame_end && (drop == GY_RXDROP_NONE);
      mac_rxparse_end.drop  <= frame_end ? drop : GY_RXDROP_NONE;
      mac_csr_rx_good       <= frame_end && (drop == GY_RXDROP_NONE);
      mac_csr_rx_drop_valid <= frame_end && (drop != GY_RXDROP_NONE);
      mac_csr_rx_drop       <= frame_end ? drop : GY_RXDROP_NONE;
    end
  end

endmodule
