// =============================================================================
// gy_frame_cov.sv : cover points of gy_frame
// =============================================================================

module gy_frame_cov
  import gy_pkg::*;
  import gy_frame_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input gy_fr_pre_t      pre_q,
    input gy_fr_carry_t    carry_in,
    input gy_fr_carry_t    carry_out,
    input logic      [7:0] chain_lanes,
    input logic      [7:0] chain_keep,
    input logic            seg_cut,
    input logic      [7:0] chain_end,
    input logic [2:0][7:0] chain_end_type,
    input logic            writeback,
    input gy_fr_carry_t    wb_carry_q2
);

  // ---- Length prefix split across segments -----------------------------------
  // A committed segment ends after the first length byte, and a later segment
  // of one byte carries the second.

  logic one_byte_segment;

  assign one_byte_segment = pre_q.valid && pre_q.first && pre_q.last
                          && ($countones(pre_q.keep) == 1);

  c_length_first_byte_committed :
  cover property (@(posedge clk) disable iff (!rst_n)
    writeback && (wb_carry_q2.hdr == GY_FR_HDR_L0));

  c_length_second_byte_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
    one_byte_segment && (carry_in.hdr == GY_FR_HDR_L0));

  // ---- Three heartbeats ending in one beat -----------------------------------

  c_three_heartbeat_ends :
  cover property (@(posedge clk) disable iff (!rst_n)
    pre_q.valid && ($countones(chain_end) == 3)
    && (chain_end_type[0] == GY_VMSG_HEARTBEAT)
    && (chain_end_type[1] == GY_VMSG_HEARTBEAT)
    && (chain_end_type[2] == GY_VMSG_HEARTBEAT));

  // ---- Replayed duplicates and the cut mark ----------------------------------

  logic duplicate_lanes;

  assign duplicate_lanes = pre_q.valid && ((chain_lanes & ~chain_keep) != '0);

  c_duplicate_after_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
    duplicate_lanes && (carry_in.hdr == GY_FR_HDR_BODY)
    && (carry_in.mtype == GY_VMSG_LOGIN_ACCEPT) && (carry_out.dup != '0));

  c_duplicate_only_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    duplicate_lanes && (chain_keep == '0));

  c_duplicates_over_commit :
  cover property (@(posedge clk) disable iff (!rst_n) writeback && (wb_carry_q2.dup != '0));

  c_cut_mark :
  cover property (@(posedge clk) disable iff (!rst_n) pre_q.valid && pre_q.first && seg_cut);

endmodule

bind gy_frame gy_frame_cov u_frame_cov (.*);
