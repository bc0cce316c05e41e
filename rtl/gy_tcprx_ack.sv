// =============================================================================
// gy_tcprx_ack.sv : Per-session ACK requests and delayed-ACK timer
// =============================================================================

module gy_tcprx_ack
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = GY_MAX_PORTS,
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  gy_trx_evt_t   [   PORTS-1:0] evt,
    input  gy_ooo_end_t   [   PORTS-1:0] ooo_end,
    input  gy_seq_t       [SESSIONS-1:0] rcv_nxt,
    input  gy_tx_commit_t [   PORTS-1:0] txspec_commit,
    input  logic                         reset_valid,
    input  gy_sess_t                     reset_session,
    input  logic                         time_us_tick,
    output logic          [SESSIONS-1:0] ack_req
);

  localparam int unsigned SessW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned EpochW = $clog2(GY_TRX_EPOCH_US);
  localparam int unsigned DelayW = $clog2(GY_TRX_DELACK_EPOCHS + 1);

  // ---- Delayed-ACK epoch -----------------------------------------------------
  // One shared 20 us epoch paces every session. A delayed ACK is requested at
  // the second epoch boundary after it was armed, 20 to 40 us later.

  logic [EpochW-1:0] epoch_count_q;
  logic              epoch;

  assign epoch = time_us_tick && (epoch_count_q == EpochW'(GY_TRX_EPOCH_US - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count_q <= '0;
    end else if (time_us_tick) begin
      epoch_count_q <= epoch ? '0 : epoch_count_q + 1'b1;
    end
  end

  // ---- Transmit commits that carried the current RCV.NXT ---------------------

  gy_tx_commit_t [   PORTS-1:0] commit_q;
  logic          [   PORTS-1:0] commit_valid_q;
  logic          [SESSIONS-1:0] acked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        commit_valid_q[p] <= txspec_commit[p].valid && txspec_commit[p].commit
                          && (txspec_commit[p].kind != GY_TXK_HOST)
                          && (txspec_commit[p].kind != GY_TXK_SYN);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (txspec_commit[p].valid) begin
        commit_q[p] <= txspec_commit[p];
      end
    end
  end

  always_comb begin
    acked = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (commit_valid_q[p] && (commit_q[p].ack_num == rcv_nxt[SessW'(commit_q[p].session)])) begin
        acked[SessW'(commit_q[p].session)] = 1'b1;
      end
    end
  end

  // ---- Per-session policy ----------------------------------------------------

  logic [SESSIONS-1:0]             full_pend_q;
  logic [SESSIONS-1:0][DelayW-1:0] delay_q;

  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    logic hit_now;
    logic hit_data;
    logic hit_full;
    logic reset;
    logic second_full;
    logic expire;
    logic set;

    always_comb begin
      hit_now  = 1'b0;
      hit_data = 1'b0;
      hit_full = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (evt[p].valid && (evt[p].session == GY_SESS_W'(s))) begin
          hit_now  = hit_now || evt[p].ack_now;
          hit_data = hit_data || evt[p].data;
          hit_full = hit_full || (evt[p].data && evt[p].full);
        end
        if (ooo_end[p].valid && ooo_end[p].ack && (ooo_end[p].session == GY_SESS_W'(s))) begin
          hit_now = 1'b1;
        end
      end
    end

    assign reset       = reset_valid && (reset_session == GY_SESS_W'(s));
    assign second_full = hit_full && full_pend_q[s];
    assign expire      = epoch && (delay_q[s] == DelayW'(1));
    assign set         = hit_now || second_full || expire;

    // A set in the same cycle as an acknowledging commit wins
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_req[s] <= 1'b0;
      end else if (reset) begin
        ack_req[s] <= 1'b0;
      end else if (set) begin
        ack_req[s] <= 1'b1;
      end else if (acked[s]) begin
        ack_req[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        full_pend_q[s] <= 1'b0;
      end else if (reset || set || acked[s]) begin
        full_pend_q[s] <= 1'b0;
      end else if (hit_full) begin
        full_pend_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_q[s] <= '0;
      end else if (reset || set || (acked[s] && !hit_data)) begin
        delay_q[s] <= '0;
      end else if (hit_data && (delay_q[s] == '0)) begin
        delay_q[s] <= DelayW'(GY_TRX_DELACK_EPOCHS);
      end else if (epoch && (delay_q[s] != '0)) begin
        delay_q[s] <= delay_q[s] - 1'b1;
      end
    end
  end

endmodule
