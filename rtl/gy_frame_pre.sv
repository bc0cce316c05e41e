// =============================================================================
// gy_frame_pre.sv : Deframer precompute stage, message ends per lane
// =============================================================================

module gy_frame_pre
  import gy_pkg::*;
  import gy_frame_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  gy_acc_beat_t tcprx_frame_beat,
    output gy_fr_pre_t   pre_q,
    output logic         pre_split_seq
);

  localparam int unsigned Lanes = GY_FR_LANES;

  gy_fr_pre_t                  pre_d;

  logic       [Lanes-1:0][7:0] lane_byte;
  logic       [      2:0]      lo;
  logic       [      2:0]      hi;
  logic       [      3:0]      hi_next;
  logic       [      7:0]      lo_byte;
  logic       [      7:0]      lo_next_byte;

  assign lane_byte = tcprx_frame_beat.data;

  // ---- Lane bounds -----------------------------------------------------------

  always_comb begin
    lo = 3'd0;
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (tcprx_frame_beat.keep[i]) begin
        lo = 3'(i);
      end
    end
  end

  always_comb begin
    hi = 3'd0;
    for (int i = 0; i < Lanes; i++) begin
      if (tcprx_frame_beat.keep[i]) begin
        hi = 3'(i);
      end
    end
  end

  assign hi_next      = {1'b0, hi} + 4'd1;
  assign lo_byte      = lane_byte[lo];
  assign lo_next_byte = lane_byte[3'(lo+3'd1)];

  // ---- Message starting at each lane -----------------------------------------
  // A start at lane i has its length bytes in lanes i and i+1 and its type in
  // lane i+2. A start in lane hi holds only the first length byte.

  always_comb begin
    pre_d         = '0;
    pre_d.valid   = tcprx_frame_beat.valid;
    pre_d.session = tcprx_frame_beat.session;
    pre_d.first   = tcprx_frame_beat.first;
    pre_d.last    = tcprx_frame_beat.last;
    pre_d.drained = tcprx_frame_beat.drained;
    pre_d.lo      = lo;
    pre_d.hi      = hi;
    pre_d.nbytes  = (tcprx_frame_beat.keep == '0) ? 4'd0 : hi_next - {1'b0, lo};
    pre_d.keep    = tcprx_frame_beat.keep;
    pre_d.data    = tcprx_frame_beat.data;

    for (int i = 0; i < Lanes; i++) begin
      logic [GY_FR_LEN_W-1:0] len;
      logic                   len_bad;
      logic [GY_FR_REM_W-1:0] next;
      logic [            7:0] mtype;

      pre_d.split[i] = (3'(i) == hi);

      if (i < Lanes - 1) begin
        len = {lane_byte[i][0], lane_byte[i+1]};
        len_bad = (lane_byte[i][7:1] != 7'd0) || (len == '0) || (len > GY_FR_LEN_W'(GY_FR_LEN_MAX));
        next = GY_FR_REM_W'(i + 2) + GY_FR_REM_W'(len);

        pre_d.len[i] = len;
        pre_d.len_bad[i] = len_bad;
        pre_d.seq_len[i] = gy_fr_len_seq(lane_byte[i], lane_byte[i+1]);
        pre_d.next_lane[i] = next[2:0];
        pre_d.next_in[i] = !len_bad && (3'(i) < hi) && (next <= GY_FR_REM_W'(hi));
        pre_d.next_le[i] = !len_bad && (3'(i) < hi) && (next <= GY_FR_REM_W'(hi_next));
        pre_d.rout[i] = len_bad ? GY_FR_REM_W'(1) : next - GY_FR_REM_W'(hi_next);
      end

      if (i < Lanes - 2) begin
        mtype = lane_byte[i+2];
        pre_d.mtype[i] = mtype;
        pre_d.type_in[i] = (3'(i + 2) <= hi);
        pre_d.bad[i] = (3'(i) < hi) &&
            (pre_d.len_bad[i] || (pre_d.type_in[i] && !gy_fr_match(mtype, pre_d.len[i])));
      end else if (i < Lanes - 1) begin
        pre_d.bad[i] = (3'(i) < hi) && pre_d.len_bad[i];
      end
    end

    // ---- Message whose first length byte was carried in ----------------------
    // Its second length byte is in lane lo and its type in lane lo+1.

    pre_d.l0_type_in = (lo < hi);
    pre_d.l0_type    = lo_next_byte;

    for (int x = 0; x < 2; x++) begin
      logic [GY_FR_LEN_W-1:0] len;
      logic                   len_bad;
      logic [GY_FR_REM_W-1:0] next;

      len                   = {1'(x), lo_byte};
      len_bad               = (len == '0) || (len > GY_FR_LEN_W'(GY_FR_LEN_MAX));
      next                  = GY_FR_REM_W'(lo) + GY_FR_REM_W'(1) + GY_FR_REM_W'(len);

      pre_d.l0_len_bad[x]   = len_bad;
      pre_d.l0_next_lane[x] = next[2:0];
      pre_d.l0_next_in[x]   = !len_bad && (next <= GY_FR_REM_W'(hi));
      pre_d.l0_next_le[x]   = !len_bad && (next <= GY_FR_REM_W'(hi_next));
      pre_d.l0_rout[x]      = len_bad ? GY_FR_REM_W'(1) : next - GY_FR_REM_W'(hi_next);
      pre_d.l0_bad[x]       = len_bad || (pre_d.l0_type_in && !gy_fr_match(lo_next_byte, len));
    end

    // ---- Message whose length was carried in ---------------------------------

    pre_d.lo_type                  = lo_byte;
    {pre_d.lo_known, pre_d.lo_exp} = gy_fr_type_len(lo_byte);

    // ---- Bytes from lane lo up -----------------------------------------------

    pre_d.packed_bytes             = tcprx_frame_beat.data >> {lo, 3'b000};
    pre_d.hi_byte                  = lane_byte[hi];
  end

  // ---- Stage register --------------------------------------------------------

  logic       pre_valid_q;
  gy_fr_pre_t pre_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= pre_d.valid;
    end
  end

  // Datapath fields are loaded with each valid beat and need no reset
  always_ff @(posedge clk) begin
    if (pre_d.valid) begin
      pre_data_q <= pre_d;
    end
  end

  always_comb begin
    pre_q       = pre_data_q;
    pre_q.valid = pre_valid_q;
  end

  // ---- Look-ahead for a length split across beats ---------------------------
  // The second length byte of a message that starts in lane hi of the staged
  // beat is in lane 0 of the next beat. When that beat is not on the input in
  // the next cycle (segment end, or a gap in a drained segment) the message is
  // taken as sequenced.

  logic ahead_valid;

  assign ahead_valid   = tcprx_frame_beat.valid && !tcprx_frame_beat.first
                      && tcprx_frame_beat.keep[0];
  assign pre_split_seq = !ahead_valid || gy_fr_len_seq(
      pre_data_q.hi_byte, tcprx_frame_beat.data[7:0]
  );

endmodule
