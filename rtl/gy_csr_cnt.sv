// =============================================================================
// gy_csr_cnt.sv : Per-session counter RAM and port counters
// =============================================================================

module gy_csr_cnt
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter  int unsigned PORTS      = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Session events -----------------------------------------------------
    input gy_tx_commit_t  [PORTS-1:0] txspec_commit,
    input gy_cnt_evt_t    [PORTS-1:0] tcprx_csr_cnt,
    input gy_rx_verdict_t [PORTS-1:0] rxparse_verdict,

    // ---- Port events --------------------------------------------------------
    input logic       [PORTS-1:0] mac_csr_rx_good,
    input logic       [PORTS-1:0] mac_csr_rx_drop_valid,
    input gy_rxdrop_e [PORTS-1:0] mac_csr_rx_drop,
    input logic       [PORTS-1:0] mac_csr_tx_frame,
    input logic       [PORTS-1:0] mac_csr_tx_killed,
    input logic       [PORTS-1:0] rxq_cnt_queued,
    input logic       [PORTS-1:0] rxq_cnt_dropped,
    input logic       [PORTS-1:0] txq_cnt_dropped,

    // ---- Register reads -----------------------------------------------------
    input  logic                          axil_cnt_rd_req,
    input  logic         [SESS_IDX_W-1:0] axil_cnt_rd_index,
    input  gy_cnt_e                       axil_cnt_rd_counter,
    output logic                          cnt_axil_rd_take,
    output logic                          cnt_axil_rd_done,
    output logic         [  GY_CNT_W-1:0] cnt_axil_rd_data,
    output gy_pcnt_set_t [     PORTS-1:0] cnt_axil_port,

    output logic cnt_init_done
);

  localparam int unsigned Sources = 3 * PORTS;
  localparam int unsigned SrcW = (Sources > 1) ? $clog2(Sources) : 1;
  localparam int unsigned EvtW = SESS_IDX_W + $bits(gy_cnt_e);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCntW = $clog2(QueueDepth) + 1;
  localparam int unsigned WordW = GY_SCNT_COUNT * GY_CNT_W;

  typedef struct packed {
    logic [SESS_IDX_W-1:0] index;
    gy_cnt_e               counter;
  } cnt_evt_t;

  typedef struct packed {
    logic                  valid;
    logic                  read;
    logic [SESS_IDX_W-1:0] index;
    gy_cnt_e               counter;
  } cnt_op_t;

  function automatic logic session_in_range(input gy_sess_t session);
    return 32'(session) < SESSIONS;
  endfunction

  // ---- Event sources --------------------------------------------------------
  // Three queues per port: transmit outcome, receive drop, checksum error

  logic     [Sources-1:0]                src_push;
  cnt_evt_t [Sources-1:0]                src_evt;
  logic     [Sources-1:0]                src_full;
  logic     [Sources-1:0]                src_pop;
  logic     [Sources-1:0][     EvtW-1:0] src_head;
  logic     [Sources-1:0]                src_empty;
  logic     [Sources-1:0][QueueCntW-1:0] src_count;
  logic     [Sources-1:0][QueueCntW-1:0] src_committed;

  for (genvar p = 0; p < PORTS; p++) begin : g_src
    logic tx_rtx;
    logic tx_abort;

    assign tx_rtx = txspec_commit[p].commit && (txspec_commit[p].kind == GY_TXK_RTX);
    assign tx_abort = !txspec_commit[p].commit && (txspec_commit[p].kind == GY_TXK_ORDER);

    assign src_push[3*p] = txspec_commit[p].valid && (tx_rtx || tx_abort) && session_in_range(
        txspec_commit[p].session
    );
    assign src_evt[3*p].index = txspec_commit[p].session[SESS_IDX_W-1:0];
    assign src_evt[3*p].counter = tx_rtx ? GY_CNT_RETRANSMIT : GY_CNT_ABORT;

    assign src_push[3*p+1] = tcprx_csr_cnt[p].valid && session_in_range(tcprx_csr_cnt[p].session);
    assign src_evt[3*p+1].index = tcprx_csr_cnt[p].session[SESS_IDX_W-1:0];
    assign src_evt[3*p+1].counter = tcprx_csr_cnt[p].counter;

    // A frame the MAC drops counts only in the port counters
    assign src_push[3*p+2]        = rxparse_verdict[p].valid && rxparse_verdict[p].hit
                                    && (rxparse_verdict[p].drop == GY_RXDROP_NONE)
                                    && (rxparse_verdict[p].tcp_csum_bad
                                        || rxparse_verdict[p].ip_csum_bad)
                                    && session_in_range(
        rxparse_verdict[p].session
    );
    assign src_evt[3*p+2].index = rxparse_verdict[p].session[SESS_IDX_W-1:0];
    assign src_evt[3*p+2].counter = GY_CNT_CSUM_ERR;
  end : g_src

  for (genvar s = 0; s < Sources; s++) begin : g_queue
    gy_fifo #(
        .WIDTH (EvtW),
        .DEPTH (QueueDepth),
        .COMMIT(1'b0)
    ) u_queue (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (src_push[s]),
        .push_data      (src_evt[s]),
        .full           (src_full[s]),
        .pop            (src_pop[s]),
        .pop_data       (src_head[s]),
        .empty          (src_empty[s]),
        .count          (src_count[s]),
        .committed_count(src_committed[s]),
        .mark           (1'b0),
        .rollback       (1'b0),
        .commit         (1'b0)
    );
  end : g_queue

  // ---- Clearing sweep -------------------------------------------------------

  logic                  clearing_q;
  logic [SESS_IDX_W-1:0] clear_index_q;
  logic                  clear_last;

  assign clear_last = (32'(clear_index_q) == SESSIONS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q    <= 1'b1;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clearing_q    <= !clear_last;
      clear_index_q <= clear_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_init_done <= 1'b0;
    end else begin
      cnt_init_done <= !clearing_q;
    end
  end

  // ---- Arbiter (stage 0) ----------------------------------------------------
  // Events win over register reads. Events arrive at under one per cycle, so a
  // read waits a few cycles at most.

  logic     [Sources-1:0] src_ready;
  logic     [Sources-1:0] above_last;
  logic     [Sources-1:0] src_masked;
  logic     [   SrcW-1:0] src_pick;
  logic     [   SrcW-1:0] last_src_q;
  logic                   evt_issue;
  logic                   rd_issue;
  cnt_evt_t               evt_pick;
  cnt_op_t                op_s0;

  assign src_ready  = cnt_init_done ? ~src_empty : '0;

  assign above_last = (Sources'('1) << last_src_q) << 1;

  assign src_masked = src_ready & above_last;

  always_comb begin
    src_pick = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (src_ready[s]) begin
        src_pick = SrcW'(s);
      end
    end
    if (src_masked != '0) begin
      for (int s = Sources - 1; s >= 0; s--) begin
        if (src_masked[s]) begin
          src_pick = SrcW'(s);
        end
      end
    end
  end

  assign evt_issue = (src_ready != '0);
  assign rd_issue  = cnt_init_done && !evt_issue && axil_cnt_rd_req;
  assign evt_pick  = cnt_evt_t'(src_head[src_pick]);

  always_comb begin
    src_pop = '0;
    if (evt_issue) begin
      src_pop[src_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_src_q <= '0;
    end else if (evt_issue) begin
      last_src_q <= src_pick;
    end
  end

  assign cnt_axil_rd_take = rd_issue;

  always_comb begin
    op_s0.valid   = evt_issue || rd_issue;
    op_s0.read    = !evt_issue;
    op_s0.index   = evt_issue ? evt_pick.index : axil_cnt_rd_index;
    op_s0.counter = evt_issue ? evt_pick.counter : axil_cnt_rd_counter;
  end

  // ---- Counter RAM ----------------------------------------------------------
  // One word per session holds its four counters. A stage 0 read of the word
  // that stage 2 writes in the same cycle is skipped, because stage 1 takes
  // that word from the write-back register.

  logic                  ram_re;
  logic                  ram_we;
  logic [SESS_IDX_W-1:0] ram_waddr;
  logic [     WordW-1:0] ram_wdata;
  logic [     WordW-1:0] ram_rdata;

  gy_ram_1r1w #(
      .WIDTH          (WordW),
      .DEPTH          (SESSIONS),
      .ALLOW_COLLISION(1'b0)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(op_s0.index),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // ---- Forward (stage 1) ----------------------------------------------------

  cnt_op_t                  op_s1_q;
  cnt_op_t                  op_s2_q;
  logic    [     WordW-1:0] word_s2_q;
  logic    [     WordW-1:0] word_s2_next;
  logic    [     WordW-1:0] word_s1;
  logic                     wb_valid_q;
  logic    [SESS_IDX_W-1:0] wb_index_q;
  logic    [     WordW-1:0] wb_word_q;
  logic                     update_s2;

  assign update_s2 = op_s2_q.valid && !op_s2_q.read;

  always_comb begin
    if (update_s2 && (op_s2_q.index == op_s1_q.index)) begin
      word_s1 = word_s2_next;
    end else if (wb_valid_q && (wb_index_q == op_s1_q.index)) begin
      word_s1 = wb_word_q;
    end else begin
      word_s1 = ram_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1_q <= '0;
      op_s2_q <= '0;
    end else begin
      op_s1_q <= op_s0;
      op_s2_q <= op_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s1_q.valid) begin
      word_s2_q <= word_s1;
    end
  end

  // ---- Increment and write (stage 2) ----------------------------------------

  logic [GY_CNT_W-1:0] count_s2;

  assign count_s2 = word_s2_q[32'(op_s2_q.counter)*GY_CNT_W+:GY_CNT_W];

  always_comb begin
    word_s2_next = word_s2_q;
    word_s2_next[32'(op_s2_q.counter)*GY_CNT_W+:GY_CNT_W] = count_s2 + 1'b1;
  end

  assign ram_re    = op_s0.valid && !(ram_we && (ram_waddr == op_s0.index));
  assign ram_we    = clearing_q || update_s2;
  assign ram_waddr = clearing_q ? clear_index_q : op_s2_q.index;
  assign ram_wdata = clearing_q ? '0 : word_s2_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= update_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s2) begin
      wb_index_q <= op_s2_q.index;
      wb_word_q  <= word_s2_next;
    end
  end

  assign cnt_axil_rd_done = op_s2_q.valid && op_s2_q.read;
  assign cnt_axil_rd_data = count_s2;

  // ---- Port counters --------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic         [GY_PCNT_COUNT-1:0] bump;
    gy_pcnt_set_t                     count_q;

    always_comb begin
      bump = '0;
      bump[GY_PCNT_RX_GOOD] = mac_csr_rx_good[p];
      bump[GY_PCNT_RX_RUNT] = mac_csr_rx_drop_valid[p] && (mac_csr_rx_drop[p] == GY_RXDROP_RUNT);
      bump[GY_PCNT_RX_OVERSIZE]  = mac_csr_rx_drop_valid[p]
                                   && (mac_csr_rx_drop[p] == GY_RXDROP_OVERSIZE);
      bump[GY_PCNT_RX_FCS] = mac_csr_rx_drop_valid[p] && (mac_csr_rx_drop[p] == GY_RXDROP_FCS);
      bump[GY_PCNT_RX_ERROR] = mac_csr_rx_drop_valid[p] && (mac_csr_rx_drop[p] == GY_RXDROP_ERROR);
      bump[GY_PCNT_RX_HOST] = rxq_cnt_queued[p];
      bump[GY_PCNT_RX_HOST_DROP] = rxq_cnt_dropped[p];
      bump[GY_PCNT_TX_FRAMES] = mac_csr_tx_frame[p];
      bump[GY_PCNT_TX_KILLED] = mac_csr_tx_killed[p];
      bump[GY_PCNT_TX_HOST_DROP] = txq_cnt_dropped[p];
    end

    for (genvar k = 0; k < GY_PCNT_COUNT; k++) begin : g_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[k] <= '0;
        end else if (bump[k]) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end : g_count

    assign cnt_axil_port[p] = count_q;
  end : g_port

  logic unused_cnt;
  assign unused_cnt = ^{src_full, src_count, src_committed, txspec_commit, tcprx_csr_cnt,
                        rxparse_verdict};

endmodule
