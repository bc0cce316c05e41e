// =============================================================================
// gy_ordtab.sv : Own-order table keyed by client order ID
// =============================================================================

module gy_ordtab
  import gy_pkg::*;
  import gy_ordtab_pkg::*;
#(
    parameter  int unsigned PORTS    = GY_LARGE_PORTS,
    parameter  int unsigned SESSIONS = GY_LARGE_SESSIONS,
    parameter  int unsigned ORDERS   = GY_LARGE_ORDERS,
    localparam int unsigned BANKS    = PORTS,
    localparam int unsigned SETS     = ORDERS / OT_WAYS,
    localparam int unsigned SET_W    = $clog2(SETS),
    localparam int unsigned BANK_W   = $clog2(BANKS),
    localparam int unsigned ADDR_W   = SET_W - BANK_W,
    localparam int unsigned KEY_W    = $bits(ot_key_t),
    localparam int unsigned DATA_W   = $bits(ot_data_t)
) (
    input logic clk,
    input logic rst_n,

    // ---- Arm handshake ---------------------------------------------------------
    input logic    ord_arm_valid,
    input logic    ord_arm_ready,
    input gy_arm_t ord_arm,

    // ---- Arm lookup ------------------------------------------------------------
    input  gy_ot_arm_req_t txsched_ordtab_arm_req,
    output gy_ot_arm_rsp_t ordtab_txsched_arm_rsp,
    input  logic           txsched_ordtab_arm_take,

    // ---- Commits ---------------------------------------------------------------
    input gy_tx_commit_t [PORTS-1:0] txspec_commit,

    // ---- Venue records ---------------------------------------------------------
    input  logic     [PORTS-1:0] frame_ordtab_rec_valid,
    input  gy_vrec_t [PORTS-1:0] frame_ordtab_rec,
    output logic     [PORTS-1:0] ordtab_frame_rec_ready,

    // ---- Lost-order sweep ------------------------------------------------------
    input  gy_ot_sweep_t session_ordtab_sweep,
    output logic         ordtab_session_sweep_done_valid,
    output gy_sess_t     ordtab_session_sweep_done_session,

    // ---- Order events, one port per bank ----------------------------------------
    output logic        [BANKS-1:0] ord_evt_valid,
    output gy_ord_evt_t [BANKS-1:0] ord_evt,

    output logic ordtab_init_done
);

  if ((SETS * OT_WAYS != ORDERS) || (SETS < 2) || ((SETS & (SETS - 1)) != 0)
      || (SET_W > OT_SET_W)) begin : g_bad_size
    $fatal(1, "gy_ordtab: %0d orders do not form power-of-two sets of %0d ways", ORDERS, OT_WAYS);
  end

  if ((BANKS != 1) && (BANKS != 2)) begin : g_bad_banks
    $fatal(1, "gy_ordtab: %0d banks, one or two are built", BANKS);
  end

  // ---- Arm lookup, reservations and commit buffer ------------------------------
  logic       [  OT_WAYS-1:0]              arm_key_re;
  logic       [  OT_WAYS-1:0][  SET_W-1:0] arm_new_raddr;
  logic       [  OT_WAYS-1:0][  SET_W-1:0] arm_orig_raddr;
  ot_key_t    [    BANKS-1:0][OT_WAYS-1:0] key_a_rdata;
  ot_key_t    [    BANKS-1:0][OT_WAYS-1:0] key_b_rdata;
  ot_key_t    [    BANKS-1:0][OT_WAYS-1:0] key_c_rdata;
  ot_data_t   [    BANKS-1:0][OT_WAYS-1:0] data_rdata;
  logic                                    cb_pending;
  ot_commit_t                              cb_head;
  logic                                    cb_issue;
  logic                                    cb_release;
  logic       [ SESSIONS-1:0]              res_valid;
  logic       [OT_CB_PTR_W:0]              cb_count;
  logic       [          1:0]              cb_push_count;

  gy_ordtab_arm #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .ORDERS  (ORDERS),
      .BANKS   (BANKS)
  ) u_arm (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ord_arm_valid          (ord_arm_valid),
      .ord_arm_ready          (ord_arm_ready),
      .ord_arm                (ord_arm),
      .txsched_ordtab_arm_req (txsched_ordtab_arm_req),
      .ordtab_txsched_arm_rsp (ordtab_txsched_arm_rsp),
      .txsched_ordtab_arm_take(txsched_ordtab_arm_take),
      .arm_key_re             (arm_key_re),
      .arm_new_raddr          (arm_new_raddr),
      .arm_orig_raddr         (arm_orig_raddr),
      .key_new_rdata          (key_a_rdata),
      .key_orig_rdata         (key_b_rdata),
      .txspec_commit          (txspec_commit),
      .cb_pending             (cb_pending),
      .cb_head                (cb_head),
      .cb_issue               (cb_issue),
      .cb_release             (cb_release),
      .res_valid              (res_valid),
      .cb_count               (cb_count),
      .cb_push_count          (cb_push_count)
  );

  // ---- Record queues per port and bank ------------------------------------------------
  logic     [BANKS-1:0][PORTS-1:0]                  bank_rec_valid;
  gy_vrec_t [BANKS-1:0][PORTS-1:0]                  bank_rec;
  logic     [BANKS-1:0][PORTS-1:0]                  bank_rec_ready;
  logic     [BANKS-1:0][PORTS-1:0][OT_DISP_PTR_W:0] disp_count;
  logic     [BANKS-1:0]                             bank_init_done;

  assign ordtab_init_done = &bank_init_done;

  if (BANKS == 1) begin : g_direct
    assign bank_rec_valid[0]      = frame_ordtab_rec_valid;
    assign bank_rec[0]            = frame_ordtab_rec;
    assign ordtab_frame_rec_ready = bank_rec_ready[0];
    assign disp_count             = '0;
  end else begin : g_disp
    gy_ordtab_disp #(
        .PORTS(PORTS),
        .BANKS(BANKS),
        .SET_W(SET_W)
    ) u_disp (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .ordtab_init_done      (ordtab_init_done),
        .frame_ordtab_rec_valid(frame_ordtab_rec_valid),
        .frame_ordtab_rec      (frame_ordtab_rec),
        .ordtab_frame_rec_ready(ordtab_frame_rec_ready),
        .disp_pipe_rec_valid   (bank_rec_valid),
        .disp_pipe_rec         (bank_rec),
        .pipe_disp_rec_ready   (bank_rec_ready),
        .disp_count            (disp_count)
    );
  end

  // ---- Commit buffer head to the bank of its set ---------------------------------------
  // The buffer issues in order and every bank pipeline has the same depth, so
  // releases come back in order and never two in one cycle.
  logic [BANKS-1:0] bank_cb_pending;
  logic [BANKS-1:0] bank_cb_issue;
  logic [BANKS-1:0] bank_cb_release;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_cb_pending[b] = cb_pending && (ot_bank(cb_head.set, BANKS) == b);
    end
  end

  assign cb_issue   = |bank_cb_issue;
  assign cb_release = |bank_cb_release;

  // ---- Bank pipelines and table RAMs -----------------------------------------------------
  logic       [BANKS-1:0]                    retire_out_valid;
  ot_retire_t [BANKS-1:0]                    retire_out;
  logic       [BANKS-1:0]                    retire_busy;
  logic       [BANKS-1:0][OT_RETIRE_PTR_W:0] retire_count;
  logic       [BANKS-1:0][      OT_WAYS-1:0] pipe_hit_ways;
  logic       [BANKS-1:0]                    pipe_hit_check;
  logic       [BANKS-1:0]                    bank_sweep_done_valid;
  gy_sess_t   [BANKS-1:0]                    bank_sweep_done_session;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int unsigned Other = (b + 1) % BANKS;

    logic     [OT_WAYS-1:0]             pipe_re;
    logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_raddr;
    logic     [OT_WAYS-1:0]             pipe_we;
    logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_a;
    logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_b;
    logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_key_c;
    logic     [OT_WAYS-1:0][ADDR_W-1:0] pipe_waddr_data;
    ot_key_t  [OT_WAYS-1:0]             pipe_wkey;
    ot_data_t [OT_WAYS-1:0]             pipe_wdata;
    logic                               retire_in_valid;
    logic                               retire_busy_other;

    // A single bank has no other bank to retire into
    assign retire_in_valid   = (BANKS > 1) && retire_out_valid[Other];
    assign retire_busy_other = (BANKS > 1) && retire_busy[Other];

    gy_ordtab_pipe #(
        .PORTS   (PORTS),
        .SESSIONS(SESSIONS),
        .ORDERS  (ORDERS),
        .BANKS   (BANKS),
        .BANK    (b)
    ) u_pipe (
        .clk                              (clk),
        .rst_n                            (rst_n),
        .frame_ordtab_rec_valid           (bank_rec_valid[b]),
        .frame_ordtab_rec                 (bank_rec[b]),
        .ordtab_frame_rec_ready           (bank_rec_ready[b]),
        .session_ordtab_sweep             (session_ordtab_sweep),
        .ordtab_session_sweep_done_valid  (bank_sweep_done_valid[b]),
        .ordtab_session_sweep_done_session(bank_sweep_done_session[b]),
        .cb_pending                       (bank_cb_pending[b]),
        .cb_head                          (cb_head),
        .cb_issue                         (bank_cb_issue[b]),
        .cb_release                       (bank_cb_release[b]),
        .retire_in_valid                  (retire_in_valid),
        .retire_in                        (retire_out[Other]),
        .retire_out_valid                 (retire_out_valid[b]),
        .retire_out                       (retire_out[b]),
        .retire_busy_other                (retire_busy_other),
        .retire_busy                      (retire_busy[b]),
        .pipe_re                          (pipe_re),
        .pipe_raddr                       (pipe_raddr),
        .key_c_rdata                      (key_c_rdata[b]),
        .data_rdata                       (data_rdata[b]),
        .pipe_we                          (pipe_we),
        .pipe_waddr_key_a                 (pipe_waddr_key_a),
        .pipe_waddr_key_b                 (pipe_waddr_key_b),
        .pipe_waddr_key_c                 (pipe_waddr_key_c),
        .pipe_waddr_data                  (pipe_waddr_data),
        .pipe_wkey                        (pipe_wkey),
        .pipe_wdata                       (pipe_wdata),
        .ord_evt_valid                    (ord_evt_valid[b]),
        .ord_evt                          (ord_evt[b]),
        .pipe_hit_ways                    (pipe_hit_ways[b]),
        .pipe_hit_check                   (pipe_hit_check[b]),
        .retire_count                     (retire_count[b]),
        .ordtab_init_done                 (bank_init_done[b])
    );

    // ---- Table RAMs, four per way ------------------------------------------------------
    // Key copy A serves new-ID lookups, key copy B original lookups and key copy
    // C the pipeline, which also reads the data. Every write goes to all four.
    // A read in the cycle of a write to the same set returns an undefined word,
    // so the pipeline forwards its own writes and an arm lookup that meets a
    // write takes the written key in place of copy A or B. Arm lookups read
    // both banks and pick the bank of each ID in cycle 2.
    for (genvar w = 0; w < OT_WAYS; w++) begin : g_way
      ot_key_t key_a_ram;
      ot_key_t key_b_ram;
      logic    key_a_collide;
      logic    key_b_collide;
      logic    key_a_forward_q;
      logic    key_b_forward_q;
      ot_key_t key_forward_q;

      gy_ram_1r1w #(
          .WIDTH          (KEY_W),
          .DEPTH          (SETS / BANKS),
          .ALLOW_COLLISION(1'b1)
      ) u_key_a (
          .clk  (clk),
          .re   (arm_key_re[w]),
          .raddr(arm_new_raddr[w][SET_W-1:BANK_W]),
          .rdata(key_a_ram),
          .we   (pipe_we[w]),
          .waddr(pipe_waddr_key_a[w]),
          .wdata(pipe_wkey[w])
      );

      gy_ram_1r1w #(
          .WIDTH          (KEY_W),
          .DEPTH          (SETS / BANKS),
          .ALLOW_COLLISION(1'b1)
      ) u_key_b (
          .clk  (clk),
          .re   (arm_key_re[w]),
          .raddr(arm_orig_raddr[w][SET_W-1:BANK_W]),
          .rdata(key_b_ram),
          .we   (pipe_we[w]),
          .waddr(pipe_waddr_key_b[w]),
          .wdata(pipe_wkey[w])
      );

      // Arm read forwarding
      assign key_a_collide = pipe_we[w]
                          && (pipe_waddr_key_a[w] == arm_new_raddr[w][SET_W-1:BANK_W]);
      assign key_b_collide = pipe_we[w]
                          && (pipe_waddr_key_b[w] == arm_orig_raddr[w][SET_W-1:BANK_W]);

      // Held between reads, as the RAM output is
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          key_a_forward_q <= 1'b0;
          key_b_forward_q <= 1'b0;
        end else if (arm_key_re[w]) begin
          key_a_forward_q <= key_a_collide;
          key_b_forward_q <= key_b_collide;
        end
      end

      always_ff @(posedge clk) begin
        if (arm_key_re[w] && (key_a_collide || key_b_collide)) begin
          key_forward_q <= pipe_wkey[w];
        end
      end

      assign key_a_rdata[b][w] = key_a_forward_q ? key_forward_q : key_a_ram;
      assign key_b_rdata[b][w] = key_b_forward_q ? key_forward_q : key_b_ram;

      gy_ram_1r1w #(
          .WIDTH          (KEY_W),
          .DEPTH          (SETS / BANKS),
          .ALLOW_COLLISION(1'b1)
      ) u_key_c (
          .clk  (clk),
          .re   (pipe_re[w]),
          .raddr(pipe_raddr[w]),
          .rdata(key_c_rdata[b][w]),
          .we   (pipe_we[w]),
          .waddr(pipe_waddr_key_c[w]),
          .wdata(pipe_wkey[w])
      );

      gy_ram_1r1w #(
          .WIDTH          (DATA_W),
          .DEPTH          (SETS / BANKS),
          .ALLOW_COLLISION(1'b1)
      ) u_data (
          .clk  (clk),
          .re   (pipe_re[w]),
          .raddr(pipe_raddr[w]),
          .rdata(data_rdata[b][w]),
          .we   (pipe_we[w]),
          .waddr(pipe_waddr_data[w]),
          .wdata(pipe_wdata[w])
      );

    end : g_way
  end : g_bank

  // ---- Lost-order sweep done --------------------------------------------------------------
  // Every bank sweeps its own sets. A session is done once all banks have
  // reported it. A new request clears what the banks reported, because each
  // bank then sweeps the session again with the newest figure.
  if (BANKS == 1) begin : g_sweep_one
    assign ordtab_session_sweep_done_valid   = bank_sweep_done_valid[0];
    assign ordtab_session_sweep_done_session = bank_sweep_done_session[0];
  end else begin : g_sweep_join
    localparam int unsigned SessIdxW = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

    logic [SESSIONS-1:0][BANKS-1:0] sweep_bank_done_q;
    logic [SESSIONS-1:0]            sweep_ready_q;
    logic [SESSIONS-1:0]            sweep_request;
    logic [SESSIONS-1:0][BANKS-1:0] sweep_bank_now;
    logic [SESSIONS-1:0]            sweep_joined;
    logic [SESSIONS-1:0]            sweep_offer;
    logic                           sweep_any;
    logic [SessIdxW-1:0]            sweep_pick;

    always_comb begin
      sweep_request  = '0;
      sweep_bank_now = '0;
      if (session_ordtab_sweep.valid) begin
        sweep_request[session_ordtab_sweep.session[SessIdxW-1:0]] = 1'b1;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (bank_sweep_done_valid[b]) begin
          sweep_bank_now[bank_sweep_done_session[b][SessIdxW-1:0]][b] = 1'b1;
        end
      end
      for (int s = 0; s < SESSIONS; s++) begin
        sweep_joined[s] = &(sweep_bank_done_q[s] | sweep_bank_now[s]);
      end
    end

    assign sweep_offer = sweep_ready_q & ~sweep_request;

    always_comb begin
      sweep_any  = 1'b0;
      sweep_pick = '0;
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (sweep_offer[s]) begin
          sweep_any  = 1'b1;
          sweep_pick = SessIdxW'(s);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_bank_done_q <= '0;
        sweep_ready_q     <= '0;
      end else begin
        for (int s = 0; s < SESSIONS; s++) begin
          if (sweep_request[s]) begin
            sweep_bank_done_q[s] <= '0;
            sweep_ready_q[s]     <= 1'b0;
          end else if (sweep_joined[s]) begin
            sweep_bank_done_q[s] <= '0;
            sweep_ready_q[s]     <= 1'b1;
          end else begin
            sweep_bank_done_q[s] <= sweep_bank_done_q[s] | sweep_bank_now[s];
            if (sweep_any && (sweep_pick == SessIdxW'(s))) begin
              sweep_ready_q[s] <= 1'b0;
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ordtab_session_sweep_done_valid   <= 1'b0;
        ordtab_session_sweep_done_session <= '0;
      end else begin
        ordtab_session_sweep_done_valid <= sweep_any;
        if (sweep_any) begin
          ordtab_session_sweep_done_session <= gy_sess_t'(sweep_pick);
        end
      end
    end
  end

  // Observed only by the bound checker
  logic unused_status;
  assign unused_status = ^{res_valid, cb_count, cb_push_count, pipe_hit_ways, pipe_hit_check,
                           retire_count, disp_count};

endmodule
