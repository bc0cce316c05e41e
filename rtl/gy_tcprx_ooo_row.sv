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
  // A session reset wins, then a merge, then a drain end, and between ports
  // the last one listed. A drain end either drops the first run or moves its
  // start up to the new RCV.NXT. The selects are made one-hot here, so every
  // register bit below is a plain AND-OR of its sources.

  logic         [PORTS-1:0] take_merge;
  logic         [PORTS-1:0] take_end;
  logic                     merge_any;
  logic                     end_any;
  logic                     pop;
  logic                     take_drop;
  logic                     take_trim;
  logic                     keep_runs;
  logic                     keep_valid;
  logic         [PortW-1:0] merge_port;
  gy_seq_t                  trim_seq;

  always_comb begin
    take_merge = '0;
    take_end   = '0;
    merge_any  = 1'b0;
    end_any    = 1'b0;
    merge_port = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (merge_hit[p] && !merge_any) begin
        take_merge[p] = !reset_hit;
        merge_port    = PortW'(p);
      end
      if (end_hit[p] && !end_any) begin
        take_end[p] = 1'b1;
      end
      merge_any = merge_any || merge_hit[p];
      end_any   = end_any || end_hit[p];
    end

    pop      = 1'b0;
    trim_seq = '0;
    for (int p = 0; p < PORTS; p++) begin
      pop      = pop || (take_end[p] && end_pop[p]);
      trim_seq = trim_seq | (end_rcv_nxt[p] & {GY_SEQ_W{take_end[p]}});
    end

    take_drop  = end_any && pop && !merge_any && !reset_hit;
    take_trim  = end_any && !pop && !merge_any && !reset_hit;
    keep_runs  = !(merge_any && !reset_hit) && !take_drop;
    keep_valid = keep_runs && !reset_hit;
  end

  assign written = reset_hit || merge_any || end_any;

  // ---- Registers -------------------------------------------------------------
  // Only the valid bits are reset, and a session reset clears them alone,
  // because no reader looks at the sequence numbers of a run that is not
  // valid. A dropped first run shifts the others down, and the last run
  // keeps its numbers with its valid bit cleared.

  logic    [Runs-1:0] valid_q;
  gy_seq_t [Runs-1:0] seq_q;
  gy_seq_t [Runs-1:0] fin_q;
  logic    [Runs-1:0] valid_d;
  gy_seq_t [Runs-1:0] seq_d;
  gy_seq_t [Runs-1:0] fin_d;

  always_comb begin
    for (int i = 0; i < Runs; i++) begin
      logic    shift_valid;
      gy_seq_t shift_seq;
      gy_seq_t shift_fin;
      logic    keep_seq;
      logic    keep_fin;
      shift_valid = (i < Runs - 1) ? valid_q[(i+1)%Runs] : 1'b0;
      shift_seq   = (i < Runs - 1) ? seq_q[(i+1)%Runs] : '0;
      shift_fin   = (i < Runs - 1) ? fin_q[(i+1)%Runs] : '0;
      keep_seq    = (i < Runs - 1) ? keep_runs : (keep_runs || take_drop);
      keep_fin    = keep_seq;
      if (i == 0) begin
        keep_seq = keep_runs && !take_trim;
      end

      valid_d[i] = (valid_q[i] && keep_valid) || (shift_valid && take_drop);
      seq_d[i]   = (seq_q[i] & {GY_SEQ_W{keep_seq}}) | (shift_seq & {GY_SEQ_W{take_drop}});
      fin_d[i]   = (fin_q[i] & {GY_SEQ_W{keep_fin}}) | (shift_fin & {GY_SEQ_W{take_drop}});
      if (i == 0) begin
        seq_d[i] = seq_d[i] | (trim_seq & {GY_SEQ_W{take_trim}});
      end
      for (int p = 0; p < PORTS; p++) begin
        valid_d[i] = valid_d[i] || (merge_runs[p][i].valid && take_merge[p]);
        seq_d[i]   = seq_d[i] | (merge_runs[p][i].seq & {GY_SEQ_W{take_merge[p]}});
        fin_d[i]   = fin_d[i] | (merge_runs[p][i].fin & {GY_SEQ_W{take_merge[p]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    seq_q <= seq_d;
    fin_q <= fin_d;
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
