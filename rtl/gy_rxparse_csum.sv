// =============================================================================
// gy_rxparse_csum.sv : IP and TCP checksum accumulators
// =============================================================================

module gy_rxparse_csum (
    input logic clk,
    input logic rst_n,

    input logic        beat_valid,
    input logic        beat_sof,
    input logic [63:0] beat_data,
    input logic [ 7:0] ip_mask,
    input logic [ 7:0] tcp_mask,
    input logic [15:0] pseudo_len,
    input logic [15:0] pseudo_proto,

    output logic csum_ip_ok,
    output logic csum_tcp_ok
);

  localparam int unsigned Words = 4;

  typedef logic [1:0][15:0] csum_t;

  // ---- Helpers -----------------------------------------------------------------

  // Carry-save add modulo 65535: the carry out of bit 15 weighs 2^16, which
  // is 1 in ones-complement arithmetic, so it rotates into bit 0.
  function automatic csum_t csa(input logic [15:0] a, input logic [15:0] b, input logic [15:0] c);
    logic [15:0] carry;
    carry = (a & b) | (a & c) | (b & c);
    return {a ^ b ^ c, carry[14:0], carry[15]};
  endfunction

  // Sum and carry add to zero modulo 65535
  function automatic logic csum_zero(input csum_t acc);
    return (acc[1] == ~acc[0]) || (acc[1] == '0 && acc[0] == '0) || (acc[1] == '1 && acc[0] == '1);
  endfunction

  // Big-endian words of lane pairs, masked bytes read as zero
  function automatic logic [Words-1:0][15:0] beat_words(input logic [63:0] bytes,
                                                        input logic [7:0] mask);
    logic [Words-1:0][15:0] words;
    for (int unsigned j = 0; j < Words; j++) begin
      words[j] = {mask[2*j] ? bytes[16*j+:8] : 8'h00, mask[2*j+1] ? bytes[16*j+8+:8] : 8'h00};
    end
    return words;
  endfunction

  // ---- Accumulators --------------------------------------------------------------
  // Both sums stay in carry-save form, so no carry ripples through the
  // accumulation loop and the final test is a compare.

  logic  [Words-1:0][15:0] ip_words;
  logic  [Words-1:0][15:0] tcp_words;
  csum_t                   ip_acc_q;
  csum_t                   tcp_acc_q;
  csum_t                   ip_acc_next;
  csum_t                   tcp_acc_next;

  assign ip_words  = beat_words(beat_data, ip_mask);
  assign tcp_words = beat_words(beat_data, tcp_mask);

  always_comb begin
    csum_t base;
    csum_t level1_a;
    csum_t level1_b;
    csum_t level2;
    base        = beat_sof ? '0 : ip_acc_q;
    level1_a    = csa(ip_words[0], ip_words[1], ip_words[2]);
    level1_b    = csa(ip_words[3], base[0], base[1]);
    level2      = csa(level1_a[0], level1_a[1], level1_b[0]);
    ip_acc_next = csa(level2[0], level2[1], level1_b[1]);
  end

  always_comb begin
    csum_t base;
    csum_t level1_a;
    csum_t level1_b;
    csum_t level2_a;
    csum_t level2_b;
    csum_t level3;
    base         = beat_sof ? '0 : tcp_acc_q;
    level1_a     = csa(tcp_words[0], tcp_words[1], tcp_words[2]);
    level1_b     = csa(tcp_words[3], base[0], base[1]);
    level2_a     = csa(level1_a[0], level1_a[1], level1_b[0]);
    level2_b     = csa(level1_b[1], pseudo_len, pseudo_proto);
    level3       = csa(level2_a[0], level2_a[1], level2_b[0]);
    tcp_acc_next = csa(level3[0], level3[1], level2_b[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_acc_q  <= '0;
      tcp_acc_q <= '0;
    end else if (beat_valid) begin
      ip_acc_q  <= ip_acc_next;
      tcp_acc_q <= tcp_acc_next;
    end
  end

  assign csum_ip_ok  = csum_zero(ip_acc_q);
  assign csum_tcp_ok = csum_zero(tcp_acc_q);

endmodule
