// =============================================================================
// gy_mac_tx.sv : XGMII transmit, FCS insertion and deficit idle count
// =============================================================================

module gy_mac_tx
  import gy_pkg::*;
  import gy_crc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    input  logic        txspec_mac_start,
    input  gy_tx_beat_t txspec_mac_beat,
    output logic        mac_txspec_ready,
    output logic        mac_txspec_lane4,

    output logic [63:0] xgmii_tx_data,
    output logic [ 7:0] xgmii_tx_ctrl,
    output logic        mac_time_tx_start,
    output logic        mac_time_tx_lane4,
    output logic        mac_csr_tx_frame,
    output logic        mac_csr_tx_killed
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned Half = 4;
  localparam int unsigned MinBody = 60;
  localparam int unsigned GapNominal = 12;
  localparam int unsigned GapMin = 9;
  localparam int unsigned GapW = 5;
  localparam int unsigned GapMax = 16;
  localparam int unsigned RelW = 8;
  localparam int unsigned PadBeats = MinBody / Lanes;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseData,
    PhaseTail
  } phase_e;

  // Stream position of the first FCS byte, relative to lane 0 of this beat
  typedef logic signed [RelW-1:0] rel_t;

  typedef logic [Lanes:0][GY_CRC_W-1:0][GY_CRC_IN_W-1:0] advance_table_t;

  function automatic advance_table_t advance_table();
    advance_table_t table_value;
    for (int unsigned m = 0; m <= Lanes; m++) begin
      table_value[m] = gy_crc_matrix(m);
    end
    return table_value;
  endfunction

  localparam gy_crc_matrix_t CrcBeat = gy_crc_matrix(GY_BEAT_BYTES);
  localparam advance_table_t CrcAdvance = advance_table();

  // ---- State -----------------------------------------------------------------

  phase_e                     phase_q;
  logic                       lane4_q;
  logic   [         3:0]      beat_count_q;
  rel_t                       rel_q;
  logic   [GY_CRC_W-1:0]      crc_q;
  logic   [GY_CRC_W-1:0]      fcs_q;
  logic                       kill_q;
  logic   [    Half-1:0][7:0] hold_data_q;
  logic   [    Half-1:0]      hold_ctrl_q;
  logic   [    Half-1:0]      hold_fcs_q;
  logic   [    Half-1:0]      hold_term_q;
  logic   [    GapW-1:0]      since_term_q;
  logic   [         1:0]      deficit_q;
  logic                       busy_q;
  logic                       ready_q;
  logic                       ready_lane4_q;

  logic                       start;
  logic                       unused_beat_sof;

  assign start           = txspec_mac_start && ready_q;
  assign unused_beat_sof = txspec_mac_beat.sof;

  // ---- Frame body --------------------------------------------------------------
  // A missing beat in the data phase is an underrun. It ends the frame with no
  // further bytes and kills it.

  logic       data_phase;
  logic       underrun;
  logic       last_data;
  logic [3:0] data_bytes;
  logic       kill_in;
  rel_t       pad_rel;
  rel_t       rel;

  assign data_phase = (phase_q == PhaseData);
  assign underrun   = data_phase && !txspec_mac_beat.valid;
  assign last_data  = data_phase && (underrun || txspec_mac_beat.eof);
  assign kill_in    = txspec_mac_beat.kill || underrun;

  always_comb begin
    if (underrun) begin
      data_bytes = 4'd0;
    end else if (!txspec_mac_beat.eof || txspec_mac_beat.bytes > 4'(Lanes)) begin
      data_bytes = 4'(Lanes);
    end else begin
      data_bytes = txspec_mac_beat.bytes;
    end
  end

  // Short frames are padded so that the FCS starts at byte 60
  assign pad_rel = (beat_count_q < 4'(PadBeats + 1))
                 ? rel_t'(MinBody) - rel_t'({beat_count_q, 3'b000})
                 : rel_t'(0);

  always_comb begin
    if (phase_q == PhaseTail) begin
      rel = rel_q;
    end else if (last_data) begin
      rel = (pad_rel > rel_t'(data_bytes)) ? pad_rel : rel_t'(data_bytes);
    end else begin
      rel = rel_t'(2 * Lanes);
    end
  end

  // ---- Transmit CRC --------------------------------------------------------------
  // For m body bytes the state part advances by m bytes, and the data part is
  // the full-beat matrix applied to the bytes moved to the top m lanes, since
  // leading zero bytes leave a zero register unchanged.

  logic [          3:0] body_bytes;
  logic [GY_BEAT_W-1:0] body_data;
  logic [GY_BEAT_W-1:0] body_shifted;
  logic [ GY_CRC_W-1:0] crc_state_part;
  logic [ GY_CRC_W-1:0] crc_data_part;
  logic [ GY_CRC_W-1:0] crc_next;
  logic [ GY_CRC_W-1:0] fcs_now;
  logic                 fcs_forms;

  assign body_bytes = (rel <= rel_t'(0)) ? 4'd0 : (rel >= rel_t'(Lanes)) ? 4'(Lanes) : 4'(rel);

  for (genvar i = 0; i < Lanes; i++) begin : g_body
    assign body_data[8*i+:8] = (data_phase && (4'(i) < data_bytes))
                             ? txspec_mac_beat.data[8*i+:8] : 8'h00;
  end

  assign body_shifted = body_data << (8 * (4'(Lanes) - body_bytes));

  always_comb begin
    crc_state_part = '0;
    for (int unsigned m = 0; m <= Lanes; m++) begin
      crc_state_part = crc_state_part |
          ({GY_CRC_W{body_bytes == 4'(m)}} & gy_crc_apply(CrcAdvance[m], crc_q, '0));
    end
  end

  assign crc_data_part = gy_crc_apply(CrcBeat, '0, body_shifted);
  assign crc_next      = crc_state_part ^ crc_data_part;

  assign fcs_forms     = (rel >= rel_t'(0)) && (rel < rel_t'(Lanes));
  assign fcs_now       = ~crc_next;

  // ---- Stream beat ----------------------------------------------------------------

  logic [   Lanes-1:0][7:0] stream_data;
  logic [   Lanes-1:0]      stream_ctrl;
  logic [   Lanes-1:0]      stream_fcs;
  logic [   Lanes-1:0]      stream_term;
  logic [GY_CRC_W-1:0]      fcs_source;
  logic                     tail_active;

  assign tail_active = data_phase || (phase_q == PhaseTail);
  assign fcs_source  = (rel >= rel_t'(0)) ? fcs_now : fcs_q;

  always_comb begin
    rel_t offset;
    offset      = '0;
    stream_data = {Lanes{GY_XGMII_IDLE}};
    stream_ctrl = '1;
    stream_fcs  = '0;
    stream_term = '0;
    if (start) begin
      stream_data = {GY_SFD, {6{GY_PREAMBLE}}, GY_XGMII_START};
      stream_ctrl = 8'h01;
    end else if (tail_active) begin
      for (int i = 0; i < Lanes; i++) begin
        offset = rel_t'(i) - rel;
        if (offset < 0) begin
          stream_data[i] = body_data[8*i+:8];
          stream_ctrl[i] = 1'b0;
        end else if (offset < rel_t'(4)) begin
          // The base is a concatenation because the synthesis frontend
          // sign-extends a part-select of a signed variable, which lost FCS
          // bytes 2 and 3 in the netlist.
          stream_data[i] = fcs_source[{offset[1:0], 3'b000}+:8];
          stream_ctrl[i] = 1'b0;
          stream_fcs[i]  = 1'b1;
        end else if (offset == rel_t'(4)) begin
          stream_data[i] = GY_XGMII_TERM;
          stream_term[i] = 1'b1;
        end
      end
    end
  end

  // ---- Lane-4 shift ---------------------------------------------------------------

  logic                  shift_mode;
  logic [Lanes-1:0][7:0] wire_data;
  logic [Lanes-1:0]      wire_ctrl;
  logic [Lanes-1:0]      wire_fcs;
  logic [Lanes-1:0]      wire_term;

  assign shift_mode = start ? ready_lane4_q : lane4_q;

  always_comb begin
    if (shift_mode) begin
      wire_data = {stream_data[Half-1:0], hold_data_q};
      wire_ctrl = {stream_ctrl[Half-1:0], hold_ctrl_q};
      wire_fcs  = {stream_fcs[Half-1:0], hold_fcs_q};
      wire_term = {stream_term[Half-1:0], hold_term_q};
    end else begin
      wire_data = stream_data;
      wire_ctrl = stream_ctrl;
      wire_fcs  = stream_fcs;
      wire_term = stream_term;
    end
  end

  // ---- Kill ------------------------------------------------------------------------
  // Kill is sampled from the last data beat up to the cycle that loads the
  // first FCS byte into the output register. The FCS travels uncorrupted, and
  // a killed frame gets the complemented FCS and /E/ for /T/ as it enters the
  // output register, because a lane-4 frame computes its upper FCS bytes a
  // cycle before they are loaded.

  logic                  kill_armed_q;
  logic                  fcs_sent_q;
  logic                  term_on_wire;
  logic                  kill_window;
  logic                  kill_now;
  logic [Lanes-1:0][7:0] out_data;

  assign term_on_wire = |wire_term;
  assign kill_window  = (last_data || kill_armed_q) && !fcs_sent_q;
  assign kill_now     = kill_q || (kill_window && kill_in);

  always_comb begin
    out_data = wire_data;
    for (int i = 0; i < Lanes; i++) begin
      if (wire_fcs[i] && kill_now) begin
        out_data[i] = ~wire_data[i];
      end else if (wire_term[i] && kill_now) begin
        out_data[i] = GY_XGMII_ERROR;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_armed_q <= 1'b0;
      fcs_sent_q   <= 1'b0;
      kill_q       <= 1'b0;
    end else if (start) begin
      kill_armed_q <= 1'b0;
      fcs_sent_q   <= 1'b0;
      kill_q       <= 1'b0;
    end else begin
      kill_armed_q <= kill_armed_q || last_data;
      fcs_sent_q   <= fcs_sent_q || (wire_fcs != '0);
      kill_q       <= kill_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_data_q <= {Half{GY_XGMII_IDLE}};
      hold_ctrl_q <= '1;
      hold_fcs_q  <= '0;
      hold_term_q <= '0;
    end else if (shift_mode) begin
      hold_data_q <= stream_data[Lanes-1:Half];
      hold_ctrl_q <= stream_ctrl[Lanes-1:Half];
      hold_fcs_q  <= stream_fcs[Lanes-1:Half];
      hold_term_q <= stream_term[Lanes-1:Half];
    end else begin
      hold_data_q <= {Half{GY_XGMII_IDLE}};
      hold_ctrl_q <= '1;
      hold_fcs_q  <= '0;
      hold_term_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xgmii_tx_data     <= {Lanes{GY_XGMII_IDLE}};
      xgmii_tx_ctrl     <= '1;
      mac_time_tx_start <= 1'b0;
      mac_time_tx_lane4 <= 1'b0;
    end else begin
      xgmii_tx_data     <= out_data;
      xgmii_tx_ctrl     <= wire_ctrl;
      mac_time_tx_start <= start;
      mac_time_tx_lane4 <= start && ready_lane4_q;
    end
  end

  // ---- Frame sequencing -------------------------------------------------------------

  logic term_in_stream;

  assign term_in_stream = tail_active && (rel <= rel_t'(Lanes - 5));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PhaseIdle;
      lane4_q      <= 1'b0;
      beat_count_q <= '0;
      rel_q        <= '0;
    end else if (start) begin
      phase_q      <= PhaseData;
      lane4_q      <= ready_lane4_q;
      beat_count_q <= '0;
    end else if (data_phase && !last_data) begin
      beat_count_q <= (beat_count_q == 4'hF) ? beat_count_q : beat_count_q + 4'd1;
    end else if (tail_active) begin
      phase_q <= term_in_stream ? PhaseIdle : PhaseTail;
      rel_q   <= rel - rel_t'(Lanes);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      crc_q <= GY_CRC_PRESET;
    end else if (tail_active) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_active && fcs_forms) begin
      fcs_q <= fcs_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_csr_tx_frame  <= 1'b0;
      mac_csr_tx_killed <= 1'b0;
    end else begin
      mac_csr_tx_frame  <= term_on_wire && !kill_now;
      mac_csr_tx_killed <= term_on_wire && kill_now;
    end
  end

  // ---- Deficit idle count ---------------------------------------------------------------
  // since_term_q is the gap in bytes, terminate included, that a start in lane
  // 0 of the beat after the one now on the wire would leave. A start needs a
  // gap of at least 9 plus the deficit, and the deficit then becomes the
  // nominal 12 less the gap, held within 0 to 3.

  logic        [     2:0] term_lane;
  logic        [GapW-1:0] since_term_next;
  logic        [GapW-1:0] gap;
  logic signed [  GapW:0] deficit_sum;
  logic        [     1:0] deficit_next;
  logic                   busy_next;
  logic        [  GapW:0] gap_need;
  logic                   lane0_ok;
  logic                   lane4_ok;

  always_comb begin
    term_lane = '0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (wire_term[i]) begin
        term_lane = 3'(i);
      end
    end
  end

  always_comb begin
    if (term_on_wire) begin
      since_term_next = GapW'(Lanes) - GapW'(term_lane);
    end else if (since_term_q >= GapW'(GapMax - Lanes)) begin
      since_term_next = GapW'(GapMax);
    end else begin
      since_term_next = since_term_q + GapW'(Lanes);
    end
  end

  assign gap = since_term_q + (ready_lane4_q ? GapW'(Half) : '0);
  assign deficit_sum = $signed(
      {1'b0, GapW'(GapNominal)}
  ) + $signed(
      {4'b0, deficit_q}
  ) - $signed(
      {1'b0, gap}
  );
  assign deficit_next = (deficit_sum < 0) ? 2'd0 : deficit_sum[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_term_q <= GapW'(GapMax);
      deficit_q    <= '0;
    end else begin
      since_term_q <= since_term_next;
      if (start) begin
        deficit_q <= deficit_next;
      end
    end
  end

  // ---- Start offer ------------------------------------------------------------------------

  assign busy_next = start || (busy_q && !term_on_wire);
  assign gap_need  = (GapW + 1)'(GapMin) + (GapW + 1)'(deficit_q);
  assign lane0_ok  = {1'b0, since_term_next} >= gap_need;
  assign lane4_ok  = ({1'b0, since_term_next} + (GapW + 1)'(Half)) >= gap_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      ready_q       <= 1'b0;
      ready_lane4_q <= 1'b0;
    end else begin
      busy_q        <= busy_next;
      ready_q       <= top_ready && !busy_next && lane4_ok;
      ready_lane4_q <= !lane0_ok;
    end
  end

  assign mac_txspec_ready = ready_q;
  assign mac_txspec_lane4 = ready_lane4_q;

endmodule
