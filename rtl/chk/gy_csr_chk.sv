// =============================================================================
// gy_csr_chk.sv : bound assertions for gy_csr
// =============================================================================

module gy_csr_chk
  import gy_pkg::*;
  import gy_csr_pkg::*;
#(
    parameter int unsigned PORTS    = GY_LARGE_PORTS,
    parameter int unsigned SESSIONS = GY_LARGE_SESSIONS
) (
    input logic clk,
    input logic rst_n,
    input logic top_ready,

    // ---- Ports --------------------------------------------------------------
    input logic                         s_axil_awvalid,
    input logic                         s_axil_awready,
    input logic             [     15:0] s_axil_awaddr,
    input logic                         s_axil_wvalid,
    input logic                         s_axil_wready,
    input logic             [     31:0] s_axil_wdata,
    input logic             [      3:0] s_axil_wstrb,
    input logic                         s_axil_bvalid,
    input logic                         s_axil_bready,
    input logic             [      1:0] s_axil_bresp,
    input logic                         s_axil_arvalid,
    input logic                         s_axil_arready,
    input logic             [     15:0] s_axil_araddr,
    input logic                         s_axil_rvalid,
    input logic                         s_axil_rready,
    input logic             [     31:0] s_axil_rdata,
    input logic             [      1:0] s_axil_rresp,
    input logic                         irq,
    input gy_sess_cfg_wr_t              csr_session_cfg,
    input gy_sess_cmd_t                 csr_session_cmd,
    input logic                         session_csr_cfg_done,
    input gy_tpl_wr_t                   csr_tpl_wr,
    input gy_mtpl_wr_t                  csr_mtpl_wr,
    input gy_cam_wr_t                   csr_rxparse_cam_wr,
    input logic                         host_rx_tvalid,
    input logic                         host_rx_tready,
    input logic             [     63:0] host_rx_tdata,
    input logic             [      7:0] host_rx_tkeep,
    input logic                         host_rx_tlast,
    input gy_host_rx_user_t             host_rx_tuser,
    input logic                         host_tx_tvalid,
    input logic                         host_tx_tready,
    input logic             [     63:0] host_tx_tdata,
    input logic             [      7:0] host_tx_tkeep,
    input logic                         host_tx_tlast,
    input gy_port_t                     host_tx_tuser,
    input logic             [PORTS-1:0] csr_txsched_host_req,
    input logic             [PORTS-1:0] txsched_csr_host_grant,
    input gy_tx_beat_t      [PORTS-1:0] csr_txspec_host_beat,
    input logic             [PORTS-1:0] txspec_csr_host_pop,
    input logic                         csr_init_done,

    // ---- Internal -----------------------------------------------------------
    input logic       wr_fire,
    input logic       commit_start,
    input logic       cfg_pending,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic       axil_cnt_rd_req,
    input logic       cnt_axil_rd_take,
    input logic       cnt_axil_rd_done,
    input logic       rd_wait_q
);


  function automatic logic keep_tail(input logic [7:0] keep);
    return (keep != '0) && ((keep & (keep + 8'd1)) == '0);
  endfunction

  // ---- Start-up -------------------------------------------------------------
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) csr_init_done |=> csr_init_done);

  a_closed_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_ready |-> !(s_axil_awready || s_axil_wready || s_axil_arready || host_tx_tready));

  // ---- AXI4-Lite, master side -----------------------------------------------
  // These check the testbench, which must follow the handshake rules.
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_awvalid && !s_axil_awready) |=> (s_axil_awvalid && $stable(
      s_axil_awaddr
  )));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_wvalid && !s_axil_wready)
      |=> (s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  )));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_arvalid && !s_axil_arready) |=> (s_axil_arvalid && $stable(
      s_axil_araddr
  )));

  // ---- AXI4-Lite, slave side ------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(
      s_axil_bresp
  )));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_rvalid && !s_axil_rready)
      |=> (s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  )));

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> ((s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10)));

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> ((s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10)));

  // One write and one read in flight
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(s_axil_awvalid && s_axil_awready)
                 - 2'(s_axil_bvalid && s_axil_bready);
      w_open_q  <= w_open_q + 2'(s_axil_wvalid && s_axil_wready)
                 - 2'(s_axil_bvalid && s_axil_bready);
      ar_open_q <= ar_open_q + 2'(s_axil_arvalid && s_axil_arready)
                 - 2'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_open_q <= 2'd1) && (w_open_q <= 2'd1));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1);

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> ((aw_open_q == 2'd1) && (w_open_q == 2'd1)));

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> (ar_open_q == 2'd1));

  // ---- Shadow commit --------------------------------------------------------
  a_shadow_held_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_awvalid && s_axil_awready && gy_csr_is_shadow(
      s_axil_awaddr
  )) |-> !cfg_pending);

  a_commit_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !cfg_pending);

  a_cfg_pulse_pending :
  assert property (@(posedge clk) disable iff (!rst_n) csr_session_cfg.valid |-> cfg_pending);

  a_cfg_pulse_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_session_cfg.valid |-> (32'(csr_session_cfg.session) < SESSIONS));

  // From gy_session: a done only answers a pending commit
  a_cfg_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    session_csr_cfg_done |-> (cfg_pending && !csr_session_cfg.valid));

  // ---- Write pulses ---------------------------------------------------------
  logic [4:0] pulses;

  assign pulses = {
    csr_session_cfg.valid,
    csr_session_cmd.valid,
    csr_tpl_wr.valid,
    csr_mtpl_wr.valid,
    csr_rxparse_cam_wr.valid
  };

  a_pulse_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pulses));

  a_pulse_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) (pulses != '0) |-> $past(wr_fire));

  a_pulse_single :
  assert property (@(posedge clk) disable iff (!rst_n) (pulses != '0) |=> (pulses == '0));

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_session_cmd.valid |-> ((csr_session_cmd.cmd != GY_SCMD_NONE)
                               && (32'(csr_session_cmd.session) < SESSIONS)));

  // ---- Interrupt ------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (irq == $past(
      |(irq_status & irq_enable)
  )));

  // ---- Counter reads --------------------------------------------------------
  a_cnt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axil_cnt_rd_req && !cnt_axil_rd_take) |=> axil_cnt_rd_req);

  a_cnt_take_req :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_axil_rd_take |-> axil_cnt_rd_req);

  a_cnt_done_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnt_axil_rd_done |-> (rd_wait_q && !axil_cnt_rd_req));

  // ---- Host receive stream --------------------------------------------------
  logic             rx_in_frame_q;
  gy_host_rx_user_t rx_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame_q <= 1'b0;
      rx_user_q     <= '0;
    end else if (host_rx_tvalid && host_rx_tready) begin
      rx_in_frame_q <= !host_rx_tlast;
      rx_user_q     <= host_rx_tuser;
    end
  end

  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_rx_tvalid && !host_rx_tready)
      |=> (host_rx_tvalid && $stable(
      host_rx_tdata
  ) && $stable(
      host_rx_tkeep
  ) && $stable(
      host_rx_tlast
  ) && $stable(
      host_rx_tuser
  )));

  a_rx_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rx_tvalid |-> (host_rx_tlast ? keep_tail(
      host_rx_tkeep
  ) : (host_rx_tkeep == 8'hFF)));

  a_rx_user_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_rx_tvalid && rx_in_frame_q) |-> (host_rx_tuser == rx_user_q));

  a_rx_user_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rx_tvalid |-> ((32'(host_rx_tuser.port) < PORTS)
                        && (host_rx_tuser.reason != GY_HOST_NONE)));

  // ---- Host transmit stream -------------------------------------------------
  // Master side, checks the testbench
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_tx_tvalid && !host_tx_tready)
      |=> (host_tx_tvalid && $stable(
      host_tx_tdata
  ) && $stable(
      host_tx_tkeep
  ) && $stable(
      host_tx_tlast
  ) && $stable(
      host_tx_tuser
  )));

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_tx_beat_t beat;

    logic        unused_beat;

    assign beat        = csr_txspec_host_beat[p];
    assign unused_beat = ^beat.data;

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) txspec_csr_host_pop[p] |-> beat.valid);

    a_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat.valid && !txspec_csr_host_pop[p]) |=> (csr_txspec_host_beat[p].valid
                                                    && $stable(
        csr_txspec_host_beat[p]
    )));

    a_beat_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat.valid |-> (beat.eof ? ((beat.bytes >= 4'd1) && (beat.bytes <= 4'd8))
                               : (beat.bytes == 4'd8)));

    a_beat_no_kill :
    assert property (@(posedge clk) disable iff (!rst_n) !beat.kill);

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (csr_txsched_host_req[p] && !txsched_csr_host_grant[p]) |=> csr_txsched_host_req[p]);

    a_req_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      csr_txsched_host_req[p] |-> (beat.valid && beat.sof));

    // From gy_txsched: a grant answers a request
    a_grant_req :
    assert property (@(posedge clk) disable iff (!rst_n)
      txsched_csr_host_grant[p] |-> csr_txsched_host_req[p]);
  end : g_port

  logic unused_chk;
  assign unused_chk = ^{s_axil_wdata, csr_session_cfg.cfg, csr_tpl_wr, csr_mtpl_wr,
                        csr_rxparse_cam_wr, host_rx_tdata, host_tx_tdata, host_tx_tkeep,
                        host_tx_tlast, host_tx_tuser};

endmodule

`ifndef SYNTHESIS
bind gy_csr gy_csr_chk #(
    .PORTS   (PORTS),
    .SESSIONS(SESSIONS)
) u_csr_chk (.*);
`endif
