// =============================================================================
// gy_txspec_append.sv : Payload buffer and append stream to the ring
// =============================================================================

module gy_txspec_append
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                 asm_app_mark,
    input logic                 asm_app_push,
    input logic          [63:0] asm_app_word,
    input gy_tx_commit_t        txspec_commit,

    output gy_rtx_append_t txspec_rtx_append
);

  // The buffer holds the payload of the frame being built and of committed
  // frames whose append has not finished. A committed frame holds at most 29
  // words and is drained before the next one commits plus 29 words, so 64
  // words never overflow. From 128 words the RAM wrapper builds the buffer
  // as a fakeregfile macro instead of flops.
  localparam int unsigned IndexW = $clog2(DEPTH);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned Jobs = 4;
  localparam int unsigned JobW = GY_SESS_W + GY_SEQ_W + GY_LEN_W;

  typedef logic [PtrW-1:0] ptr_t;

  // ---- Parameter checks ------------------------------------------------------
  if (DEPTH < 64 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $fatal(1, "gy_txspec_append: DEPTH %0d must be a power of two of at least 64", DEPTH);
  end

  typedef struct packed {
    gy_sess_t session;
    gy_seq_t  seq;
    gy_len_t  len;
  } job_t;

  // ---- Payload buffer --------------------------------------------------------------
  // Words of a frame are written from its mark. An abort moves the write
  // pointer back to the mark, so its words are never read.

  ptr_t wr_ptr_q;
  ptr_t mark_ptr_q;
  ptr_t rd_ptr_q;
  logic new_data_commit;
  logic rollback;

  assign new_data_commit = txspec_commit.valid && txspec_commit.commit && gy_txk_new_data(
      txspec_commit.kind
  );
  assign rollback = txspec_commit.valid && !txspec_commit.commit && gy_txk_new_data(
      txspec_commit.kind
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      mark_ptr_q <= '0;
    end else begin
      if (rollback) begin
        wr_ptr_q <= mark_ptr_q;
      end else if (asm_app_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (asm_app_mark) begin
        mark_ptr_q <= wr_ptr_q;
      end
    end
  end

  logic        read;
  logic [63:0] read_data;

  gy_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr_q[IndexW-1:0]),
      .rdata(read_data),
      .we   (asm_app_push),
      .waddr(wr_ptr_q[IndexW-1:0]),
      .wdata(asm_app_word)
  );

  // ---- Jobs ----------------------------------------------------------------------------
  // A commit that finds the stream idle starts it in the next cycle; one that
  // finds it busy waits in the job queue.

  logic active_q;
  job_t job_q;
  ptr_t words_left_q;
  logic job_push;
  logic job_pop;
  logic job_full;
  logic job_empty;
  logic [$clog2(Jobs):0] job_count;
  logic [$clog2(Jobs):0] job_committed;
  job_t job_head;
  job_t job_in;
  logic start;
  logic emit;
  job_t cur_job;
  ptr_t cur_left;
  logic cur_last;

  assign job_in.session = txspec_commit.session;
  assign job_in.seq     = txspec_commit.seq;
  assign job_in.len     = txspec_commit.len;

  gy_fifo #(
      .WIDTH(JobW),
      .DEPTH(Jobs)
  ) u_jobs (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (job_push),
      .push_data      (job_in),
      .full           (job_full),
      .pop            (job_pop),
      .pop_data       (job_head),
      .empty          (job_empty),
      .count          (job_count),
      .committed_count(job_committed),
      .mark           (1'b0),
      .rollback       (1'b0),
      .commit         (1'b0)
  );

  // One word leaves in every cycle of a job, and the next job follows the
  // last word of the one before without a gap.
  assign start    = !active_q && (!job_empty || new_data_commit);
  assign emit     = active_q || start;
  assign job_pop  = start && !job_empty;
  assign job_push = new_data_commit && !(start && job_empty);
  assign cur_job  = active_q ? job_q : (job_empty ? job_in : job_head);
  assign cur_left = active_q ? words_left_q : ptr_t'((12'(cur_job.len) + 12'd7) >> 3);
  assign cur_last = (cur_left == ptr_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      words_left_q <= '0;
      rd_ptr_q     <= '0;
      job_q        <= '0;
    end else if (emit) begin
      active_q     <= !cur_last;
      words_left_q <= cur_left - 1'b1;
      rd_ptr_q     <= rd_ptr_q + 1'b1;
      job_q        <= cur_job;
      job_q.seq    <= cur_job.seq + 32'd8;
      job_q.len    <= cur_job.len - gy_len_t'(8);
    end
  end

  // ---- Append stream -------------------------------------------------------------------
  // The data comes from the buffer read of the cycle before, the rest from
  // flops set in that cycle.

  logic           out_valid_q;
  logic           out_first_q;
  logic           out_last_q;
  gy_sess_t       out_session_q;
  gy_seq_t        out_seq_q;
  logic     [3:0] out_bytes_q;

  assign read = emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_first_q   <= 1'b0;
      out_last_q    <= 1'b0;
      out_session_q <= '0;
      out_seq_q     <= '0;
      out_bytes_q   <= '0;
    end else begin
      out_valid_q <= emit;
      if (emit) begin
        out_first_q   <= !active_q;
        out_last_q    <= cur_last;
        out_session_q <= cur_job.session;
        out_seq_q     <= cur_job.seq;
        out_bytes_q   <= (cur_job.len >= gy_len_t'(8)) ? 4'd8 : 4'(cur_job.len);
      end
    end
  end

  assign txspec_rtx_append.valid   = out_valid_q;
  assign txspec_rtx_append.first   = out_first_q;
  assign txspec_rtx_append.last    = out_last_q;
  assign txspec_rtx_append.session = out_session_q;
  assign txspec_rtx_append.seq     = out_seq_q;
  assign txspec_rtx_append.bytes   = out_bytes_q;
  assign txspec_rtx_append.data    = read_data;

  logic unused_append;
  assign unused_append = ^{job_full, job_count, job_committed, txspec_commit.port,
                           txspec_commit.syn, txspec_commit.fin, txspec_commit.ack_num,
                           txspec_commit.sequenced, txspec_commit.vseq, txspec_commit.clid,
                           txspec_commit.status, txspec_commit.ts};

endmodule
