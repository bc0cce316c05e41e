// =============================================================================
// gy_tcprx_cov.sv : cover points of gy_tcprx
// =============================================================================

module gy_tcprx_cov
  import gy_pkg::*;
#(
    parameter int unsigned PORTS = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input gy_rx_seg_t [PORTS-1:0] tcprx_session_seg
);

  // ---- Delivered segments ----------------------------------------------------
  // A retransmission that overlaps delivered bytes is delivered from RCV.NXT
  // on, so fewer bytes are accepted than it carries.

  logic [PORTS-1:0] overlap_delivered;
  logic [PORTS-1:0] rcv_wrap;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [GY_SEQ_W:0] seg_end;
      seg_end = {1'b0, tcprx_session_seg[p].seq} + (GY_SEQ_W + 1)'(tcprx_session_seg[p].pay_len);
      overlap_delivered[p] = tcprx_session_seg[p].valid && (tcprx_session_seg[p].acc_len != '0)
                           && (tcprx_session_seg[p].acc_len < tcprx_session_seg[p].pay_len);
      rcv_wrap[p] = tcprx_session_seg[p].valid && (tcprx_session_seg[p].acc_len != '0)
                  && seg_end[GY_SEQ_W] && (seg_end[GY_SEQ_W-1:0] != '0);
    end
  end

  c_rtx_overlap_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) |overlap_delivered);

  c_rcv_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |rcv_wrap);

endmodule

bind gy_tcprx gy_tcprx_cov #(.PORTS(PORTS)) u_tcprx_cov (.*);
