// =============================================================================
// gy_tcprx_ooo_row.sv : Held runs and drain readiness of one session
// =============================================================================

module gy_tcprx_ooo_row
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter  int unsigned PORTS = GY_MAX_PORTS,
    localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // writes
    input logic         [PORTS-1:0] merge_hit,
    input gy_ooo_runs_t [PORTS-1:0] merge_runs,
    input logic         [PORTS-1:0] end_hit,
    input logic         [PORTS-1:0] end_pop,
    input gy_seq_t      [PORTS-1:0] end_rcv_nxt,
    input logic                     reset_hit,

    // first-run check
    input logic check_hit,
    input logic check_ready,

    output gy_ooo_runs_t             runs,
    output logic                     ready,
    output logic         [PortW-1:0] port,
    output logic                     written
);

  localparam int unsigned Runs = GY_OOO_RUNS;

  gy_ooo_runs_t             runs_q;
  logic                     ready_q;
  logic         [PortW-1:0] port_q;

  // ---- Write select ----------------------------------------------------------
  // A session reset wins, then a merge, then a drain end. A drain end either
  // drops the first run or moves its start up to the new RCV.NXT.

  logic                     merge_any;
  logic                     end_any;
  logic                     pop;
  gy_seq_t                  trim_seq;
  gy_ooo_runs_t             merge_data;
  logic         [PortW-1:0] merge_port;
  gy_ooo_runs_t             runs_next;

  always_comb begin
    merge_any  = 1'b0;
    merge_data = merge_runs[0];
    merge_port = '0;
    end_any    = 1'b0;
    pop        = 1'b0;
    trim_seq   = end_rcv_nxt[0];
    for (int p = 0; p < PORTS; p++) begin
      if (merge_hit[p]) begin
        merge_any  = 1'b1;
        merge_data = merge_runs[p];
        merge_port = PortW'(p);
      end
      if (end_hit[p]) begin
        end_any  = 1'b1;
        pop      = end_pop[p];
        trim_seq = end_rcv_nxt[p];
      end
    end
  end

  always_comb begin
    runs_next = runs_q;
    if (reset_hit) begin
      for (int i = 0; i < Runs; i++) begin
        runs_next[i].valid = 1'b0;
      end
    end else if (merge_any) begin
      runs_next = merge_data;
    end else if (end_any && pop) begin
      for (int i = 0; i < Runs - 1; i++) begin
        runs_next[i] = runs_q[i+1];
      end
      runs_next[Runs-1].valid = 1'b0;
    end else if (end_any) begin
      runs_next[0].seq = trim_seq;
    end
  end

  assign written = reset_hit || merge_any || end_any;

  // ---- Registers -------------------------------------------------------------
  // Only the valid bits are reset, and a session reset clears them alone,
  // because no reader looks at the sequence numbers of a run that is not
  // valid.

  logic [Runs-1:0] valid_q;
  gy_seq_t [Runs-1:0] seq_q;
  gy_seq_t [Runs-1:0] fin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (written) begin
      for (int i = 0; i < Runs; i++) begin
        valid_q[i] <= runs_next[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (written) begin
      for (int i = 0; i < Runs; i++) begin
        seq_q[i] <= runs_next[i].seq;
        fin_q[i] <= runs_next[i].fin;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Runs; i++) begin
      runs_q[i].valid = valid_q[i];
      runs_q[i].seq   = seq_q[i];
      runs_q[i].fin   = fin_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
    end else if (merge_any) begin
      port_q <= merge_port;
    end
  end

  // The first run starts at or below RCV.NXT. The flag is cleared in the
  // cycle after a write and set from the check that follows every change of
  // the runs or of RCV.NXT.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (written || check_hit) begin
      ready_q <= !written && check_ready;
    end
  end

  assign runs  = runs_q;
  assign ready = ready_q;
  assign port  = port_q;

endmodule
