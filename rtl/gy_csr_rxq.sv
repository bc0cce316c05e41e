// =============================================================================
// gy_csr_rxq.sv : Host receive queue, capture and stream out
// =============================================================================

module gy_csr_rxq
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter int unsigned PORTS = GY_LARGE_PORTS
) (
    input logic clk,
    input logic rst_n,

    input gy_rx_beat_t    [PORTS-1:0] mac_rxparse_beat,
    input gy_rx_verdict_t [PORTS-1:0] rxparse_verdict,
    input gy_ts_t         [PORTS-1:0] time_frame_rx_ts,

    // ---- Host stream --------------------------------------------------------
    output logic                    host_rx_tvalid,
    input  logic                    host_rx_tready,
    output logic             [63:0] host_rx_tdata,
    output logic             [ 7:0] host_rx_tkeep,
    output logic                    host_rx_tlast,
    output gy_host_rx_user_t        host_rx_tuser,

    // ---- Counts -------------------------------------------------------------
    output logic [PORTS-1:0] rxq_cnt_queued,
    output logic [PORTS-1:0] rxq_cnt_dropped
);

  localparam int unsigned OutCntW = $clog2(GY_HRX_OUT) + 1;

  // ---- Per-port capture -----------------------------------------------------

  logic         [PORTS-1:0]       desc_valid;
  gy_hrx_desc_t [PORTS-1:0]       desc;
  logic         [PORTS-1:0]       desc_pop;
  logic         [PORTS-1:0]       rd_en;
  gy_hrx_ptr_t                    rd_addr;
  logic         [PORTS-1:0][63:0] rd_data;
  logic         [PORTS-1:0]       release_valid;
  gy_hrx_ptr_t                    release_ptr;

  for (genvar p = 0; p < PORTS; p++) begin : g_cap
    gy_csr_rxcap u_rxcap (
        .clk                  (clk),
        .rst_n                (rst_n),
        .mac_rxparse_beat     (mac_rxparse_beat[p]),
        .rxparse_verdict      (rxparse_verdict[p]),
        .time_frame_rx_ts     (time_frame_rx_ts[p]),
        .rxcap_rxq_desc_valid (desc_valid[p]),
        .rxcap_rxq_desc       (desc[p]),
        .rxq_rxcap_desc_pop   (desc_pop[p]),
        .rxq_rxcap_rd_en      (rd_en[p]),
        .rxq_rxcap_rd_addr    (rd_addr),
        .rxcap_rxq_rd_data    (rd_data[p]),
        .rxq_rxcap_release    (release_valid[p]),
        .rxq_rxcap_release_ptr(release_ptr),
        .rxcap_cnt_queued     (rxq_cnt_queued[p]),
        .rxcap_cnt_dropped    (rxq_cnt_dropped[p])
    );
  end : g_cap

  // ---- Frame select ---------------------------------------------------------
  // A frame is taken from the ports in turn, one whole frame at a time.

  logic               busy_q;
  gy_port_t           port_q;
  gy_port_t           last_port_q;
  gy_port_t           pick_port;
  logic               pick;
  gy_hrx_desc_t       frame_q;
  gy_hrx_ptr_t        issue_idx_q;
  gy_hrx_ptr_t        reads_q;
  logic         [7:0] tail_keep_q;
  logic               issue;
  logic               issue_last;

  always_comb begin
    pick_port = '0;
    if (PORTS > 1) begin
      if (desc_valid[PORTS-1] && (last_port_q == gy_port_t'(0))) begin
        pick_port = gy_port_t'(PORTS - 1);
      end else if (!desc_valid[0]) begin
        pick_port = gy_port_t'(PORTS - 1);
      end
    end
  end

  assign pick = !busy_q && (desc_valid != '0);

  always_comb begin
    desc_pop = '0;
    if (pick) begin
      desc_pop[pick_port] = 1'b1;
    end
  end

  // Words to read: one per output word, plus one for a lane-4 frame, whose
  // output word k takes lanes 4-7 of stored word k and lanes 0-3 of word k+1
  gy_hrx_desc_t pick_desc;
  gy_hrx_ptr_t  pick_words;

  assign pick_desc  = desc[pick_port];
  assign pick_words = gy_hrx_ptr_t'((pick_desc.len + gy_len_t'(7)) >> 3);

  always_ff @(posedge clk) begin
    if (pick) begin
      frame_q     <= pick_desc;
      reads_q     <= pick_words + gy_hrx_ptr_t'(pick_desc.lane4);
      tail_keep_q <= (pick_desc.len[2:0] == 3'd0) ? 8'hFF : ((8'd1 << pick_desc.len[2:0]) - 8'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      port_q      <= '0;
      last_port_q <= '0;
    end else if (pick) begin
      busy_q      <= 1'b1;
      port_q      <= pick_port;
      last_port_q <= pick_port;
    end else if (issue && issue_last) begin
      busy_q <= 1'b0;
    end
  end

  // ---- Store reads ----------------------------------------------------------
  // A read is issued only when the output queue will have room for its word.

  logic     [OutCntW-1:0] out_count;
  logic                   ret_valid_q;
  logic                   ret_emit_q;
  logic                   ret_last_q;
  gy_port_t               ret_port_q;
  logic     [       31:0] prev_upper_q;
  logic     [       63:0] ret_word;

  assign issue      = busy_q && ((32'(out_count) + 32'(ret_valid_q)) < GY_HRX_OUT);
  assign issue_last = (issue_idx_q == reads_q - 1'b1);
  assign rd_addr    = frame_q.start + issue_idx_q;

  always_comb begin
    rd_en = '0;
    if (issue) begin
      rd_en[port_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_idx_q <= '0;
    end else if (pick) begin
      issue_idx_q <= '0;
    end else if (issue) begin
      issue_idx_q <= issue_idx_q + 1'b1;
    end
  end

  // Each word is released as its read is issued, because the capture side
  // can write no earlier than the next cycle. Releasing word by word rather
  // than at the frame end lets a full-size frame arrive while the previous one
  // is still streamed out. The last read also releases the FCS words.
  assign release_ptr = issue_last ? (frame_q.start + frame_q.words)
                                  : (frame_q.start + issue_idx_q + 1'b1);

  always_comb begin
    release_valid = '0;
    if (issue) begin
      release_valid[port_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_emit_q  <= 1'b0;
      ret_last_q  <= 1'b0;
      ret_port_q  <= '0;
    end else begin
      ret_valid_q <= issue;
      ret_emit_q  <= issue && !(frame_q.lane4 && (issue_idx_q == '0));
      ret_last_q  <= issue && issue_last;
      ret_port_q  <= port_q;
    end
  end

  assign ret_word = rd_data[ret_port_q];

  always_ff @(posedge clk) begin
    if (ret_valid_q) begin
      prev_upper_q <= ret_word[63:32];
    end
  end

  // ---- Output queue ---------------------------------------------------------
  // The frame registers still hold the returning frame here: the next frame is
  // picked no earlier than the cycle of its last return.

  gy_hrx_out_t                           out_word;
  logic        [$bits(gy_hrx_out_t)-1:0] out_head_bits;
  gy_hrx_out_t                           out_head;
  logic                                  out_push;
  logic                                  out_pop;
  logic                                  out_full;
  logic                                  out_empty;
  logic        [            OutCntW-1:0] out_committed;

  assign out_push             = ret_valid_q && ret_emit_q;
  assign out_word.data        = frame_q.lane4 ? {ret_word[31:0], prev_upper_q} : ret_word;
  assign out_word.keep        = ret_last_q ? tail_keep_q : 8'hFF;
  assign out_word.last        = ret_last_q;
  assign out_word.user.port   = ret_port_q;
  assign out_word.user.reason = frame_q.reason;
  assign out_word.user.ts     = frame_q.ts;

  gy_fifo #(
      .WIDTH ($bits(gy_hrx_out_t)),
      .DEPTH (GY_HRX_OUT),
      .COMMIT(1'b0)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (out_push),
      .push_data      (out_word),
      .full           (out_full),
      .pop            (out_pop),
      .pop_data       (out_head_bits),
      .empty          (out_empty),
      .count          (out_count),
      .committed_count(out_committed),
      .mark           (1'b0),
      .rollback       (1'b0),
      .commit         (1'b0)
  );

  assign out_head       = gy_hrx_out_t'(out_head_bits);
  assign out_pop        = host_rx_tvalid && host_rx_tready;
  assign host_rx_tvalid = !out_empty;
  assign host_rx_tdata  = out_head.data;
  assign host_rx_tkeep  = out_head.keep;
  assign host_rx_tlast  = out_head.last;
  assign host_rx_tuser  = out_head.user;

  logic unused_rxq;
  assign unused_rxq = ^{out_full, out_committed, frame_q.len};

endmodule
