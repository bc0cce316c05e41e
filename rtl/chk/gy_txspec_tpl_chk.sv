// =============================================================================
// gy_txspec_tpl_chk.sv : Bound assertions for gy_txspec_tpl
// =============================================================================

module gy_txspec_tpl_chk
  import gy_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input gy_tpl_wr_t        csr_tpl_wr,
    input logic              asm_tpl_hdr_re,
    input gy_sess_t          asm_tpl_hdr_session,
    input logic       [ 2:0] asm_tpl_hdr_row,
    input logic       [63:0] tpl_asm_hdr_data
);

  localparam int unsigned HdrWords = 11;

  logic unused_chk;
  assign unused_chk = ^{csr_tpl_wr.session, asm_tpl_hdr_session};

  // ---- Header row read in the cycle of its write --------------------------------
  // The read returns the word written (write-first) in that half of the row
  // and the stored word in the other half.

  logic same_row;
  logic write_even;
  logic write_odd;

  assign same_row = csr_tpl_wr.valid && (32'(csr_tpl_wr.session) < SESSIONS)
                 && (32'(csr_tpl_wr.word) < HdrWords) && asm_tpl_hdr_re
                 && (csr_tpl_wr.session[SESS_IDX_W-1:0] == asm_tpl_hdr_session[SESS_IDX_W-1:0])
                 && (csr_tpl_wr.word[3:1] == asm_tpl_hdr_row);
  assign write_even = same_row && !csr_tpl_wr.word[0];
  assign write_odd = same_row && csr_tpl_wr.word[0];

  a_hdr_write_first_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_even |=> (tpl_asm_hdr_data[63:32] == $past(
      csr_tpl_wr.data
  )));

  a_hdr_write_first_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_odd |=> (tpl_asm_hdr_data[31:0] == $past(
      csr_tpl_wr.data
  )));

endmodule

`ifndef SYNTHESIS
bind gy_txspec_tpl gy_txspec_tpl_chk #(
    .SESSIONS(SESSIONS)
) u_txspec_tpl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_tpl_wr         (csr_tpl_wr),
    .asm_tpl_hdr_re     (asm_tpl_hdr_re),
    .asm_tpl_hdr_session(asm_tpl_hdr_session),
    .asm_tpl_hdr_row    (asm_tpl_hdr_row),
    .tpl_asm_hdr_data   (tpl_asm_hdr_data)
);
`endif
