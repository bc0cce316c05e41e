// =============================================================================
// gy_session_cov.sv : cover points of gy_session
// =============================================================================

module gy_session_cov
  import gy_pkg::*;
#(
    parameter int unsigned SESSIONS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input gy_sess_hot_t [SESSIONS-1:0] session_hot
);

  localparam int unsigned States = 9;

  // ---- TCP state transitions -------------------------------------------------
  // seen[from][to] is set in a cycle in which any session moves from one
  // state to the other.

  gy_tcp_state_e [SESSIONS-1:0]         state_q;
  logic          [States-1:0][States-1:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {SESSIONS{GY_TCP_CLOSED}};
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        state_q[s] <= session_hot[s].tcp_state;
      end
    end
  end

  always_comb begin
    seen = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      if ((session_hot[s].tcp_state != state_q[s]) && (int'(state_q[s]) < States)
          && (int'(session_hot[s].tcp_state) < States)) begin
        seen[state_q[s]][session_hot[s].tcp_state] = 1'b1;
      end
    end
  end

  // Open and close
  c_closed_to_syn_sent :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_CLOSED][GY_TCP_SYN_SENT]);

  c_syn_sent_to_established :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_SYN_SENT][GY_TCP_ESTABLISHED]);

  c_syn_sent_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_SYN_SENT][GY_TCP_CLOSED]);

  c_established_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_ESTABLISHED][GY_TCP_CLOSED]);

  // Local close first
  c_established_to_fin_wait_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    seen[GY_TCP_ESTABLISHED][GY_TCP_FIN_WAIT_1]);

  c_fin_wait_1_to_fin_wait_2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_1][GY_TCP_FIN_WAIT_2]);

  c_fin_wait_1_to_closing :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_1][GY_TCP_CLOSING]);

  c_fin_wait_1_to_time_wait :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_1][GY_TCP_TIME_WAIT]);

  c_fin_wait_1_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_1][GY_TCP_CLOSED]);

  c_fin_wait_2_to_time_wait :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_2][GY_TCP_TIME_WAIT]);

  c_fin_wait_2_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_FIN_WAIT_2][GY_TCP_CLOSED]);

  c_closing_to_time_wait :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_CLOSING][GY_TCP_TIME_WAIT]);

  c_closing_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_CLOSING][GY_TCP_CLOSED]);

  c_time_wait_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_TIME_WAIT][GY_TCP_CLOSED]);

  // Venue close first
  c_established_to_close_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    seen[GY_TCP_ESTABLISHED][GY_TCP_CLOSE_WAIT]);

  c_close_wait_to_last_ack :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_CLOSE_WAIT][GY_TCP_LAST_ACK]);

  c_close_wait_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_CLOSE_WAIT][GY_TCP_CLOSED]);

  c_last_ack_to_closed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[GY_TCP_LAST_ACK][GY_TCP_CLOSED]);

endmodule

bind gy_session gy_session_cov #(.SESSIONS(SESSIONS)) u_session_cov (.*);
