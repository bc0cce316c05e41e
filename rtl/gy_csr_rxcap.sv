// =============================================================================
// gy_csr_rxcap.sv : Host receive capture of one port
// =============================================================================

module gy_csr_rxcap
  import gy_pkg::*;
  import gy_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gy_rx_beat_t    mac_rxparse_beat,
    input gy_rx_verdict_t rxparse_verdict,
    input gy_ts_t         time_frame_rx_ts,

    // ---- Reader -------------------------------------------------------------
    output logic                rxcap_rxq_desc_valid,
    output gy_hrx_desc_t        rxcap_rxq_desc,
    input  logic                rxq_rxcap_desc_pop,
    input  logic                rxq_rxcap_rd_en,
    input  gy_hrx_ptr_t         rxq_rxcap_rd_addr,
    output logic         [63:0] rxcap_rxq_rd_data,
    input  logic                rxq_rxcap_release,
    input  gy_hrx_ptr_t         rxq_rxcap_release_ptr,

    // ---- Counts -------------------------------------------------------------
    output logic rxcap_cnt_queued,
    output logic rxcap_cnt_dropped
);

  localparam int unsigned AddrW = GY_HRX_PTR_W - 1;
  localparam int unsigned Delay = 3;
  localparam int unsigned VerdictW = $bits(gy_host_e) + $bits(gy_rxdrop_e);
  localparam int unsigned VerdictCntW = 2;
  localparam int unsigned DescCntW = $clog2(GY_HRX_FRAMES) + 1;
  localparam gy_hrx_ptr_t StoreWords = gy_hrx_ptr_t'(GY_HRX_WORDS);

  typedef struct packed {
    gy_host_e   host;
    gy_rxdrop_e drop;
  } verdict_t;

  // ---- Beat delay -----------------------------------------------------------
  // Beats are held back three cycles, so the verdict of a frame, two cycles
  // after its eof beat, is known when that beat is written.

  gy_rx_beat_t [Delay-1:0] beat_q;
  gy_rx_beat_t             beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[Delay-2:0], mac_rxparse_beat};
    end
  end

  assign beat = beat_q[Delay-1];

  // ---- Verdicts -------------------------------------------------------------

  verdict_t                   verdict_in;
  logic     [   VerdictW-1:0] verdict_head;
  verdict_t                   verdict;
  logic                       verdict_full;
  logic                       verdict_empty;
  logic                       verdict_pop;
  logic     [VerdictCntW-1:0] verdict_count;
  logic     [VerdictCntW-1:0] verdict_committed;

  assign verdict_in.host = rxparse_verdict.host;
  assign verdict_in.drop = rxparse_verdict.drop;

  gy_fifo #(
      .WIDTH (VerdictW),
      .DEPTH (2),
      .COMMIT(1'b0)
  ) u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (rxparse_verdict.valid),
      .push_data      (verdict_in),
      .full           (verdict_full),
      .pop            (verdict_pop),
      .pop_data       (verdict_head),
      .empty          (verdict_empty),
      .count          (verdict_count),
      .committed_count(verdict_committed),
      .mark           (1'b0),
      .rollback       (1'b0),
      .commit         (1'b0)
  );

  assign verdict = verdict_t'(verdict_head);

  // ---- Frame write ----------------------------------------------------------
  // Every frame is written raw, lanes unshifted, and rolled back at its eof
  // beat unless it is a good host frame. A frame that finds the store or the
  // descriptor queue full is dropped whole.

  gy_hrx_ptr_t       wr_ptr_q;
  gy_hrx_ptr_t       start_q;
  gy_hrx_ptr_t       release_ptr_q;
  gy_hrx_ptr_t       frame_start;
  gy_hrx_ptr_t       wr_ptr_next;
  gy_len_t           bytes_q;
  gy_len_t           bytes_next;
  logic              overflow_q;
  logic              overflow_cur;
  logic              overflow_next;
  logic              lane4_q;
  gy_ts_t            ts_q;
  logic              store_full;
  logic              beat_has_data;
  logic              write;
  logic        [3:0] keep_count;
  logic              frame_end;
  logic              host_good;
  logic              desc_full;
  logic              keep_frame;

  assign beat_has_data = beat.valid && (beat.keep != '0);
  assign store_full    = ((wr_ptr_q - release_ptr_q) == StoreWords);
  assign overflow_cur  = !beat.sof && overflow_q;
  assign write         = beat_has_data && !overflow_cur && !store_full;
  assign overflow_next = overflow_cur || (beat_has_data && store_full);
  assign frame_start   = beat.sof ? wr_ptr_q : start_q;
  assign wr_ptr_next   = wr_ptr_q + gy_hrx_ptr_t'(write);

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) begin
      keep_count = keep_count + 4'(beat.keep[i]);
    end
  end

  // The count saturates so that a frame past 2047 bytes is never short
  always_comb begin
    logic [GY_LEN_W:0] sum;
    sum        = {1'b0, beat.sof ? gy_len_t'(0) : bytes_q} + (GY_LEN_W + 1)'(keep_count);
    bytes_next = sum[GY_LEN_W] ? '1 : sum[GY_LEN_W-1:0];
  end

  assign frame_end   = beat.valid && beat.eof;
  assign verdict_pop = frame_end;
  assign host_good   = (verdict.host != GY_HOST_NONE) && (verdict.drop == GY_RXDROP_NONE);
  assign keep_frame  = host_good && !overflow_next && !desc_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      start_q    <= '0;
      overflow_q <= 1'b0;
      bytes_q    <= '0;
      lane4_q    <= 1'b0;
    end else if (beat.valid) begin
      wr_ptr_q   <= (frame_end && !keep_frame) ? frame_start : wr_ptr_next;
      start_q    <= frame_start;
      overflow_q <= overflow_next;
      bytes_q    <= bytes_next;
      lane4_q    <= beat.sof ? beat.lane4 : lane4_q;
    end
  end

  // Stamped at the start character, which precedes the delayed sof beat
  always_ff @(posedge clk) begin
    if (beat.valid && beat.sof) begin
      ts_q <= time_frame_rx_ts;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ptr_q <= '0;
    end else if (rxq_rxcap_release) begin
      release_ptr_q <= rxq_rxcap_release_ptr;
    end
  end

  // ---- Store ----------------------------------------------------------------

  gy_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(GY_HRX_WORDS)
  ) u_store (
      .clk  (clk),
      .re   (rxq_rxcap_rd_en),
      .raddr(rxq_rxcap_rd_addr[AddrW-1:0]),
      .rdata(rxcap_rxq_rd_data),
      .we   (write),
      .waddr(wr_ptr_q[AddrW-1:0]),
      .wdata(beat.data)
  );

  // ---- Descriptors ----------------------------------------------------------

  gy_hrx_desc_t                            desc;
  logic         [$bits(gy_hrx_desc_t)-1:0] desc_head;
  logic                                    desc_empty;
  logic                                    desc_push;
  logic         [            DescCntW-1:0] desc_count;
  logic         [            DescCntW-1:0] desc_committed;

  assign desc_push   = frame_end && keep_frame;
  assign desc.start  = frame_start;
  assign desc.words  = wr_ptr_next - frame_start;
  assign desc.len    = bytes_next - gy_len_t'(GY_FCS_BYTES);
  assign desc.lane4  = beat.sof ? beat.lane4 : lane4_q;
  assign desc.reason = verdict.host;
  assign desc.ts     = ts_q;

  gy_fifo #(
      .WIDTH ($bits(gy_hrx_desc_t)),
      .DEPTH (GY_HRX_FRAMES),
      .COMMIT(1'b0)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (desc_push),
      .push_data      (desc),
      .full           (desc_full),
      .pop            (rxq_rxcap_desc_pop),
      .pop_data       (desc_head),
      .empty          (desc_empty),
      .count          (desc_count),
      .committed_count(desc_committed),
      .mark           (1'b0),
      .rollback       (1'b0),
      .commit         (1'b0)
  );

  assign rxcap_rxq_desc_valid = !desc_empty;
  assign rxcap_rxq_desc       = gy_hrx_desc_t'(desc_head);

  // ---- Counts ---------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxcap_cnt_queued  <= 1'b0;
      rxcap_cnt_dropped <= 1'b0;
    end else begin
      rxcap_cnt_queued  <= frame_end && keep_frame;
      rxcap_cnt_dropped <= frame_end && host_good && !keep_frame;
    end
  end

  logic unused_rxcap;
  assign unused_rxcap = ^{verdict_full, verdict_empty, verdict_count, verdict_committed,
                          desc_count, desc_committed, rxparse_verdict,
                          rxq_rxcap_rd_addr[AddrW]};

endmodule
