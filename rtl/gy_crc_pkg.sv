// =============================================================================
// gy_crc_pkg.sv : CRC-32 XOR matrices for eight-byte beats
// =============================================================================

package gy_crc_pkg;

  // ---- Constants -------------------------------------------------------------

  localparam int unsigned GY_CRC_W = 32;
  localparam int unsigned GY_BEAT_BYTES = 8;
  localparam int unsigned GY_BEAT_W = 8 * GY_BEAT_BYTES;
  localparam int unsigned GY_CRC_IN_W = GY_BEAT_W + GY_CRC_W;

  // Reflected IEEE 802.3 polynomial, register preset and the register value
  // left after a frame and its own FCS have been shifted in
  localparam logic [GY_CRC_W-1:0] GY_CRC_POLY = 32'hEDB8_8320;
  localparam logic [GY_CRC_W-1:0] GY_CRC_PRESET = 32'hFFFF_FFFF;
  localparam logic [GY_CRC_W-1:0] GY_CRC_RESIDUE = 32'hDEBB_20E3;

  // Row j holds the inputs {data, state} that feed register bit j
  typedef logic [GY_CRC_W-1:0][GY_CRC_IN_W-1:0] gy_crc_matrix_t;

  // ---- Elaboration-time helpers ------------------------------------------------

  // Bit-serial register update over the first `bytes` lanes, lane 0 first.
  // Used only to fill the constant matrices below.
  function automatic logic [GY_CRC_W-1:0] gy_crc_serial(
      input logic [GY_CRC_W-1:0] state, input logic [GY_BEAT_W-1:0] data, input int unsigned bytes);
    logic [GY_CRC_W-1:0] crc;
    logic                feedback;
    crc = state;
    for (int unsigned b = 0; b < bytes; b++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        feedback = crc[0] ^ data[8*b+i];
        crc      = crc >> 1;
        if (feedback) begin
          crc = crc ^ GY_CRC_POLY;
        end
      end
    end
    return crc;
  endfunction

  // Matrix of the register update over `bytes` lanes, built column by column
  // from unit vectors of {data, state}
  function automatic gy_crc_matrix_t gy_crc_matrix(input int unsigned bytes);
    gy_crc_matrix_t                   matrix;
    logic           [GY_CRC_IN_W-1:0] unit_vector;
    logic           [   GY_CRC_W-1:0] column;
    matrix = '0;
    for (int unsigned p = 0; p < GY_CRC_IN_W; p++) begin
      unit_vector = '0;
      unit_vector[p] = 1'b1;
      column = gy_crc_serial(unit_vector[GY_CRC_W-1:0], unit_vector[GY_CRC_IN_W-1:GY_CRC_W], bytes);
      for (int unsigned j = 0; j < GY_CRC_W; j++) begin
        matrix[j][p] = column[j];
      end
    end
    return matrix;
  endfunction

  // Register value after a good frame that ends in lane `lanes - 1` of its
  // last beat and is then padded with zero lanes to a whole beat
  function automatic logic [GY_CRC_W-1:0] gy_crc_residue(input int unsigned lanes);
    return gy_crc_serial(GY_CRC_RESIDUE, '0, GY_BEAT_BYTES - lanes);
  endfunction

  // ---- Datapath ------------------------------------------------------------------

  // One XOR tree per register bit
  function automatic logic [GY_CRC_W-1:0] gy_crc_apply(input gy_crc_matrix_t matrix,
                                                       input logic [GY_CRC_W-1:0] state,
                                                       input logic [GY_BEAT_W-1:0] data);
    logic [GY_CRC_IN_W-1:0] in_vector;
    logic [GY_CRC_W-1:0]    result;
    in_vector = {data, state};
    for (int unsigned j = 0; j < GY_CRC_W; j++) begin
      result[j] = ^(matrix[j] & in_vector);
    end
    return result;
  endfunction

endpackage
