// =============================================================================
// gy_rxparse_chk.sv : bound assertions for gy_rxparse
// =============================================================================

module gy_rxparse_chk
  import gy_pkg::*;
#(
    parameter int unsigned PORTS    = 2,
    parameter int unsigned SESSIONS = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input gy_rx_beat_t    [PORTS-1:0] mac_rxparse_beat,
    input gy_rx_end_t     [PORTS-1:0] mac_rxparse_end,
    input gy_cam_wr_t                 csr_rxparse_cam_wr,
    input gy_rxp_beat_t   [PORTS-1:0] rxparse_tcprx_beat,
    input gy_rx_hdr_t     [PORTS-1:0] rxparse_tcprx_hdr,
    input gy_rx_verdict_t [PORTS-1:0] rxparse_verdict
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_rx_beat_t    in;
    gy_rxp_beat_t   out;
    gy_rx_hdr_t     hdr;
    gy_rx_verdict_t verdict;

    assign in      = mac_rxparse_beat[p];
    assign out     = rxparse_tcprx_beat[p];
    assign hdr     = rxparse_tcprx_hdr[p];
    assign verdict = rxparse_verdict[p];

    // ---- Frame state seen at the output ----------------------------------------
    // Each flag restarts with the sof beat of a frame and counts from there.

    // Explicit copies of the input, because $past of a net declared inside
    // this generate loop was seen to sample another iteration in Verilator
    gy_rx_beat_t in_q;
    logic        in_end_q;
    logic        in_end_2q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_q      <= '0;
        in_end_q  <= 1'b0;
        in_end_2q <= 1'b0;
      end else begin
        in_q      <= in;
        in_end_q  <= in.valid && in.eof;
        in_end_2q <= in_end_q;
      end
    end

    logic       out_sof;
    logic       hdr_seen_q;
    logic [1:0] hdr_count_q;
    logic [1:0] hdr_count;
    logic       host_frame_q;
    logic       delivered_q;
    logic       ip_bad_q;

    assign out_sof   = out.valid && out.sof;
    assign hdr_count = (out_sof ? 2'd0 : hdr_count_q) + 2'(hdr.valid);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_seen_q   <= 1'b0;
        hdr_count_q  <= '0;
        host_frame_q <= 1'b0;
        delivered_q  <= 1'b0;
      end else begin
        hdr_seen_q   <= (out_sof ? 1'b0 : hdr_seen_q) || hdr.valid;
        hdr_count_q  <= (hdr_count == 2'd3) ? 2'd2 : hdr_count;
        host_frame_q <= (out_sof ? 1'b0 : host_frame_q) || (hdr.valid && hdr.host != GY_HOST_NONE);
        delivered_q  <= (out_sof ? 1'b0 : delivered_q) || (out.pay_keep != '0);
      end
    end

    // ---- Beat pipeline -----------------------------------------------------------

    a_beat_control :
    assert property (@(posedge clk) disable iff (!rst_n)
      {out.valid, out.sof, out.eof} == {in_q.valid, in_q.valid && in_q.sof, in_end_q});

    a_beat_data :
    assert property (@(posedge clk) disable iff (!rst_n) out.valid |-> (out.data == in_q.data));

    a_pay_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n) (out.pay_keep & ~in_q.keep) == '0);

    a_pay_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      !out.valid |-> (out.pay_keep == '0 && !out.pay_first && !out.pay_last));

    a_pay_first :
    assert property (@(posedge clk) disable iff (!rst_n) out.pay_first |-> (out.pay_keep != '0));

    a_pay_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      out.pay_last |-> (out.pay_keep != '0 || out.eof));

    a_pay_first_once :
    assert property (@(posedge clk) disable iff (!rst_n) out.pay_first |-> !delivered_q);

    // ---- Header ------------------------------------------------------------------
    // The header pulse of a frame leads its first payload beat by at least one
    // cycle. An untagged frame with a lane-0 start is the tightest case.

    a_hdr_before_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out.pay_keep != '0) |-> (hdr_seen_q && !out_sof));

    a_hdr_once :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_count <= 2'd1);

    a_host_no_payload :
    assert property (@(posedge clk) disable iff (!rst_n) (out.pay_keep != '0) |-> !host_frame_q);

    a_hdr_hit_session :
    assert property (@(posedge clk) disable iff (!rst_n)
      (hdr.valid && hdr.hit) |-> (int'(hdr.session) < SESSIONS && hdr.host == GY_HOST_NONE));

    // ---- Verdict -------------------------------------------------------------------

    a_end_input :
    assert property (@(posedge clk) disable iff (!rst_n) mac_rxparse_end[p].valid == in_end_q);

    a_verdict_timing :
    assert property (@(posedge clk) disable iff (!rst_n) verdict.valid == in_end_2q);

    a_verdict_hdr :
    assert property (@(posedge clk) disable iff (!rst_n) verdict.valid |-> (hdr_count_q == 2'd1));

    a_verdict_good :
    assert property (@(posedge clk) disable iff (!rst_n)
      (verdict.valid && verdict.good)
      |-> (verdict.hit && verdict.host == GY_HOST_NONE && verdict.drop == GY_RXDROP_NONE
           && !verdict.ip_csum_bad && !verdict.tcp_csum_bad));

    assign ip_bad_q = verdict.ip_csum_bad && verdict.host == GY_HOST_NONE;

    a_ip_bad_no_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
      (verdict.valid && ip_bad_q) |-> !delivered_q);

    logic unused_fields;

    assign unused_fields = ^{in.lane4, in_q.lane4, in_q.eof, hdr, verdict.session};
  end

  // ---- Unused inputs ------------------------------------------------------------------

  logic unused_inputs;

  assign unused_inputs = ^csr_rxparse_cam_wr;

endmodule

`ifndef SYNTHESIS
bind gy_rxparse gy_rxparse_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_rxparse_chk (.*);
`endif
