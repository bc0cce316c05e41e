// =============================================================================
// gy_tcprx_ooo_runs.sv : Held-run table with its write and read ports
// =============================================================================

module gy_tcprx_ooo_runs
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned PORTS    = GY_MAX_PORTS,
    parameter int unsigned SESSIONS = GY_MAX_SESSIONS,
    localparam int unsigned PortW   = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned SessW   = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // write ports, one merge and one drain end per port
    input logic         [PORTS-1:0] merge_we,
    input gy_sess_t     [PORTS-1:0] merge_session,
    input gy_ooo_runs_t [PORTS-1:0] merge_runs,
    input gy_ooo_end_t  [PORTS-1:0] drain_end,
    input logic         [PORTS-1:0] end_next,
    input logic         [PORTS-1:0] end_drop,
    input logic                     reset_valid,
    input gy_sess_t                 reset_session,

    // first-run checks
    input logic     [PORTS-1:0] check_valid,
    input gy_sess_t [PORTS-1:0] check_session,
    input logic     [PORTS-1:0] check_ready,
    input logic     [PORTS-1:0] end_check_valid,
    input gy_sess_t [PORTS-1:0] end_check_session,
    input logic     [PORTS-1:0] end_check_ready,

    // read ports, one per port and one for the release check
    input  gy_seq_t      [SESSIONS-1:0] rcv_nxt,
    input  gy_sess_t     [   PORTS-1:0] rd_session,
    output gy_ooo_runs_t [   PORTS-1:0] rd_runs,
    output gy_seq_t      [   PORTS-1:0] rd_rcv_nxt,
    input  logic         [   SessW-1:0] rel_session,
    output gy_ooo_runs_t                rel_runs,

    output gy_ooo_runs_t [SESSIONS-1:0]            runs,
    output logic         [SESSIONS-1:0]            ready,
    output logic         [SESSIONS-1:0][PortW-1:0] port,
    output logic         [SESSIONS-1:0]            written
);

  // ============================================================================
  // Rows
  // ============================================================================

  gy_seq_t [PORTS-1:0] end_rcv_nxt;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      end_rcv_nxt[p] = drain_end[p].rcv_nxt;
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_row
    logic [PORTS-1:0] merge_hit;
    logic [PORTS-1:0] end_hit;
    logic             reset_hit;
    logic             check_hit;
    logic             check_value;

    // Checks of one session from two ports never meet, and the last one
    // listed is taken
    always_comb begin
      check_hit   = 1'b0;
      check_value = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        merge_hit[p] = merge_we[p] && (merge_session[p] == GY_SESS_W'(s));
        end_hit[p]   = drain_end[p].valid && (drain_end[p].session == GY_SESS_W'(s));
        if (end_check_valid[p] && (end_check_session[p] == GY_SESS_W'(s))) begin
          check_hit   = 1'b1;
          check_value = end_check_ready[p];
        end
        if (check_valid[p] && (check_session[p] == GY_SESS_W'(s))) begin
          check_hit   = 1'b1;
          check_value = check_ready[p];
        end
      end
    end

    assign reset_hit = reset_valid && (reset_session == GY_SESS_W'(s));

    // The drop decision is registered in every row one cycle before the end
    // rather than once for all rows, because one flop would drive the write
    // select of all sessions
    logic [PORTS-1:0] end_pop_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_pop_q <= '0;
      end else begin
        for (int p = 0; p < PORTS; p++) begin
          end_pop_q[p] <= end_next[p] && end_drop[p] && (drain_end[p].session == GY_SESS_W'(s));
        end
      end
    end

    gy_tcprx_ooo_row #(
        .PORTS(PORTS)
    ) u_row (
        .clk        (clk),
        .rst_n      (rst_n),
        .merge_hit  (merge_hit),
        .merge_runs (merge_runs),
        .end_hit    (end_hit),
        .end_pop    (end_pop_q),
        .end_rcv_nxt(end_rcv_nxt),
        .reset_hit  (reset_hit),
        .check_hit  (check_hit),
        .check_ready(check_value),
        .runs       (runs[s]),
        .ready      (ready[s]),
        .port       (port[s]),
        .written    (written[s])
    );
  end

  // ============================================================================
  // Read ports
  // ============================================================================
  // Each port is an AND-OR over the rows with a decoded select rather than
  // a binary multiplexer tree, which maps to about half the cells

  function automatic gy_ooo_runs_t read_runs(input logic [SESSIONS-1:0] sel,
                                             input gy_ooo_runs_t [SESSIONS-1:0] rows);
    gy_ooo_runs_t value;
    value = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      value = value | (rows[s] & {$bits(gy_ooo_runs_t) {sel[s]}});
    end
    return value;
  endfunction

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [SESSIONS-1:0] sel;
      sel = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        sel[s] = (rd_session[p] == GY_SESS_W'(s));
      end
      rd_runs[p]    = read_runs(sel, runs);
      rd_rcv_nxt[p] = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        rd_rcv_nxt[p] = rd_rcv_nxt[p] | (rcv_nxt[s] & {GY_SEQ_W{sel[s]}});
      end
    end
  end

  always_comb begin
    logic [SESSIONS-1:0] sel;
    for (int s = 0; s < SESSIONS; s++) begin
      sel[s] = (rel_session == SessW'(s));
    end
    rel_runs = read_runs(sel, runs);
  end

endmodule
