// =============================================================================
// gy_csr_txq.sv : Host transmit queue, store and forward per port
// =============================================================================

module gy_csr_txq
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter int unsigned PORTS = GY_LARGE_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Host stream --------------------------------------------------------
    input  logic            host_tx_tvalid,
    output logic            host_tx_tready,
    input  logic     [63:0] host_tx_tdata,
    input  logic     [ 7:0] host_tx_tkeep,
    input  logic            host_tx_tlast,
    input  gy_port_t        host_tx_tuser,

    // ---- Scheduler and assembler --------------------------------------------
    output logic        [PORTS-1:0] csr_txsched_host_req,
    input  logic        [PORTS-1:0] txsched_csr_host_grant,
    output gy_tx_beat_t [PORTS-1:0] csr_txspec_host_beat,
    input  logic        [PORTS-1:0] txspec_csr_host_pop,

    output logic [PORTS-1:0] txq_cnt_dropped
);

  localparam int unsigned AddrW = GY_HTX_SLOT_W + GY_HTX_IDX_W;
  localparam int unsigned CountW = GY_HTX_SLOT_W + 1;

  typedef logic [GY_HTX_SLOT_W-1:0] slot_t;
  typedef logic [GY_HTX_IDX_W-1:0] idx_t;
  typedef logic [GY_HTX_IDX_W:0] words_t;

  typedef struct packed {
    logic        first;
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    gy_port_t    port;
  } in_beat_t;

  // ---- Input register -------------------------------------------------------

  logic     in_valid_q;
  in_beat_t in_q;
  logic     in_frame_q;
  logic     in_take;
  logic     accept;

  assign host_tx_tready = top_ready && (!in_valid_q || in_take);
  assign accept         = host_tx_tvalid && host_tx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_frame_q <= 1'b0;
    end else begin
      if (accept || in_take) begin
        in_valid_q <= accept;
      end
      if (accept) begin
        in_frame_q <= !host_tx_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_q.first <= !in_frame_q;
      in_q.data  <= host_tx_tdata;
      in_q.keep  <= host_tx_tkeep;
      in_q.last  <= host_tx_tlast;
      in_q.port  <= host_tx_tuser;
    end
  end

  // ---- Frame write ----------------------------------------------------------
  // A frame needs a free slot for its first word. It is dropped whole when it
  // names no port of the build, passes 256 bytes, or has a TKEEP other than
  // all ones before TLAST and a contiguous run from lane 0 on TLAST.

  logic     [PORTS-1:0] slot_free;
  logic                 drop_q;
  gy_port_t             wr_port_q;
  words_t               wr_idx_q;
  logic                 keep_ok;
  logic                 port_ok;
  logic                 write;
  logic                 commit;
  logic                 drop_start;
  gy_port_t             drop_port;
  logic     [      3:0] keep_count;

  assign keep_ok = in_q.last ? ((in_q.keep != '0) && ((in_q.keep & (in_q.keep + 8'd1)) == '0))
                             : (in_q.keep == 8'hFF);
  assign port_ok = (32'(in_q.port) < PORTS);

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) begin
      keep_count = keep_count + 4'(in_q.keep[i]);
    end
  end

  always_comb begin
    in_take    = 1'b0;
    write      = 1'b0;
    drop_start = 1'b0;
    drop_port  = wr_port_q;
    if (in_valid_q) begin
      if (in_q.first) begin
        drop_port = port_ok ? in_q.port : gy_port_t'(0);
        if (!port_ok || !keep_ok) begin
          in_take    = 1'b1;
          drop_start = 1'b1;
        end else if (slot_free[in_q.port]) begin
          in_take = 1'b1;
          write   = 1'b1;
        end
      end else if (drop_q) begin
        in_take = 1'b1;
      end else begin
        in_take = 1'b1;
        if ((wr_idx_q == words_t'(GY_HTX_SLOT_WORDS)) || !keep_ok) begin
          drop_start = 1'b1;
        end else begin
          write = 1'b1;
        end
      end
    end
  end

  assign commit = write && in_q.last;

  gy_port_t wr_port;
  idx_t     wr_idx;

  assign wr_port = in_q.first ? in_q.port : wr_port_q;
  assign wr_idx  = in_q.first ? idx_t'(0) : wr_idx_q[GY_HTX_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q    <= 1'b0;
      wr_port_q <= '0;
      wr_idx_q  <= '0;
    end else if (in_take) begin
      drop_q    <= (drop_start || drop_q) && !in_q.last;
      wr_port_q <= wr_port;
      wr_idx_q  <= words_t'(wr_idx) + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_cnt_dropped <= '0;
    end else begin
      txq_cnt_dropped <= '0;
      if (drop_start) begin
        txq_cnt_dropped[drop_port] <= 1'b1;
      end
    end
  end

  // ---- Per-port slots -------------------------------------------------------
  // The head beat is shown from the RAM read register (first-word fall-through)
  // and a pop moves the read address in the same cycle. A slot is shown two
  // cycles after its last write, once the read register can hold that word.
  // Its ready flag falls a cycle after its last pop, when the head has left it.

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic   [GY_HTX_SLOTS-1:0]      full_q;
    logic   [GY_HTX_SLOTS-1:0]      ready_q;
    words_t [GY_HTX_SLOTS-1:0]      words_q;
    logic   [GY_HTX_SLOTS-1:0][3:0] bytes_q;
    logic   [      CountW-1:0]      count_q;
    slot_t                          head_q;
    slot_t                          tail_q;
    idx_t                           idx_q;
    logic                           granted_q;
    logic                           port_write;
    logic                           port_commit;
    logic                           pop;
    logic                           eof;
    logic                           done;
    slot_t                          rd_slot;
    idx_t                           rd_idx;
    logic   [            63:0]      rd_data;

    assign port_write = write && (wr_port == gy_port_t'(p));
    assign port_commit = commit && (wr_port == gy_port_t'(p));
    assign slot_free[p] = (count_q != CountW'(GY_HTX_SLOTS));

    assign pop = txspec_csr_host_pop[p];
    assign eof = (words_t'(idx_q) == words_q[head_q] - 1'b1);
    assign done = pop && eof;

    always_comb begin
      rd_slot = head_q;
      rd_idx  = idx_q;
      if (done) begin
        rd_slot = head_q + 1'b1;
        rd_idx  = '0;
      end else if (pop) begin
        rd_idx = idx_q + 1'b1;
      end
    end

    // The head word is read in every cycle. A read of the word being written
    // is skipped, which can only happen while the head slot is not shown.
    logic [AddrW-1:0] rd_addr;
    logic [AddrW-1:0] wr_addr;

    assign rd_addr = {rd_slot, rd_idx};
    assign wr_addr = {tail_q, wr_idx};

    gy_ram_1r1w #(
        .WIDTH          (64),
        .DEPTH          (GY_HTX_WORDS),
        .ALLOW_COLLISION(1'b0)
    ) u_store (
        .clk  (clk),
        .re   (!(port_write && (wr_addr == rd_addr))),
        .raddr(rd_addr),
        .rdata(rd_data),
        .we   (port_write),
        .waddr(wr_addr),
        .wdata(in_q.data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q    <= '0;
        head_q    <= '0;
        idx_q     <= '0;
        count_q   <= '0;
        full_q    <= '0;
        ready_q   <= '0;
        granted_q <= 1'b0;
      end else begin
        if (port_commit) begin
          tail_q         <= tail_q + 1'b1;
          full_q[tail_q] <= 1'b1;
        end
        if (done) begin
          full_q[head_q] <= 1'b0;
        end
        if (port_commit != done) begin
          count_q <= port_commit ? count_q + 1'b1 : count_q - 1'b1;
        end
        ready_q <= full_q;
        if (pop) begin
          head_q <= rd_slot;
          idx_q  <= rd_idx;
        end
        if (txsched_csr_host_grant[p] || done) begin
          granted_q <= !done;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (port_commit) begin
        words_q[tail_q] <= words_t'(wr_idx) + 1'b1;
        bytes_q[tail_q] <= keep_count;
      end
    end

    assign csr_txsched_host_req[p]       = ready_q[head_q] && !granted_q;
    assign csr_txspec_host_beat[p].valid = ready_q[head_q];
    assign csr_txspec_host_beat[p].sof   = (idx_q == '0);
    assign csr_txspec_host_beat[p].eof   = eof;
    assign csr_txspec_host_beat[p].bytes = eof ? bytes_q[head_q] : 4'd8;
    assign csr_txspec_host_beat[p].kill  = 1'b0;
    assign csr_txspec_host_beat[p].data  = rd_data;
  end : g_port

endmodule
