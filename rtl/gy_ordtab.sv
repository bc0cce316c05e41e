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
    localparam int unsigned SETS     = ORDERS / OT_WAYS,
    localparam int unsigned SET_W    = $clog2(SETS),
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

    // ---- Order events ----------------------------------------------------------
    output logic        ord_evt_valid,
    output gy_ord_evt_t ord_evt,

    output logic ordtab_init_done
);

  if ((SETS * OT_WAYS != ORDERS) || (SETS < 2) || ((SETS & (SETS - 1)) != 0)
      || (SET_W > OT_SET_W)) begin : g_bad_size
    $fatal(1, "gy_ordtab: %0d orders do not form power-of-two sets of %0d ways", ORDERS, OT_WAYS);
  end

  // ---- Arm lookup, reservations and commit buffer ------------------------------
  logic       [  OT_WAYS-1:0]            arm_key_re;
  logic       [  OT_WAYS-1:0][SET_W-1:0] arm_new_raddr;
  logic       [  OT_WAYS-1:0][SET_W-1:0] arm_orig_raddr;
  ot_key_t    [  OT_WAYS-1:0]            key_a_rdata;
  ot_key_t    [  OT_WAYS-1:0]            key_b_rdata;
  ot_key_t    [  OT_WAYS-1:0]            key_c_rdata;
  ot_data_t   [  OT_WAYS-1:0]            data_rdata;
  logic                                  cb_pending;
  ot_commit_t                            cb_head;
  logic                                  cb_issue;
  logic                                  cb_release;
  logic       [ SESSIONS-1:0]            res_valid;
  logic       [OT_CB_PTR_W:0]            cb_count;
  logic       [          1:0]            cb_push_count;

  gy_ordtab_arm #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .ORDERS  (ORDERS)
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

  // ---- Update pipeline -----------------------------------------------------------
  logic     [OT_WAYS-1:0]            pipe_re;
  logic     [OT_WAYS-1:0][SET_W-1:0] pipe_raddr;
  logic     [OT_WAYS-1:0]            pipe_we;
  logic     [OT_WAYS-1:0][SET_W-1:0] pipe_waddr_key_a;
  logic     [OT_WAYS-1:0][SET_W-1:0] pipe_waddr_key_b;
  logic     [OT_WAYS-1:0][SET_W-1:0] pipe_waddr_key_c;
  logic     [OT_WAYS-1:0][SET_W-1:0] pipe_waddr_data;
  ot_key_t  [OT_WAYS-1:0]            pipe_wkey;
  ot_data_t [OT_WAYS-1:0]            pipe_wdata;
  logic     [OT_WAYS-1:0]            pipe_hit_ways;
  logic                              pipe_hit_check;
  logic     [        2:0]            retire_count;

  gy_ordtab_pipe #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS),
      .ORDERS  (ORDERS)
  ) u_pipe (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .frame_ordtab_rec_valid           (frame_ordtab_rec_valid),
      .frame_ordtab_rec                 (frame_ordtab_rec),
      .ordtab_frame_rec_ready           (ordtab_frame_rec_ready),
      .session_ordtab_sweep             (session_ordtab_sweep),
      .ordtab_session_sweep_done_valid  (ordtab_session_sweep_done_valid),
      .ordtab_session_sweep_done_session(ordtab_session_sweep_done_session),
      .cb_pending                       (cb_pending),
      .cb_head                          (cb_head),
      .cb_issue                         (cb_issue),
      .cb_release                       (cb_release),
      .pipe_re                          (pipe_re),
      .pipe_raddr                       (pipe_raddr),
      .key_c_rdata                      (key_c_rdata),
      .data_rdata                       (data_rdata),
      .pipe_we                          (pipe_we),
      .pipe_waddr_key_a                 (pipe_waddr_key_a),
      .pipe_waddr_key_b                 (pipe_waddr_key_b),
      .pipe_waddr_key_c                 (pipe_waddr_key_c),
      .pipe_waddr_data                  (pipe_waddr_data),
      .pipe_wkey                        (pipe_wkey),
      .pipe_wdata                       (pipe_wdata),
      .ord_evt_valid                    (ord_evt_valid),
      .ord_evt                          (ord_evt),
      .pipe_hit_ways                    (pipe_hit_ways),
      .pipe_hit_check                   (pipe_hit_check),
      .retire_count                     (retire_count),
      .ordtab_init_done                 (ordtab_init_done)
  );

  // ---- Table RAMs, four per way ------------------------------------------------------
  // Key copy A serves new-ID lookups, key copy B original lookups and key copy C
  // the pipeline, which also reads the data. Every write goes to all four. A
  // read in the cycle of a write to the same set returns the old word, so the
  // pipeline forwards its own writes and the arm lookup sees committed orders
  // in the commit buffer until the write is readable.
  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way

    gy_ram_1r1w #(
        .WIDTH          (KEY_W),
        .DEPTH          (SETS),
        .ALLOW_COLLISION(1'b1)
    ) u_key_a (
        .clk  (clk),
        .re   (arm_key_re[w]),
        .raddr(arm_new_raddr[w]),
        .rdata(key_a_rdata[w]),
        .we   (pipe_we[w]),
        .waddr(pipe_waddr_key_a[w]),
        .wdata(pipe_wkey[w])
    );

    gy_ram_1r1w #(
        .WIDTH          (KEY_W),
        .DEPTH          (SETS),
        .ALLOW_COLLISION(1'b1)
    ) u_key_b (
        .clk  (clk),
        .re   (arm_key_re[w]),
        .raddr(arm_orig_raddr[w]),
        .rdata(key_b_rdata[w]),
        .we   (pipe_we[w]),
        .waddr(pipe_waddr_key_b[w]),
        .wdata(pipe_wkey[w])
    );

    gy_ram_1r1w #(
        .WIDTH          (KEY_W),
        .DEPTH          (SETS),
        .ALLOW_COLLISION(1'b1)
    ) u_key_c (
        .clk  (clk),
        .re   (pipe_re[w]),
        .raddr(pipe_raddr[w]),
        .rdata(key_c_rdata[w]),
        .we   (pipe_we[w]),
        .waddr(pipe_waddr_key_c[w]),
        .wdata(pipe_wkey[w])
    );

    gy_ram_1r1w #(
        .WIDTH          (DATA_W),
        .DEPTH          (SETS),
        .ALLOW_COLLISION(1'b1)
    ) u_data (
        .clk  (clk),
        .re   (pipe_re[w]),
        .raddr(pipe_raddr[w]),
        .rdata(data_rdata[w]),
        .we   (pipe_we[w]),
        .waddr(pipe_waddr_data[w]),
        .wdata(pipe_wdata[w])
    );

  end : g_way

  // Observed only by the bound checker
  logic unused_status;
  assign unused_status = ^{res_valid, cb_count, cb_push_count, pipe_hit_ways, pipe_hit_check,
                           retire_count};

endmodule
