// =============================================================================
// gy_tcprx_ooo_wr.sv : Store word assembly and write queue of one port
// =============================================================================

module gy_tcprx_ooo_wr
  import gy_pkg::*;
  import gy_tcprx_pkg::*;
#(
    parameter int unsigned BLOCKS = 64,
    parameter int unsigned DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,

    input gy_ooo_beat_t ooo_beat,

    // block lookup and allocation
    output logic                      word_valid,
    output gy_ooo_word_t              word,
    input  logic                      alloc_ok,
    input  logic [$clog2(BLOCKS)-1:0] alloc_block,
    output logic                      alloc_fail,

    // read-modify-write requests
    output logic                      rmw_req,
    output gy_ooo_word_t              rmw_word,
    output logic [$clog2(BLOCKS)-1:0] rmw_block,
    input  logic                      rmw_grant,

    output logic busy,
    output logic overflow
);

  localparam int unsigned Lanes = GY_OOO_LANES;
  localparam int unsigned BlockW = $clog2(BLOCKS);
  localparam int unsigned PtrW = $clog2(DEPTH);

  // ---- Beat in sequence lanes ------------------------------------------------
  // Wire lane j holds sequence base + j. Lanes that pass the end of word
  // base[31:5] belong to the next word.

  logic         [Lanes-1:0]      part0_mask;
  logic         [Lanes-1:0]      part1_mask;
  logic         [Lanes-1:0][7:0] part0_data;
  logic         [Lanes-1:0][7:0] part1_data;
  gy_ooo_wnum_t                  wnum0;
  logic         [        4:0]    shift;

  assign wnum0 = ooo_beat.base[GY_SEQ_W-1:5];
  assign shift = ooo_beat.base[4:0];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [5:0] j0;
      logic [5:0] j1;
      j0             = 6'(l) - 6'(shift);
      j1             = 6'(l) + 6'd32 - 6'(shift);
      part0_mask[l]  = 1'b0;
      part1_mask[l]  = 1'b0;
      part0_data[l]  = ooo_beat.data[8*j0[2:0]+:8];
      part1_data[l]  = ooo_beat.data[8*j1[2:0]+:8];
      if (j0 < 6'd8) begin
        part0_mask[l] = ooo_beat.keep[j0[2:0]];
      end
      if (j1 < 6'd8) begin
        part1_mask[l] = ooo_beat.keep[j1[2:0]];
      end
    end
  end

  // ---- Current word ----------------------------------------------------------
  // A beat completes at most one word. The last beat's own word is flushed
  // one cycle later, before the next frame's first beat can arrive.

  gy_ooo_word_t cur_q;
  logic         cur_valid_q;
  gy_ooo_word_t merged;
  gy_ooo_word_t flush_q;
  logic         flush_valid_q;
  logic         spill;
  logic         ends_word;
  logic         push_cur;

  always_comb begin
    merged         = cur_q;
    merged.session = ooo_beat.session;
    merged.wnum    = wnum0;
    if (!cur_valid_q || ooo_beat.first) begin
      merged.mask = '0;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (part0_mask[l]) begin
        merged.mask[l] = 1'b1;
        merged.data[l] = part0_data[l];
      end
    end
  end

  // A beat whose lanes reach lane 31 of the word completes it
  assign ends_word = (shift >= 5'd24);
  assign spill     = ooo_beat.valid && (part1_mask != '0);
  assign push_cur  = ooo_beat.valid && (ends_word || ooo_beat.last) && (merged.mask != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (ooo_beat.valid) begin
      cur_valid_q <= !ooo_beat.last && (spill || !ends_word);
    end
  end

  always_ff @(posedge clk) begin
    if (ooo_beat.valid) begin
      if (spill) begin
        cur_q.session <= ooo_beat.session;
        cur_q.wnum    <= wnum0 + 1'b1;
        cur_q.mask    <= part1_mask;
        cur_q.data    <= part1_data;
      end else begin
        cur_q <= merged;
      end
    end
  end

  // The spilled word of a last beat goes out in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= ooo_beat.valid && ooo_beat.last && spill;
    end
  end

  always_ff @(posedge clk) begin
    if (ooo_beat.valid && ooo_beat.last && spill) begin
      flush_q.session <= ooo_beat.session;
      flush_q.wnum    <= wnum0 + 1'b1;
      flush_q.mask    <= part1_mask;
      flush_q.data    <= part1_data;
    end
  end

  assign word_valid = push_cur || flush_valid_q;
  assign word       = push_cur ? merged : flush_q;

  // ---- Allocation result -----------------------------------------------------
  // A word that finds no block drops the whole frame at its merge. The first
  // beat of the next frame restarts the flag from its own word, because a
  // frame of one beat pushes its only word in that cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_fail <= 1'b0;
    end else if (ooo_beat.valid && ooo_beat.first) begin
      alloc_fail <= word_valid && !alloc_ok;
    end else if (word_valid && !alloc_ok) begin
      alloc_fail <= 1'b1;
    end
  end

  // ---- Write queue -----------------------------------------------------------

  gy_ooo_word_t              queue_word_q [DEPTH];
  logic         [BlockW-1:0] queue_block_q[DEPTH];
  logic         [  PtrW:0]   wr_ptr_q;
  logic         [  PtrW:0]   rd_ptr_q;
  logic                      push;
  logic                      empty;

  assign push  = word_valid && alloc_ok;
  assign empty = (wr_ptr_q == rd_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (rmw_grant) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_word_q[wr_ptr_q[PtrW-1:0]]  <= word;
      queue_block_q[wr_ptr_q[PtrW-1:0]] <= alloc_block;
    end
  end

  assign rmw_req   = !empty;
  assign rmw_word  = queue_word_q[rd_ptr_q[PtrW-1:0]];
  assign rmw_block = queue_block_q[rd_ptr_q[PtrW-1:0]];

  assign busy      = cur_valid_q || flush_valid_q || !empty;
  assign overflow  = push && ((wr_ptr_q - rd_ptr_q) == (PtrW + 1)'(DEPTH));

endmodule
