// =============================================================================
// gy_tcprx_ooo_drain_chk.sv : Bound assertions for the drain engine
// =============================================================================

module gy_tcprx_ooo_drain_chk
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         free,
    input logic         quiet,
    input logic         hdr_pulse,
    input logic         reset_valid,
    input gy_sess_t     reset_session,
    input gy_acc_beat_t drain_beat,
    input logic         seg_open,
    input logic         busy_valid,
    input gy_ooo_end_t  drain_end,
    // internal
    input logic         start,
    input logic         emit,
    input logic         run_last,
    input logic         room_seg,
    input logic         reset_here,
    input gy_sess_t     session_q,
    input logic [1:0]   buf_count_q,
    input logic         open_q,
    input logic [3:0]   since_q
);

  logic unused_chk;
  assign unused_chk = ^{drain_beat.session, drain_beat.drained, drain_beat.data,
                        drain_end.rcv_nxt};

  localparam int unsigned WaitHdr = 3;
  localparam int unsigned WaitEnd = 9;
  localparam int unsigned WaitLast = 8;
  localparam int unsigned SinceW = 6;

  // ---- Segment ends seen by the lane -------------------------------------------
  // F is the cycle in which the lane takes the last transfer of a drained
  // segment. A header ends the segment unless the transfer of its cycle was
  // already the last one the engine chose.

  logic              lane_end;
  logic              lane_cut;
  logic [SinceW-1:0] since_end_q;
  logic              after_cut_q;
  logic              quiet_q;

  assign lane_end = (drain_beat.valid && (drain_beat.last || hdr_pulse))
                 || (hdr_pulse && seg_open && !drain_beat.valid);
  assign lane_cut = hdr_pulse && !(drain_beat.valid && drain_beat.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_end_q <= '1;
      after_cut_q <= 1'b0;
      quiet_q     <= 1'b0;
    end else begin
      quiet_q <= quiet;
      if (lane_end) begin
        since_end_q <= SinceW'(1);
        after_cut_q <= lane_cut;
      end else if (since_end_q != '1) begin
        since_end_q <= since_end_q + 1'b1;
      end
    end
  end

  // ---- Waits -------------------------------------------------------------------
  // A transfer seen in cycle x + 1 was selected in x, so x - F is
  // since_end_q - 1 here.

  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> free);

  a_drain_wait_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_beat.valid && drain_beat.first)
      |-> (since_end_q >= SinceW'((after_cut_q ? WaitHdr : WaitEnd) + 1)));

  // The last transfer that the engine chose, never the empty kill transfer
  a_drain_wait_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_beat.valid && drain_beat.last && (drain_beat.keep != '0))
      |-> (quiet_q && (since_end_q >= SinceW'(WaitLast + 1))));

  // A drained segment holds at most 183 transfers
  logic [7:0] seg_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_beats_q <= '0;
    end else if (drain_beat.valid) begin
      seg_beats_q <= drain_beat.first ? 8'd1 : seg_beats_q + 1'b1;
    end
  end

  a_drain_seg_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_beat.valid && !drain_beat.first) |-> (seg_beats_q < 8'(GY_OOO_SEG_BEATS)));

  // ---- Progress ----------------------------------------------------------------
  // Nothing but the stated waits holds a transfer that is buffered

  a_drain_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy_valid && !drain_end.valid && (buf_count_q != '0) && free && quiet && !reset_here
     && (since_q >= 4'(WaitEnd)) && (open_q || room_seg))
      |-> emit);

  a_drain_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy_valid);

  // ---- Run end -----------------------------------------------------------------
  // The end of a run selected in e writes in e + 3, and never after a reset
  // of its session in e + 1 to e + 3

  gy_sess_t   end_session_q;
  logic [1:0] end_age_q;
  logic       end_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_session_q <= '0;
      end_age_q     <= '0;
      end_reset_q   <= 1'b0;
    end else if (emit && run_last) begin
      end_session_q <= session_q;
      end_age_q     <= 2'd1;
      end_reset_q   <= 1'b0;
    end else if (end_age_q != '0) begin
      end_age_q   <= end_age_q + 1'b1;
      end_reset_q <= end_reset_q || (reset_valid && (reset_session == end_session_q));
    end
  end

  a_end_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_end.valid && drain_end.ack)
      |-> ((end_age_q == 2'd3) && (drain_end.session == end_session_q)));

  a_end_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_end.valid && drain_end.ack)
      |-> !(end_reset_q || (reset_valid && (reset_session == drain_end.session))));

  a_end_reset_now :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_end.valid |-> !(reset_valid && (reset_session == drain_end.session)));

endmodule

`ifndef SYNTHESIS
bind gy_tcprx_ooo_drain gy_tcprx_ooo_drain_chk u_drain_chk (.*);
`endif
