// =============================================================================
// gy_rtx.sv : Retransmit store, ring RAM and staging buffers
// =============================================================================

module gy_rtx
  import gy_pkg::*;
#(
    parameter  int unsigned PORTS       = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS    = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1,
    localparam int unsigned WORD_W      = GY_RING_WORD_BYTES * 8,
    localparam int unsigned RING_WORDS  = GY_RING_BYTES / GY_RING_WORD_BYTES,
    localparam int unsigned WORD_IDX_W  = $clog2(RING_WORDS),
    localparam int unsigned ADDR_W      = SESS_IDX_W + WORD_IDX_W,
    localparam int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // ---- Appends and commits ---------------------------------------------------
    input gy_rtx_append_t [PORTS-1:0] txspec_rtx_append,
    input gy_tx_commit_t  [PORTS-1:0] txspec_commit,

    // ---- Session ---------------------------------------------------------------
    input  gy_sess_hot_t [SESSIONS-1:0] session_hot,
    input  gy_rtx_cmd_t                 session_rtx_cmd,
    output logic                        rtx_session_cmd_ready,
    input  gy_rtx_free_t                session_rtx_free,

    // ---- Scheduler -------------------------------------------------------------
    output gy_rtx_stage_t [PORTS-1:0] rtx_txsched_stage,
    input  logic          [PORTS-1:0] txsched_rtx_grant,
    input  logic          [PORTS-1:0] txsched_rtx_discard,

    // ---- Assembler reads -------------------------------------------------------
    input  logic [PORTS-1:0][ 4:0] txspec_rtx_rd_addr,
    output logic [PORTS-1:0][63:0] rtx_txspec_rd_data,

    // ---- Header template writes ------------------------------------------------
    input gy_tpl_wr_t csr_tpl_wr,

    output logic rtx_init_done
);

  // ---- Start-up --------------------------------------------------------------
  // The ring needs no clearing sweep. A retransmission reads only bytes in
  // [SND.UNA, SND.NXT), and every one of them was appended since the
  // connection opened.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_init_done <= 1'b0;
    end else begin
      rtx_init_done <= 1'b1;
    end
  end

  // ---- VLAN tag per session ----------------------------------------------------
  // Snooped from header template word 3, the same write the assemblers take.
  // A tagged frame carries four header bytes more, so its segments are cut
  // shorter to keep every retransmission within 256 bytes with its FCS.
  localparam int unsigned TplVlanWord = 3;
  localparam int unsigned TplVlanBit = 31;

  logic [SESSIONS-1:0] tagged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tagged_q <= '0;
    end else if (csr_tpl_wr.valid && (32'(csr_tpl_wr.word) == TplVlanWord)
                 && (32'(csr_tpl_wr.session) < SESSIONS)) begin
      tagged_q[csr_tpl_wr.session[SESS_IDX_W-1:0]] <= csr_tpl_wr.data[TplVlanBit];
    end
  end

  logic unused_tpl;
  assign unused_tpl = ^{csr_tpl_wr.data[TplVlanBit-1:0]};

  // ---- Command routing -------------------------------------------------------
  logic     [PORTS-1:0] cmd_full;
  logic     [PORTS-1:0] cmd_push;
  gy_port_t             cmd_port;

  assign cmd_port              = session_hot[session_rtx_cmd.session[SESS_IDX_W-1:0]].port;
  assign rtx_session_cmd_ready = ~|cmd_full;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      cmd_push[p] = session_rtx_cmd.valid && rtx_session_cmd_ready
                  && ((PORTS == 1) || (int'(cmd_port) == p));
    end
  end

  // ---- Per-port merge and staging ---------------------------------------------
  // The assembler sends queued appends back to back, so one port can push
  // eight words in four cycles: the last beat of an order, then three short
  // messages that each cross a word end and need a read-back. Eight entries
  // per port hold that burst while the other port bursts at the same time.
  logic     [ PORTS-1:0]              merge_arb_req;
  logic     [ PORTS-1:0]              merge_arb_refill;
  logic     [ PORTS-1:0]              merge_arb_write;
  logic     [ PORTS-1:0][ ADDR_W-1:0] merge_arb_addr;
  logic     [ PORTS-1:0][ WORD_W-1:0] merge_arb_wdata;
  logic     [ PORTS-1:0]              arb_merge_grant;
  logic     [ PORTS-1:0][COUNT_W-1:0] merge_queue_count;
  logic     [ PORTS-1:0][        1:0] merge_queue_push;
  logic     [ PORTS-1:0]              merge_busy_valid;
  gy_sess_t [ PORTS-1:0]              merge_busy_session;
  logic     [ PORTS-1:0]              stage_arb_req;
  logic     [ PORTS-1:0][ ADDR_W-1:0] stage_arb_addr;
  logic     [ PORTS-1:0]              arb_stage_grant;
  gy_sess_t [ PORTS-1:0]              stage_session;
  logic     [ PORTS-1:0]              stage_busy;
  logic     [ PORTS-1:0]              stage_held;
  logic     [WORD_W-1:0]              ram_rdata;

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    gy_rtx_merge #(
        .SESSIONS   (SESSIONS),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_merge (
        .clk               (clk),
        .rst_n             (rst_n),
        .txspec_rtx_append (txspec_rtx_append[p]),
        .merge_arb_req     (merge_arb_req[p]),
        .merge_arb_refill  (merge_arb_refill[p]),
        .merge_arb_write   (merge_arb_write[p]),
        .merge_arb_addr    (merge_arb_addr[p]),
        .merge_arb_wdata   (merge_arb_wdata[p]),
        .arb_merge_grant   (arb_merge_grant[p]),
        .ram_rdata         (ram_rdata),
        .merge_queue_count (merge_queue_count[p]),
        .merge_queue_push  (merge_queue_push[p]),
        .merge_busy_valid  (merge_busy_valid[p]),
        .merge_busy_session(merge_busy_session[p])
    );

    // Staging waits until every byte below SND.NXT is in the ring. A job queued
    // in the assembler is unseen here but keeps the port's stream running.
    always_comb begin
      stage_busy[p] = (merge_queue_count[p] != '0) || txspec_rtx_append[p].valid;
      for (int q = 0; q < PORTS; q++) begin
        if (merge_busy_valid[q] && (merge_busy_session[q] == stage_session[p])) begin
          stage_busy[p] = 1'b1;
        end
        if (txspec_commit[q].valid && (txspec_commit[q].session == stage_session[p])) begin
          stage_busy[p] = 1'b1;
        end
      end
    end

    gy_rtx_stage #(
        .SESSIONS(SESSIONS)
    ) u_stage (
        .clk                (clk),
        .rst_n              (rst_n),
        .cmd_push           (cmd_push[p]),
        .cmd                (session_rtx_cmd),
        .cmd_full           (cmd_full[p]),
        .session_hot        (session_hot),
        .session_rtx_free   (session_rtx_free),
        .stage_session      (stage_session[p]),
        .stage_tagged       (tagged_q[stage_session[p][SESS_IDX_W-1:0]]),
        .stage_busy         (stage_busy[p]),
        .stage_arb_req      (stage_arb_req[p]),
        .stage_arb_addr     (stage_arb_addr[p]),
        .arb_stage_grant    (arb_stage_grant[p]),
        .ram_rdata          (ram_rdata),
        .rtx_txsched_stage  (rtx_txsched_stage[p]),
        .txsched_rtx_grant  (txsched_rtx_grant[p]),
        .txsched_rtx_discard(txsched_rtx_discard[p]),
        .txspec_commit      (txspec_commit[p]),
        .txspec_rtx_rd_addr (txspec_rtx_rd_addr[p]),
        .rtx_txspec_rd_data (rtx_txspec_rd_data[p]),
        .stage_held         (stage_held[p])
    );

  end : g_port

  // ---- Ring arbiter ----------------------------------------------------------
  // One access per cycle. The write half of a read-back merge goes first, then
  // the append queue holding more words, ties round robin, because append
  // queues cannot push back. Staging reads take the remaining cycles.
  logic [$clog2(PORTS+1)-1:0] merge_rr_q;
  logic [$clog2(PORTS+1)-1:0] stage_rr_q;
  logic                       merge_any;
  logic                       stage_any;
  logic [          PORTS-1:0] merge_first;

  always_comb begin
    merge_first = '0;
    for (int p = 0; p < PORTS; p++) begin
      merge_first[p] = merge_arb_req[p];
      for (int q = 0; q < PORTS; q++) begin
        if ((q != p) && merge_arb_req[q]) begin
          if (merge_arb_refill[q] || (merge_queue_count[q] > merge_queue_count[p])) begin
            merge_first[p] = 1'b0;
          end
        end
      end
      if (merge_arb_refill[p]) begin
        merge_first[p] = 1'b1;
      end
    end
  end

  always_comb begin
    arb_merge_grant = '0;
    arb_stage_grant = '0;
    merge_any       = 1'b0;
    stage_any       = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (!merge_any && merge_first[p] && (p >= int'(merge_rr_q))) begin
        arb_merge_grant[p] = 1'b1;
        merge_any          = 1'b1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!merge_any && merge_first[p] && (p < int'(merge_rr_q))) begin
        arb_merge_grant[p] = 1'b1;
        merge_any          = 1'b1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!merge_any && !stage_any && stage_arb_req[p] && (p >= int'(stage_rr_q))) begin
        arb_stage_grant[p] = 1'b1;
        stage_any          = 1'b1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!merge_any && !stage_any && stage_arb_req[p] && (p < int'(stage_rr_q))) begin
        arb_stage_grant[p] = 1'b1;
        stage_any          = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_rr_q <= '0;
      stage_rr_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (arb_merge_grant[p]) begin
          merge_rr_q <= (p == PORTS - 1) ? '0 : ($clog2(PORTS + 1))'(p + 1);
        end
        if (arb_stage_grant[p]) begin
          stage_rr_q <= (p == PORTS - 1) ? '0 : ($clog2(PORTS + 1))'(p + 1);
        end
      end
    end
  end

  // ---- Ring RAM --------------------------------------------------------------
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;

  always_comb begin
    ram_en    = merge_any || stage_any;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (arb_merge_grant[p]) begin
        ram_we    = merge_arb_write[p];
        ram_addr  = merge_arb_addr[p];
        ram_wdata = merge_arb_wdata[p];
      end
      if (arb_stage_grant[p]) begin
        ram_addr = stage_arb_addr[p];
      end
    end
  end

  gy_ram_1p #(
      .WIDTH(WORD_W),
      .DEPTH(SESSIONS * RING_WORDS)
  ) u_ring (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Observed only by the bound checker
  logic unused_status;
  assign unused_status = ^{merge_queue_push, stage_held};

endmodule
