// =============================================================================
// gy_rxparse_opt.sv : TCP option walk for MSS and window scale
// =============================================================================

module gy_rxparse_opt
  import gy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        arm,
    input logic        arm_options,
    input logic [11:0] arm_start,
    input logic [11:0] arm_end,

    input logic        beat_valid,
    input logic [ 8:0] beat_index,
    input logic [63:0] beat_data,

    output logic                   opt_mss_valid,
    output logic [           15:0] opt_mss,
    output logic                   opt_wscale_valid,
    output logic [GY_WSCALE_W-1:0] opt_wscale
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned Window = 2 * Lanes;
  localparam int unsigned PosW = 12;
  localparam int unsigned StepW = 9;
  localparam logic [7:0] KindEnd = 8'd0;
  localparam logic [7:0] KindNop = 8'd1;
  localparam logic [7:0] KindMss = 8'd2;
  localparam logic [7:0] KindWscale = 8'd3;
  localparam logic [7:0] WscaleMax = 8'd14;

  typedef logic [PosW-1:0] pos_t;

  // ---- Previous beat -------------------------------------------------------------
  // Each beat is walked one cycle late, with the next beat as lookahead, so
  // that the length and value bytes of an option starting in lane 7 are at hand.

  logic [63:0] prev_data_q;
  logic [ 8:0] prev_index_q;
  logic        prev_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      prev_data_q  <= beat_data;
      prev_index_q <= beat_index;
    end
  end

  logic [Window-1:0][7:0] window_byte;

  assign window_byte = {beat_data, prev_data_q};

  // ---- Option chain --------------------------------------------------------------
  // Every lane works out where an option starting there would end. The walk
  // then only follows those links from the carried start position.

  logic                        active_q;
  pos_t                        next_q;
  pos_t                        end_q;
  pos_t                        base;
  logic                        walk;
  logic [Lanes-1:0][      7:0] kind;
  logic [Lanes-1:0][      7:0] length;
  logic [Lanes-1:0][StepW-1:0] link;
  logic [Lanes-1:0]            stop;
  logic [Lanes-1:0]            fits;
  logic [Lanes-1:0]            is_start;

  assign base = {prev_index_q, 3'b000};
  assign walk = active_q && prev_valid_q && (next_q[PosW-1:3] == prev_index_q);

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    pos_t lane_pos;
    pos_t option_end;

    assign kind[i] = window_byte[i];
    assign length[i] = window_byte[i+1];
    assign link[i] = StepW'(i) + ((kind[i] == KindNop) ? StepW'(1) : StepW'(length[i]));
    assign lane_pos = base + pos_t'(i);
    assign option_end = base + pos_t'(link[i]);
    assign stop[i]    = (kind[i] == KindEnd) || (lane_pos >= end_q)
                     || ((kind[i] != KindNop) && (length[i] < 8'd2));
    assign fits[i] = (option_end <= end_q) && (option_end > lane_pos);
  end

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      is_start[i] = walk && (next_q[2:0] == 3'(i));
      for (int unsigned j = 0; j < i; j++) begin
        is_start[i] = is_start[i] || (is_start[j] && !stop[j] && (link[j] == StepW'(i)));
      end
    end
  end

  // ---- Captures and carry ----------------------------------------------------------

  logic        mss_found;
  logic [15:0] mss_value;
  logic        wscale_found;
  logic [ 7:0] wscale_value;
  logic        carry;
  pos_t        carry_pos;
  logic        halted;

  always_comb begin
    mss_found    = 1'b0;
    mss_value    = '0;
    wscale_found = 1'b0;
    wscale_value = '0;
    carry        = 1'b0;
    carry_pos    = '0;
    halted       = 1'b0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (is_start[i]) begin
        if (stop[i]) begin
          halted = 1'b1;
        end else begin
          if (kind[i] == KindMss && length[i] == 8'd4 && fits[i]) begin
            mss_found = 1'b1;
            mss_value = {window_byte[i+2], window_byte[i+3]};
          end
          if (kind[i] == KindWscale && length[i] == 8'd3 && fits[i]) begin
            wscale_found = 1'b1;
            wscale_value = window_byte[i+2];
          end
          if (link[i] >= StepW'(Lanes)) begin
            carry     = 1'b1;
            carry_pos = base + pos_t'(link[i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (arm) begin
      active_q <= arm_options;
    end else if (halted) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      next_q <= arm_start;
      end_q  <= arm_end;
    end else if (carry) begin
      next_q <= carry_pos;
    end
  end

  // ---- Results ---------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opt_mss_valid    <= 1'b0;
      opt_wscale_valid <= 1'b0;
    end else if (arm) begin
      opt_mss_valid    <= 1'b0;
      opt_wscale_valid <= 1'b0;
    end else begin
      opt_mss_valid    <= opt_mss_valid || mss_found;
      opt_wscale_valid <= opt_wscale_valid || wscale_found;
    end
  end

  always_ff @(posedge clk) begin
    if (!arm && mss_found) begin
      opt_mss <= mss_value;
    end
    if (!arm && wscale_found) begin
      opt_wscale <= (wscale_value > WscaleMax) ? GY_WSCALE_W'(WscaleMax)
                                               : wscale_value[GY_WSCALE_W-1:0];
    end
  end

endmodule
