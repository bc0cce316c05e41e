// =============================================================================
// gy_rtx_merge.sv : Retransmit append merge and word write queue
// =============================================================================

module gy_rtx_merge
  import gy_pkg::*;
#(
    parameter  int unsigned SESSIONS    = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned WORD_BYTES  = GY_RING_WORD_BYTES,
    localparam int unsigned WORD_W      = WORD_BYTES * 8,
    localparam int unsigned OFF_W       = $clog2(WORD_BYTES),
    localparam int unsigned RING_WORDS  = GY_RING_BYTES / GY_RING_WORD_BYTES,
    localparam int unsigned WORD_IDX_W  = $clog2(RING_WORDS),
    localparam int unsigned ADDR_W      = SESS_IDX_W + WORD_IDX_W,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Append beats ----------------------------------------------------------
    input gy_rtx_append_t txspec_rtx_append,

    // ---- RAM arbiter -----------------------------------------------------------
    output logic              merge_arb_req,
    output logic              merge_arb_refill,
    output logic              merge_arb_write,
    output logic [ADDR_W-1:0] merge_arb_addr,
    output logic [WORD_W-1:0] merge_arb_wdata,
    input  logic              arb_merge_grant,
    input  logic [WORD_W-1:0] ram_rdata,

    // ---- Status ----------------------------------------------------------------
    output logic     [COUNT_W-1:0] merge_queue_count,
    output logic     [        1:0] merge_queue_push,
    output logic                   merge_busy_valid,
    output gy_sess_t               merge_busy_session
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  // A queued word whose low bytes belong to an earlier append of the session
  // is read back from the ring and merged before it is written whole.
  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] mask;
    logic                  merge;
  } entry_t;

  // ---- Open word -------------------------------------------------------------
  logic                      open_valid_q;
  logic   [  SESS_IDX_W-1:0] open_session_q;
  logic   [  WORD_IDX_W-1:0] open_word_q;
  logic   [       OFF_W-1:0] open_fill_q;
  logic   [      WORD_W-1:0] open_data_q;
  logic   [  WORD_BYTES-1:0] open_mask_q;

  logic                      beat_valid;
  logic                      beat_first;
  logic                      beat_cont;
  logic   [  SESS_IDX_W-1:0] beat_session;
  logic   [  WORD_IDX_W-1:0] beat_word;
  logic   [       OFF_W-1:0] beat_off;
  logic   [             7:0] beat_lanes;
  logic   [  WORD_BYTES-1:0] base_mask;
  logic   [    2*WORD_W-1:0] ins_data;
  logic   [2*WORD_BYTES-1:0] ins_mask;
  logic   [    2*WORD_W-1:0] win_data;
  logic   [2*WORD_BYTES-1:0] win_mask;
  logic   [         OFF_W:0] end_off;
  logic                      word_end;
  logic   [  WORD_IDX_W-1:0] next_word;
  logic   [  WORD_IDX_W-1:0] new_word;
  logic   [      WORD_W-1:0] new_data;
  logic   [  WORD_BYTES-1:0] new_mask;
  logic                      push_full;
  logic                      push_tail;
  entry_t                    entry_full;
  entry_t                    entry_tail;

  assign beat_valid = txspec_rtx_append.valid;
  assign beat_first = txspec_rtx_append.first;
  assign beat_session = beat_first ? txspec_rtx_append.session[SESS_IDX_W-1:0] : open_session_q;

  // A first beat that lands exactly at the open word's fill point continues it
  assign beat_cont = open_valid_q
                   && (txspec_rtx_append.session[SESS_IDX_W-1:0] == open_session_q)
                   && (txspec_rtx_append.seq[OFF_W+WORD_IDX_W-1:0] == {open_word_q, open_fill_q});

  assign beat_word = beat_first ? txspec_rtx_append.seq[OFF_W+:WORD_IDX_W] : open_word_q;
  assign beat_off = beat_first ? txspec_rtx_append.seq[OFF_W-1:0] : open_fill_q;
  assign beat_lanes = 8'((16'd1 << txspec_rtx_append.bytes) - 16'd1);
  assign base_mask = (beat_first && !beat_cont) ? '0 : open_mask_q;

  // Beat bytes placed at the fill point of a two-word window
  assign ins_data = {{(2 * WORD_W - 64) {1'b0}}, txspec_rtx_append.data} << {beat_off, 3'b000};
  assign ins_mask = {{(2 * WORD_BYTES - 8) {1'b0}}, beat_lanes} << beat_off;

  always_comb begin
    for (int b = 0; b < 2 * WORD_BYTES; b++) begin
      if (ins_mask[b]) begin
        win_data[8*b+:8] = ins_data[8*b+:8];
      end else if (b < WORD_BYTES) begin
        win_data[8*b+:8] = open_data_q[8*b+:8];
      end else begin
        win_data[8*b+:8] = 8'h00;
      end
    end
  end

  assign win_mask         = ins_mask | {{WORD_BYTES{1'b0}}, base_mask};
  assign end_off          = {1'b0, beat_off} + (OFF_W + 1)'(txspec_rtx_append.bytes);
  assign word_end         = end_off[OFF_W];
  assign next_word        = beat_word + 1'b1;

  assign new_word         = word_end ? next_word : beat_word;
  assign new_data         = word_end ? win_data[WORD_W+:WORD_W] : win_data[WORD_W-1:0];
  assign new_mask         = word_end ? win_mask[WORD_BYTES+:WORD_BYTES] : win_mask[WORD_BYTES-1:0];

  // Full word when the beat reaches the word end, tail word at the last beat
  assign push_full        = beat_valid && word_end;
  assign push_tail        = beat_valid && txspec_rtx_append.last && (end_off[OFF_W-1:0] != '0);

  assign entry_full.addr  = {beat_session, beat_word};
  assign entry_full.data  = win_data[WORD_W-1:0];
  assign entry_full.mask  = win_mask[WORD_BYTES-1:0];
  assign entry_full.merge = !win_mask[0];

  assign entry_tail.addr  = {beat_session, new_word};
  assign entry_tail.data  = new_data;
  assign entry_tail.mask  = new_mask;
  assign entry_tail.merge = !new_mask[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q   <= 1'b0;
      open_session_q <= '0;
      open_word_q    <= '0;
      open_fill_q    <= '0;
      open_mask_q    <= '0;
    end else if (beat_valid) begin
      open_valid_q   <= 1'b1;
      open_session_q <= beat_session;
      open_word_q    <= new_word;
      open_fill_q    <= end_off[OFF_W-1:0];
      open_mask_q    <= new_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      open_data_q <= new_data;
    end
  end

  // ---- Write queue -----------------------------------------------------------
  entry_t              queue_q      [QUEUE_DEPTH];
  logic   [   PTR_W:0] wr_ptr_q;
  logic   [   PTR_W:0] rd_ptr_q;
  logic   [   PTR_W:0] tail_ptr;
  logic   [ PTR_W-1:0] rd_idx;
  logic                refill_q;
  logic                pop;
  logic                refill_issue;
  entry_t              head;
  logic   [WORD_W-1:0] merged_data;

  assign rd_idx            = rd_ptr_q[PTR_W-1:0];
  assign tail_ptr          = wr_ptr_q + (PTR_W + 1)'(push_full);
  assign head              = queue_q[rd_idx];

  assign merge_queue_count = COUNT_W'(wr_ptr_q - rd_ptr_q);
  assign merge_queue_push  = 2'(push_full) + 2'(push_tail);

  // A word that needs the ring's low bytes is read first. The write follows
  // in the next cycle with the merged word, and the arbiter always grants it,
  // because only one read returns per cycle.
  assign merge_arb_req     = (merge_queue_count != '0);
  assign merge_arb_refill  = refill_q;
  assign merge_arb_write   = refill_q || !head.merge;
  assign merge_arb_addr    = head.addr;
  assign merge_arb_wdata   = refill_q ? merged_data : head.data;

  assign pop               = arb_merge_grant && merge_arb_write;
  assign refill_issue      = arb_merge_grant && !merge_arb_write;

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      merged_data[8*b+:8] = head.mask[b] ? head.data[8*b+:8] : ram_rdata[8*b+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_full || push_tail) begin
      wr_ptr_q <= tail_ptr + (PTR_W + 1)'(push_tail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // Read-back in flight: the ring word arrives in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= refill_issue;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (push_full && (PTR_W'(i) == wr_ptr_q[PTR_W-1:0])) begin
        queue_q[i] <= entry_full;
      end else if (push_tail && (PTR_W'(i) == tail_ptr[PTR_W-1:0])) begin
        queue_q[i] <= entry_tail;
      end
    end
  end

  // ---- Status ----------------------------------------------------------------
  assign merge_busy_valid   = beat_valid;
  assign merge_busy_session = gy_sess_t'(beat_session);

  logic unused_append;
  assign unused_append = ^{txspec_rtx_append.seq[GY_SEQ_W-1:OFF_W+WORD_IDX_W],
                           txspec_rtx_append.session};

endmodule
