// =============================================================================
// gy_ordtab_disp.sv : Venue record queues per port and bank
// =============================================================================

module gy_ordtab_disp
  import gy_pkg::*;
  import gy_ordtab_pkg::*;
#(
    parameter  int unsigned PORTS = GY_LARGE_PORTS,
    parameter  int unsigned BANKS = 2,
    parameter  int unsigned SET_W = $clog2(GY_LARGE_ORDERS / OT_WAYS),
    localparam int unsigned PTR_W = OT_DISP_PTR_W
) (
    input logic clk,
    input logic rst_n,
    input logic ordtab_init_done,

    // ---- Records from the deframer ---------------------------------------------
    input  logic     [PORTS-1:0] frame_ordtab_rec_valid,
    input  gy_vrec_t [PORTS-1:0] frame_ordtab_rec,
    output logic     [PORTS-1:0] ordtab_frame_rec_ready,

    // ---- Queue heads to the bank pipelines -----------------------------------------
    output logic     [BANKS-1:0][PORTS-1:0] disp_pipe_rec_valid,
    output gy_vrec_t [BANKS-1:0][PORTS-1:0] disp_pipe_rec,
    input  logic     [BANKS-1:0][PORTS-1:0] pipe_disp_rec_ready,

    // ---- Status ----------------------------------------------------------------------
    output logic [BANKS-1:0][PORTS-1:0][PTR_W:0] disp_count
);

  // ---- Bank of each presented record ---------------------------------------------
  logic [PORTS-1:0][BANKS-1:0] rec_bank;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rec_bank[p] = '0;
      rec_bank[p][ot_bank(ot_hash(frame_ordtab_rec[p].clid, SET_W), BANKS)] = 1'b1;
    end
  end

  // ---- Queues ----------------------------------------------------------------------
  logic [BANKS-1:0][PORTS-1:0] queue_room;

  // A record leaves the deframer FIFO only into a queue with room, so the
  // deframer room count stays exact and no record is dropped here.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      gy_vrec_t             queue_q       [OT_DISP_DEPTH];
      logic     [PTR_W-1:0] queue_wr_q;
      logic     [PTR_W-1:0] queue_rd_q;
      logic     [  PTR_W:0] queue_count_q;
      logic                 queue_push;
      logic                 queue_pop;

      assign queue_room[b][p] = (queue_count_q != (PTR_W + 1)'(OT_DISP_DEPTH));
      assign queue_push = frame_ordtab_rec_valid[p] && ordtab_frame_rec_ready[p] && rec_bank[p][b];
      assign queue_pop = disp_pipe_rec_valid[b][p] && pipe_disp_rec_ready[b][p];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_count_q <= '0;
          queue_wr_q    <= '0;
          queue_rd_q    <= '0;
        end else begin
          queue_count_q <= queue_count_q + (PTR_W + 1)'(queue_push) - (PTR_W + 1)'(queue_pop);
          if (queue_push) begin
            queue_wr_q <= queue_wr_q + 1'b1;
          end
          if (queue_pop) begin
            queue_rd_q <= queue_rd_q + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (queue_push) begin
          queue_q[queue_wr_q] <= frame_ordtab_rec[p];
        end
      end

      assign disp_pipe_rec_valid[b][p] = (queue_count_q != '0);
      assign disp_pipe_rec[b][p]       = queue_q[queue_rd_q];
      assign disp_count[b][p]          = queue_count_q;
    end : g_port
  end : g_bank

  // ---- Deframer handshake ------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      ordtab_frame_rec_ready[p] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (rec_bank[p][b] && queue_room[b][p]) begin
          ordtab_frame_rec_ready[p] = ordtab_init_done && frame_ordtab_rec_valid[p];
        end
      end
    end
  end

endmodule
