// =============================================================================
// gy_session_timer.sv : Session deadlines and background expiry sweep
// =============================================================================

module gy_session_timer
  import gy_pkg::*;
  import gy_session_pkg::*;
#(
    parameter  int unsigned SESSIONS = 64,
    localparam int unsigned INDEX_W  = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    input gy_ss_us_t now_us,
    input gy_ss_ms_t now_ms,

    // ---- Clear after reset -------------------------------------------------------
    input logic               init_valid,
    input logic [INDEX_W-1:0] init_index,

    // ---- Writes from the pipeline ------------------------------------------------
    input logic                            wr_valid_s7,
    input logic         [     INDEX_W-1:0] wr_index_s7,
    input gy_ss_top_e   [GY_SS_TIMERS-1:0] wr_op_s7,
    input gy_ss_epoch_t [GY_SS_TIMERS-1:0] wr_epoch_s7,
    input gy_ss_us_t                       wr_dl_us_s7,
    input gy_ss_ms_t    [GY_SS_TIMERS-1:1] wr_dl_ms_s7,

    // ---- Expiries found by the sweep ---------------------------------------------
    output logic                            timer_flag_post_valid,
    output logic         [     INDEX_W-1:0] timer_flag_post_index,
    output logic         [GY_SS_TIMERS-1:0] timer_flag_post_mask,
    output gy_ss_epoch_t [GY_SS_TIMERS-1:0] timer_flag_post_epoch
);

  typedef struct packed {
    logic         armed;
    gy_ss_epoch_t epoch;
    gy_ss_us_t    deadline;
  } us_entry_t;

  typedef struct packed {
    logic         armed;
    gy_ss_epoch_t epoch;
    gy_ss_ms_t    deadline;
  } ms_entry_t;

  // ---- Sweep pointer ---------------------------------------------------------

  logic [INDEX_W-1:0] sweep_index;
  logic [INDEX_W-1:0] sweep_index_q;
  logic               sweep_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= '0;
    end else if (!init_valid) begin
      sweep_index <= (32'(sweep_index) == SESSIONS - 1) ? '0 : sweep_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_q <= 1'b0;
      sweep_index_q <= '0;
    end else begin
      sweep_valid_q <= !init_valid;
      sweep_index_q <= sweep_index;
    end
  end

  // ---- Deadline RAMs -----------------------------------------------------------

  logic      [GY_SS_TIMERS-1:0] timer_we;
  logic      [     INDEX_W-1:0] timer_waddr;
  us_entry_t                    us_wdata;
  us_entry_t                    us_rdata;
  ms_entry_t [GY_SS_TIMERS-1:1] ms_wdata;
  ms_entry_t [GY_SS_TIMERS-1:1] ms_rdata;

  always_comb begin
    timer_waddr       = init_valid ? init_index : wr_index_s7;
    us_wdata          = '0;
    us_wdata.armed    = !init_valid && (wr_op_s7[GY_SS_TMR_RTO] == GY_SS_TOP_ARM);
    us_wdata.epoch    = init_valid ? '0 : wr_epoch_s7[GY_SS_TMR_RTO];
    us_wdata.deadline = wr_dl_us_s7;
    for (int t = 0; t < GY_SS_TIMERS; t++) begin
      timer_we[t] = init_valid || (wr_valid_s7 && (wr_op_s7[t] != GY_SS_TOP_KEEP));
    end
    for (int t = 1; t < GY_SS_TIMERS; t++) begin
      ms_wdata[t]          = '0;
      ms_wdata[t].armed    = !init_valid && (wr_op_s7[t] == GY_SS_TOP_ARM);
      ms_wdata[t].epoch    = init_valid ? '0 : wr_epoch_s7[t];
      ms_wdata[t].deadline = wr_dl_ms_s7[t];
    end
  end

  // A sweep read of a deadline written in the same cycle returns the old entry.
  // Its expiry carries the old epoch and stage 2 drops it.
  gy_ram_1r1w #(
      .WIDTH          ($bits(us_entry_t)),
      .DEPTH          (SESSIONS),
      .ALLOW_COLLISION(1'b1)
  ) u_rto_ram (
      .clk  (clk),
      .re   (!init_valid),
      .raddr(sweep_index),
      .rdata(us_rdata),
      .we   (timer_we[GY_SS_TMR_RTO]),
      .waddr(timer_waddr),
      .wdata(us_wdata)
  );

  for (genvar t = 1; t < GY_SS_TIMERS; t++) begin : g_ms_ram
    gy_ram_1r1w #(
        .WIDTH          ($bits(ms_entry_t)),
        .DEPTH          (SESSIONS),
        .ALLOW_COLLISION(1'b1)
    ) u_ms_ram (
        .clk  (clk),
        .re   (!init_valid),
        .raddr(sweep_index),
        .rdata(ms_rdata[t]),
        .we   (timer_we[t]),
        .waddr(timer_waddr),
        .wdata(ms_wdata[t])
    );
  end

  // ---- Expiry compare ----------------------------------------------------------

  gy_ss_us_t                    us_late;
  gy_ss_ms_t [GY_SS_TIMERS-1:1] ms_late;
  logic      [GY_SS_TIMERS-1:0] expired;

  always_comb begin
    us_late                = now_us - us_rdata.deadline;
    expired[GY_SS_TMR_RTO] = us_rdata.armed && !us_late[GY_SS_US_W-1];
    for (int t = 1; t < GY_SS_TIMERS; t++) begin
      ms_late[t] = now_ms - ms_rdata[t].deadline;
      expired[t] = ms_rdata[t].armed && !ms_late[t][GY_SS_MS_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_flag_post_valid <= 1'b0;
      timer_flag_post_index <= '0;
      timer_flag_post_mask  <= '0;
      timer_flag_post_epoch <= '0;
    end else begin
      timer_flag_post_valid <= sweep_valid_q && (expired != '0);
      timer_flag_post_index <= sweep_index_q;
      timer_flag_post_mask <= sweep_valid_q ? expired : '0;
      timer_flag_post_epoch[GY_SS_TMR_RTO] <= us_rdata.epoch;
      for (int t = 1; t < GY_SS_TIMERS; t++) begin
        timer_flag_post_epoch[t] <= ms_rdata[t].epoch;
      end
    end
  end

endmodule
