// =============================================================================
// gy_tcprx_ooo_merge_chk.sv : Bound assertions for the run merge of a port
// =============================================================================

module gy_tcprx_ooo_merge_chk
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input gy_ooo_seg_t ooo_seg,
    input logic        adv_valid,
    input logic        s0_valid_q,
    input logic        recheck_valid,
    input logic        end_next
);

  logic unused_chk;
  assign unused_chk = ^ooo_seg;

  // A verdict is either stored or advances RCV.NXT
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !(ooo_seg.valid && adv_valid));

  // The S1 read of a verdict, the check after a merge and the drain end
  // share the read port and never meet
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({s0_valid_q, recheck_valid, end_next}));

endmodule

`ifndef SYNTHESIS
bind gy_tcprx_ooo_merge gy_tcprx_ooo_merge_chk u_merge_chk (.*);
`endif
