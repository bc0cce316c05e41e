// =============================================================================
// tb_tx.sv : Directed tests of gy_txsched and gy_txspec with gy_mac
// =============================================================================

// The testbench drives and samples with blocking assignments at clock edges,
// passes loop indices as int and keeps whole structures it reads in part.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_tx;

  import gy_pkg::*;
  import tb_tx_pkg::*;

  localparam int PORTS = 2;
  localparam int SESSIONS = 8;
  localparam int MaxCycles = 400000;
  // gy_session applies a commit to session_hot through a queue and a
  // seven-stage pipeline; the stand-in takes this many cycles.
  localparam int SessionLatency = 12;
  int     session_latency;

  // ---- Clock, reset and time ------------------------------------------------------

  logic   clk;
  logic   rst_n;
  logic   top_ready;
  longint cyc;
  int     errors;
  string  test_name;
  gy_ts_t time_in;
  longint time_frac_total;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    time_frac_total <= time_frac_total + 167772;
  end

  assign time_in.sec  = '0;
  assign time_in.ns   = GY_NS_W'(time_frac_total >> 16);
  assign time_in.frac = time_frac_total[15:0];

  // ---- Unit interconnect -----------------------------------------------------------

  logic                                 ord_arm_valid;
  logic                                 ord_arm_ready;
  gy_arm_t                              ord_arm;
  logic                                 ord_late_valid;
  gy_late_t                             ord_late;
  logic                                 ord_go_valid;
  gy_go_t                               ord_go;
  logic                                 ord_refuse_valid;
  gy_refuse_t                           ord_refuse;
  logic                                 ord_start_valid;
  gy_ord_start_t                        ord_start;
  logic                                 ord_status_valid;
  gy_ord_status_t                       ord_status;
  gy_sess_hot_t    [SESSIONS-1:0]       session_hot;
  logic                                 session_txspec_close_valid;
  gy_sess_t                             session_txspec_close_session;
  logic            [SESSIONS-1:0]       session_txsched_req_valid;
  gy_txk_e         [SESSIONS-1:0]       session_txsched_req_kind;
  logic            [SESSIONS-1:0]       tcprx_txsched_ack_req;
  gy_rtx_stage_t   [   PORTS-1:0]       rtx_txsched_stage;
  logic            [   PORTS-1:0]       txsched_rtx_grant;
  logic            [   PORTS-1:0]       txsched_rtx_discard;
  logic            [   PORTS-1:0]       csr_txsched_host_req;
  logic            [   PORTS-1:0]       txsched_csr_host_grant;
  gy_tx_grant_t    [   PORTS-1:0]       txsched_txspec_grant;
  logic            [   PORTS-1:0]       txspec_txsched_ready;
  logic            [   PORTS-1:0]       txsched_txspec_late_valid;
  gy_late_t        [   PORTS-1:0]       txsched_txspec_late;
  logic            [   PORTS-1:0]       txsched_txspec_go_valid;
  gy_go_t          [   PORTS-1:0]       txsched_txspec_go;
  gy_ot_arm_req_t                       txsched_ordtab_arm_req;
  gy_ot_arm_rsp_t                       ordtab_txsched_arm_rsp;
  logic                                 txsched_ordtab_arm_take;
  gy_tx_commit_t   [   PORTS-1:0]       txspec_commit;
  logic            [   PORTS-1:0]       mac_time_tx_start;
  logic            [   PORTS-1:0]       mac_time_tx_lane4;
  gy_ts_t          [   PORTS-1:0]       time_txsched_tx_ts;
  gy_cyc_t                              time_cycle;
  gy_sess_cfg_wr_t                      csr_session_cfg;
  gy_mtpl_wr_t                          csr_mtpl_wr;
  gy_tpl_wr_t                           csr_tpl_wr;
  gy_sess_t        [   PORTS-1:0]       txspec_tcprx_rcv_session;
  gy_rcv_rsp_t     [   PORTS-1:0]       tcprx_txspec_rcv;
  logic            [   PORTS-1:0][ 4:0] txspec_rtx_rd_addr;
  logic            [   PORTS-1:0][63:0] rtx_txspec_rd_data;
  gy_tx_beat_t     [   PORTS-1:0]       csr_txspec_host_beat;
  logic            [   PORTS-1:0]       txspec_csr_host_pop;
  logic            [   PORTS-1:0]       txspec_mac_start;
  gy_tx_beat_t     [   PORTS-1:0]       txspec_mac_beat;
  logic            [   PORTS-1:0]       mac_txspec_ready;
  logic            [   PORTS-1:0]       mac_txspec_lane4;
  gy_rtx_append_t  [   PORTS-1:0]       txspec_rtx_append;
  logic            [   PORTS-1:0][63:0] xgmii_tx_data;
  logic            [   PORTS-1:0][ 7:0] xgmii_tx_ctrl;

  // ---- Units under test --------------------------------------------------------------

  gy_txsched #(
      .PORTS   (PORTS),
      .SESSIONS(SESSIONS)
  ) u_txsched (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ready                (top_ready),
      .ord_arm_valid            (ord_arm_valid),
      .ord_arm_ready            (ord_arm_ready),
      .ord_arm                  (ord_arm),
      .ord_late_valid           (ord_late_valid),
      .ord_late                 (ord_late),
      .ord_go_valid             (ord_go_valid),
      .ord_go                   (ord_go),
      .ord_refuse_valid         (ord_refuse_valid),
      .ord_refuse               (ord_refuse),
      .ord_start_valid          (ord_start_valid),
      .ord_start                (ord_start),
      .ord_status_valid         (ord_status_valid),
      .ord_status               (ord_status),
      .session_hot              (session_hot),
      .session_txsched_req_valid(session_txsched_req_valid),
      .session_txsched_req_kind (session_txsched_req_kind),
      .tcprx_txsched_ack_req    (tcprx_txsched_ack_req),
      .rtx_txsched_stage        (rtx_txsched_stage),
      .txsched_rtx_grant        (txsched_rtx_grant),
      .txsched_rtx_discard      (txsched_rtx_discard),
      .csr_txsched_host_req     (csr_txsched_host_req),
      .txsched_csr_host_grant   (txsched_csr_host_grant),
      .txsched_txspec_grant     (txsched_txspec_grant),
      .txspec_txsched_ready     (txspec_txsched_ready),
      .txsched_txspec_late_valid(txsched_txspec_late_valid),
      .txsched_txspec_late      (txsched_txspec_late),
      .txsched_txspec_go_valid  (txsched_txspec_go_valid),
      .txsched_txspec_go        (txsched_txspec_go),
      .txsched_ordtab_arm_req   (txsched_ordtab_arm_req),
      .ordtab_txsched_arm_rsp   (ordtab_txsched_arm_rsp),
      .txsched_ordtab_arm_take  (txsched_ordtab_arm_take),
      .txspec_commit            (txspec_commit),
      .mac_time_tx_start        (mac_time_tx_start),
      .mac_time_tx_lane4        (mac_time_tx_lane4),
      .time_txsched_tx_ts       (time_txsched_tx_ts),
      .time_cycle               (time_cycle),
      .csr_session_cfg          (csr_session_cfg),
      .csr_tpl_wr               (csr_tpl_wr),
      .csr_mtpl_wr              (csr_mtpl_wr)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    gy_txspec #(
        .SESSIONS(SESSIONS),
        .PORT    (p)
    ) u_txspec (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .txsched_txspec_grant        (txsched_txspec_grant[p]),
        .txspec_txsched_ready        (txspec_txsched_ready[p]),
        .txsched_txspec_late_valid   (txsched_txspec_late_valid[p]),
        .txsched_txspec_late         (txsched_txspec_late[p]),
        .txsched_txspec_go_valid     (txsched_txspec_go_valid[p]),
        .txsched_txspec_go           (txsched_txspec_go[p]),
        .session_hot                 (session_hot),
        .session_txspec_close_valid  (session_txspec_close_valid),
        .session_txspec_close_session(session_txspec_close_session),
        .txspec_tcprx_rcv_session    (txspec_tcprx_rcv_session[p]),
        .tcprx_txspec_rcv            (tcprx_txspec_rcv[p]),
        .rtx_txsched_stage           (rtx_txsched_stage[p]),
        .txspec_rtx_rd_addr          (txspec_rtx_rd_addr[p]),
        .rtx_txspec_rd_data          (rtx_txspec_rd_data[p]),
        .csr_txspec_host_beat        (csr_txspec_host_beat[p]),
        .txspec_csr_host_pop         (txspec_csr_host_pop[p]),
        .csr_tpl_wr                  (csr_tpl_wr),
        .csr_mtpl_wr                 (csr_mtpl_wr),
        .txspec_mac_start            (txspec_mac_start[p]),
        .txspec_mac_beat             (txspec_mac_beat[p]),
        .mac_txspec_ready            (mac_txspec_ready[p]),
        .mac_txspec_lane4            (mac_txspec_lane4[p]),
        .time_txsched_tx_ts          (time_txsched_tx_ts[p]),
        .txspec_commit               (txspec_commit[p]),
        .txspec_rtx_append           (txspec_rtx_append[p])
    );

    gy_rx_beat_t unused_mac_rxparse_beat;
    gy_rx_end_t  unused_mac_rxparse_end;
    logic        unused_mac_time_rx_start;
    logic        unused_mac_time_rx_lane4;
    logic        unused_mac_csr_rx_good;
    logic        unused_mac_csr_rx_drop_valid;
    gy_rxdrop_e  unused_mac_csr_rx_drop;
    logic        unused_mac_csr_tx_frame;
    logic        unused_mac_csr_tx_killed;

    gy_mac u_mac (
        .clk                  (clk),
        .rst_n                (rst_n),
        .top_ready            (top_ready),
        .xgmii_rx_data        ({8{GY_XGMII_IDLE}}),
        .xgmii_rx_ctrl        (8'hFF),
        .xgmii_tx_data        (xgmii_tx_data[p]),
        .xgmii_tx_ctrl        (xgmii_tx_ctrl[p]),
        .mac_rxparse_beat     (unused_mac_rxparse_beat),
        .mac_rxparse_end      (unused_mac_rxparse_end),
        .mac_time_rx_start    (unused_mac_time_rx_start),
        .mac_time_rx_lane4    (unused_mac_time_rx_lane4),
        .mac_time_tx_start    (mac_time_tx_start[p]),
        .mac_time_tx_lane4    (mac_time_tx_lane4[p]),
        .txspec_mac_start     (txspec_mac_start[p]),
        .txspec_mac_beat      (txspec_mac_beat[p]),
        .mac_txspec_ready     (mac_txspec_ready[p]),
        .mac_txspec_lane4     (mac_txspec_lane4[p]),
        .mac_csr_rx_good      (unused_mac_csr_rx_good),
        .mac_csr_rx_drop_valid(unused_mac_csr_rx_drop_valid),
        .mac_csr_rx_drop      (unused_mac_csr_rx_drop),
        .mac_csr_tx_frame     (unused_mac_csr_tx_frame),
        .mac_csr_tx_killed    (unused_mac_csr_tx_killed)
    );
  end : g_port

  gy_ts_t [PORTS-1:0] unused_time_frame_rx_ts;
  logic               unused_time_us_tick;
  logic               unused_time_ms_tick;

  gy_time #(
      .PORTS(PORTS)
  ) u_time (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_in           (time_in),
      .csr_time_rx_offset('0),
      .csr_time_tx_offset('0),
      .csr_time_tick_step(gy_tick_step_t'(8)),
      .mac_time_rx_start ('0),
      .mac_time_rx_lane4 ('0),
      .mac_time_tx_start (mac_time_tx_start),
      .mac_time_tx_lane4 (mac_time_tx_lane4),
      .time_frame_rx_ts  (unused_time_frame_rx_ts),
      .time_txsched_tx_ts(time_txsched_tx_ts),
      .time_cycle        (time_cycle),
      .time_us_tick      (unused_time_us_tick),
      .time_ms_tick      (unused_time_ms_tick)
  );

  // ---- Session and receive state -------------------------------------------------------
  // Commits reach the session state session_latency cycles after the
  // broadcast, as a stand-in for gy_session.

  gy_sess_hot_t hot [SESSIONS];
  bit [31:0]    rcv_nxt [SESSIONS];
  bit [15:0]    rcv_win [SESSIONS];

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      session_hot[s] = hot[s];
    end
  end

  typedef struct {
    longint        due;
    gy_tx_commit_t commit;
  } effect_t;

  effect_t effects[$];
  effect_t ack_effects[$];

  function automatic void apply_commit(input gy_tx_commit_t c);
    bit [31:0] end_seq;
    int        s;
    s = int'(c.session);
    if (!c.commit || c.kind == GY_TXK_HOST) begin
      return;
    end
    end_seq = c.seq + 32'(c.len) + 32'(c.syn) + 32'(c.fin);
    if ($signed(end_seq - hot[s].snd_nxt) > 0) begin
      hot[s].snd_nxt = end_seq;
    end
    if (c.sequenced) begin
      hot[s].out_vseq = hot[s].out_vseq + 1;
    end
    if (session_txsched_req_valid[s] && session_txsched_req_kind[s] == c.kind) begin
      session_txsched_req_valid[s] = 1'b0;
    end
  endfunction

  // gy_tcprx sees the commit directly and clears a satisfied ACK request in
  // the next cycle
  function automatic void apply_ack(input gy_tx_commit_t c);
    int s;
    s = int'(c.session);
    if (c.commit && c.kind != GY_TXK_HOST && c.kind != GY_TXK_SYN
        && (c.kind == GY_TXK_ACK || c.ack_num == rcv_nxt[s])) begin
      tcprx_txsched_ack_req[s] = 1'b0;
    end
  endfunction

  always @(negedge clk) begin
    while (effects.size() > 0 && effects[0].due <= cyc) begin
      apply_commit(effects[0].commit);
      void'(effects.pop_front());
    end
    while (ack_effects.size() > 0 && ack_effects[0].due <= cyc) begin
      apply_ack(ack_effects[0].commit);
      void'(ack_effects.pop_front());
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_rcv
    always @(posedge clk) begin
      tcprx_txspec_rcv[p].rcv_nxt <= rcv_nxt[int'(txspec_tcprx_rcv_session[p])%SESSIONS];
      tcprx_txspec_rcv[p].window  <= rcv_win[int'(txspec_tcprx_rcv_session[p])%SESSIONS];
    end
  end

  // ---- Order table -------------------------------------------------------------------------

  gy_ot_arm_req_t ot_req_q;
  gy_refuse_e     ot_refuse_map[bit [63:0]];

  always @(posedge clk) begin
    ot_req_q <= txsched_ordtab_arm_req;
  end

  always_comb begin
    ordtab_txsched_arm_rsp.valid = ot_req_q.valid;
    ordtab_txsched_arm_rsp.cause = GY_REFUSE_NONE;
    if (ot_req_q.valid && ot_refuse_map.exists(ot_req_q.clid)) begin
      ordtab_txsched_arm_rsp.cause = ot_refuse_map[ot_req_q.clid];
    end
  end

  // ---- Retransmit staging ----------------------------------------------------------------------

  gy_rtx_stage_t        stage       [PORTS];
  bit            [63:0] stage_buf   [PORTS] [32];
  int                   rtx_grants  [PORTS];
  int                   rtx_discards[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_rtx
    assign rtx_txsched_stage[p] = stage[p];

    always @(posedge clk) begin
      rtx_txspec_rd_data[p] <= stage_buf[p][txspec_rtx_rd_addr[p]];
      if (txsched_rtx_grant[p]) begin
        rtx_grants[p] <= rtx_grants[p] + 1;
      end
      if (txsched_rtx_discard[p]) begin
        rtx_discards[p] <= rtx_discards[p] + 1;
      end
    end

    always @(negedge clk) begin
      if (rst_n && ($past(txsched_rtx_grant[p]) || $past(txsched_rtx_discard[p]))) begin
        stage[p].valid = 1'b0;
      end
    end
  end : g_rtx

  // ---- Host transmit queue ---------------------------------------------------------------------

  gy_tx_beat_t host_q     [PORTS] [$];
  int          host_frames[PORTS];
  bytes_t      host_sent  [PORTS] [$];

  for (genvar p = 0; p < PORTS; p++) begin : g_host
    assign csr_txsched_host_req[p] = (host_frames[p] > 0);
    assign csr_txspec_host_beat[p] = (host_q[p].size() > 0) ? host_q[p][0] : '0;

    always @(posedge clk) begin
      if (txspec_csr_host_pop[p] && host_q[p].size() > 0) begin
        if (host_q[p][0].eof) begin
          host_frames[p] <= host_frames[p] - 1;
        end
        void'(host_q[p].pop_front());
      end
    end
  end : g_host

  task automatic queue_host(input int p, input bytes_t data);
    int n;
    n = data.size();
    for (int b = 0; b < n; b += 8) begin
      gy_tx_beat_t beat;
      beat       = '0;
      beat.valid = 1'b1;
      beat.sof   = (b == 0);
      beat.eof   = (b + 8 >= n);
      beat.bytes = (b + 8 >= n) ? 4'(n - b) : 4'd8;
      for (int i = 0; i < 8; i++) begin
        if (b + i < n) begin
          beat.data[8*i+:8] = data[b+i];
        end
      end
      host_q[p].push_back(beat);
    end
    host_frames[p] = host_frames[p] + 1;
    host_sent[p].push_back(data);
  endtask

  // Takes a wire frame that carries a queued host frame, padded to 60 bytes
  // by the MAC, with a good FCS
  function automatic bit host_match(input int p, input bytes_t raw);
    foreach (host_sent[p][k]) begin
      bytes_t want;
      int     n;
      want = host_sent[p][k];
      while (want.size() < 60) begin
        want.push_back(8'h00);
      end
      n = raw.size();
      if (n == want.size() + 4 && raw[0:n-5] == want
          && {raw[n-1], raw[n-2], raw[n-3], raw[n-4]} == crc32(raw, n - 4)) begin
        host_sent[p].delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---- Wire monitor ------------------------------------------------------------------------------
  // Decodes xgmii_tx into frames, destination address through FCS

  typedef struct {
    longint start;
    bit     lane4;
    bytes_t data;
    bit     killed;
    longint finish;
  } wire_t;

  wire_t  wires      [PORTS] [$];
  int     wire_count [PORTS];
  int     start_count[PORTS];
  longint starts     [PORTS] [$];
  bit     start_lanes[PORTS] [$];
  longint start_times[PORTS] [$];

  for (genvar p = 0; p < PORTS; p++) begin : g_wire
    bit    in_frame;
    int    preamble;
    wire_t current;

    always @(posedge clk) begin
      if (!rst_n) begin
        in_frame = 1'b0;
      end else begin
        for (int i = 0; i < 8; i++) begin
          byte unsigned lane_byte;
          bit           lane_ctrl;
          lane_byte = xgmii_tx_data[p][8*i+:8];
          lane_ctrl = xgmii_tx_ctrl[p][i];
          if (!in_frame) begin
            if (lane_ctrl && lane_byte == GY_XGMII_START) begin
              if (i != 0 && i != 4) begin
                $display("FAIL: %s: port %0d start in lane %0d", test_name, p, i);
                errors++;
              end
              in_frame       = 1'b1;
              preamble       = 7;
              current.start  = cyc;
              current.lane4  = (i == 4);
              current.killed = 1'b0;
              current.data   = {};
              starts[p].push_back(cyc);
              start_times[p].push_back(time_frac_total);
              start_lanes[p].push_back(i == 4);
              start_count[p]++;
            end
          end else if (preamble > 0) begin
            preamble--;
          end else if (!lane_ctrl) begin
            current.data.push_back(lane_byte);
          end else begin
            current.killed = (lane_byte != GY_XGMII_TERM);
            current.finish = cyc;
            in_frame       = 1'b0;
            wires[p].push_back(current);
            wire_count[p]++;
          end
        end
      end
    end
  end : g_wire

  // ---- Event logs ------------------------------------------------------------------------------------

  typedef struct {
    longint        at;
    gy_tx_commit_t commit;
  } commit_log_t;

  typedef struct {
    longint at;
    int     session;
    int     cause;
  } refuse_log_t;

  typedef struct {
    longint    first;
    int        session;
    bit [31:0] seq;
    bytes_t    data;
  } append_log_t;

  commit_log_t    commits   [PORTS] [$];
  refuse_log_t    refusals  [    $];
  longint         takes     [    $];
  longint         start_at  [    $];
  gy_ord_start_t  start_log [    $];
  longint         status_at [    $];
  gy_ord_status_t status_log[    $];
  append_log_t    appends   [PORTS] [$];
  longint         grant_at  [PORTS] [$];
  gy_tx_grant_t   grant_log [PORTS] [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ord_refuse_valid) begin
        $display("INFO: %s: refusal in %0d session %0d cause %0d", test_name, cyc,
                 ord_refuse.session, ord_refuse.cause);
        refusals.push_back('{cyc, int'(ord_refuse.session), int'(ord_refuse.cause)});
      end
      if (txsched_ordtab_arm_take) begin
        takes.push_back(cyc);
      end
      if (ord_start_valid) begin
        start_at.push_back(cyc);
        start_log.push_back(ord_start);
      end
      if (ord_status_valid) begin
        status_at.push_back(cyc);
        status_log.push_back(ord_status);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (txspec_commit[p].valid) begin
          commits[p].push_back('{cyc, txspec_commit[p]});
          effects.push_back('{cyc + session_latency, txspec_commit[p]});
          ack_effects.push_back('{cyc + 1, txspec_commit[p]});
        end
        if (txsched_txspec_grant[p].valid) begin
          grant_at[p].push_back(cyc);
          grant_log[p].push_back(txsched_txspec_grant[p]);
        end
        if (txspec_rtx_append[p].valid) begin
          if (txspec_rtx_append[p].first) begin
            append_log_t entry;
            entry.first   = cyc;
            entry.session = int'(txspec_rtx_append[p].session);
            entry.seq     = txspec_rtx_append[p].seq;
            entry.data    = {};
            appends[p].push_back(entry);
          end
          for (int i = 0; i < int'(txspec_rtx_append[p].bytes); i++) begin
            appends[p][appends[p].size()-1].data.push_back(txspec_rtx_append[p].data[8*i+:8]);
          end
        end
      end
    end
  end

  // Every frame that ends with a terminate must carry good checksums. Host
  // frames are matched against the host queue or carry ethertype 88B5.
  int checked_wires[PORTS];

  always @(negedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      while (checked_wires[p] < wires[p].size()) begin
        wire_t  w;
        frame_t f;
        w = wires[p][checked_wires[p]];
        if (!w.killed && !host_match(p, w.data)
            && (w.data.size() < 14 || {w.data[12], w.data[13]} != 16'h88B5)) begin
          f = parse_frame(w.data);
          if (!f.ok) begin
            $display("FAIL: %s: port %0d frame at %0d: %s", test_name, p, w.start, f.error);
            errors++;
          end
        end
        checked_wires[p]++;
      end
    end
  end

  // ---- Stimulus helpers ---------------------------------------------------------------------------------

  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_cycle(input longint at);
    if (cyc > at) begin
      $display("FAIL: %s: cycle %0d already passed at %0d", test_name, at, cyc);
      errors++;
    end
    while (cyc < at) @(negedge clk);
  endtask

  // Drives one arm in the current cycle and returns its cycle 0
  task automatic arm(input int s, input int tpl, input bit [63:0] clid, input bit [63:0] orig,
                     output longint at);
    at                = cyc;
    ord_arm_valid     = 1'b1;
    ord_arm.session   = gy_sess_t'(s);
    ord_arm.tpl       = GY_TPL_W'(tpl);
    ord_arm.clid      = clid;
    ord_arm.orig_clid = orig;
    @(negedge clk);
    ord_arm_valid = 1'b0;
  endtask

  task automatic late(input int s, input bit [63:0] price, input bit [31:0] qty);
    ord_late_valid   = 1'b1;
    ord_late.session = gy_sess_t'(s);
    ord_late.price   = price;
    ord_late.qty     = qty;
    @(negedge clk);
    ord_late_valid = 1'b0;
  endtask

  task automatic go(input int s, input bit abort);
    ord_go_valid   = 1'b1;
    ord_go.session = gy_sess_t'(s);
    ord_go.abort   = abort;
    @(negedge clk);
    ord_go_valid = 1'b0;
  endtask

  // Drives late fields and go in the same cycle
  task automatic late_and_go(input int s, input bit [63:0] price, input bit [31:0] qty);
    ord_late_valid   = 1'b1;
    ord_late.session = gy_sess_t'(s);
    ord_late.price   = price;
    ord_late.qty     = qty;
    ord_go_valid     = 1'b1;
    ord_go.session   = gy_sess_t'(s);
    ord_go.abort     = 1'b0;
    @(negedge clk);
    ord_late_valid = 1'b0;
    ord_go_valid   = 1'b0;
  endtask

  task automatic write_tpl(input int s, input int word, input bit [31:0] data);
    csr_tpl_wr.valid   = 1'b1;
    csr_tpl_wr.session = gy_sess_t'(s);
    csr_tpl_wr.word    = 4'(word);
    csr_tpl_wr.data    = data;
    @(negedge clk);
    csr_tpl_wr.valid = 1'b0;
  endtask

  task automatic write_mtpl_word(input int t, input int word, input bit [31:0] data);
    csr_mtpl_wr.valid = 1'b1;
    csr_mtpl_wr.tpl   = GY_TPL_W'(t);
    csr_mtpl_wr.word  = 6'(word);
    csr_mtpl_wr.data  = data;
    @(negedge clk);
    csr_mtpl_wr.valid = 1'b0;
  endtask

  bytes_t tpl_bytes[GY_MSG_TEMPLATES];

  // Writes a whole template in ascending word order; bytes past the length
  // in the last word carry filler that the engine must never send.
  task automatic write_mtpl(input int t, input bytes_t msg);
    int words;
    tpl_bytes[t] = msg;
    words        = (msg.size() + 3) / 4;
    for (int k = 0; k < words; k++) begin
      bit [31:0] data;
      for (int i = 0; i < 4; i++) begin
        data[8*(3-i)+:8] = (4 * k + i < msg.size()) ? msg[4*k+i] : 8'hEE;
      end
      write_mtpl_word(t, k, data);
    end
  endtask

  task automatic write_cfg(input int s, input int n, input int w);
    csr_session_cfg                = '0;
    csr_session_cfg.valid          = 1'b1;
    csr_session_cfg.session        = gy_sess_t'(s);
    csr_session_cfg.cfg.throttle_n = 5'(n);
    csr_session_cfg.cfg.throttle_w = 32'(w);
    @(negedge clk);
    csr_session_cfg.valid = 1'b0;
  endtask

  // ---- Session set-up -----------------------------------------------------------------------------------

  function automatic int port_of(input int s);
    return s % PORTS;
  endfunction

  function automatic bit tagged_of(input int s);
    return s >= 4;
  endfunction

  function automatic bit [47:0] local_mac(input int s);
    return 48'h02_00_5E_10_00_00 + 48'(s);
  endfunction

  function automatic bit [47:0] peer_mac(input int s);
    return 48'h02_00_5E_20_00_00 + 48'(s * 3);
  endfunction

  function automatic bit [31:0] local_ip(input int s);
    return 32'h0A_00_00_01 + 32'(s << 8);
  endfunction

  function automatic bit [31:0] peer_ip(input int s);
    return 32'hC0_A8_64_05 + 32'(s * 7);
  endfunction

  function automatic bit [15:0] local_port(input int s);
    return 16'd40000 + 16'(s);
  endfunction

  function automatic bit [15:0] peer_port(input int s);
    return 16'd9100 + 16'(s);
  endfunction

  task automatic setup_session(input int s, input bit [31:0] iss);
    bit [47:0] dst;
    bit [47:0] src;
    dst = peer_mac(s);
    src = local_mac(s);
    write_tpl(s, 0, dst[47:16]);
    write_tpl(s, 1, {dst[15:0], src[47:32]});
    write_tpl(s, 2, src[31:0]);
    write_tpl(s, 3, {tagged_of(s), 15'd0, 16'h2000 + 16'(s)});
    write_tpl(s, 4, local_ip(s));
    write_tpl(s, 5, peer_ip(s));
    write_tpl(s, 6, {local_port(s), peer_port(s)});
    write_tpl(s, 7, {16'd0, 8'h28 + 8'(s), 8'd64 - 8'(s)});
    write_tpl(s, 8, 32'h5553_4552);
    write_tpl(s, 9, 32'h3030_3030 + 32'(s));
    write_tpl(s, 10, {12'd0, 4'd7, 16'd1460 - 16'(s)});
    hot[s]            = '0;
    hot[s].tcp_state  = GY_TCP_ESTABLISHED;
    hot[s].ven_state  = GY_VEN_LIVE;
    hot[s].port       = gy_port_t'(port_of(s));
    hot[s].arm_ok     = 1'b1;
    hot[s].snd_una    = iss;
    hot[s].snd_nxt    = iss;
    hot[s].send_limit = iss + 32'd4064;
    hot[s].out_vseq   = 32'd1;
    hot[s].in_vseq    = 32'd40 + 32'(s);
    rcv_nxt[s]        = 32'h7000_0000 + 32'(s * 32'h0101);
    rcv_win[s]        = 16'd8192 - 16'(s);
  endtask

  function automatic bytes_t order_template(input byte unsigned kind, input int len);
    bytes_t msg;
    msg = {};
    for (int i = 0; i < len; i++) begin
      msg.push_back(8'(8'h30 + i * 7));
    end
    msg[0] = 8'((len - 2) >> 8);
    msg[1] = 8'(len - 2);
    msg[2] = kind;
    return msg;
  endfunction

  // Resets the units and the stand-ins, programs the templates and opens
  // the ports; returns in the first cycle with top_ready high.
  task automatic setup_reset();
    ord_arm_valid                = 1'b0;
    ord_arm                      = '0;
    ord_late_valid               = 1'b0;
    ord_late                     = '0;
    ord_go_valid                 = 1'b0;
    ord_go                       = '0;
    csr_session_cfg              = '0;
    csr_mtpl_wr                  = '0;
    csr_tpl_wr                   = '0;
    session_txsched_req_valid    = '0;
    session_txsched_req_kind     = '{default: GY_TXK_HEARTBEAT};
    tcprx_txsched_ack_req        = '0;
    session_txspec_close_valid   = 1'b0;
    session_txspec_close_session = '0;
    for (int p = 0; p < PORTS; p++) begin
      stage[p]       = '0;
      host_frames[p] = 0;
      host_q[p]      = {};
    end
    for (int s = 0; s < SESSIONS; s++) begin
      hot[s] = '0;
    end
    effects         = {};
    ack_effects     = {};
    session_latency = SessionLatency;
    top_ready       = 1'b0;
    rst_n           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int s = 0; s < SESSIONS; s++) begin
      setup_session(s, 32'h1000_0000 * (s + 1) + 32'h123);
    end
    write_mtpl(0, order_template(TypeNew, 41));
    write_mtpl(1, order_template(TypeCancel, 19));
    write_mtpl(2, order_template(TypeReplace, 31));
    write_mtpl(3, order_template(TypeNew, 230));
    write_mtpl(4, order_template(8'h41, 20));
    write_mtpl(6, order_template(TypeNew, 57));
    write_mtpl(7, order_template(TypeReplace, 44));
    // Template 5 has its words out of order and must be refused
    write_mtpl_word(5, 0, 32'h0027_4E00);
    write_mtpl_word(5, 2, 32'h0);
    write_mtpl_word(5, 1, 32'h0);
    top_ready = 1'b1;
  endtask

  task automatic setup();
    setup_reset();
    repeat (20) @(negedge clk);
  endtask

  // ---- Checks -------------------------------------------------------------------------------------------

  task automatic fail(input string text);
    $display("FAIL: %s: %s", test_name, text);
    errors++;
  endtask

  function automatic int find_refusal(input longint at);
    foreach (refusals[i]) begin
      if (refusals[i].at == at) begin
        return refusals[i].cause;
      end
    end
    return -1;
  endfunction

  function automatic bit took(input longint at);
    foreach (takes[i]) begin
      if (takes[i] == at) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Waits for start character number idx of a port, counted from reset
  task automatic wait_start(input int p, input int idx, input int limit, output longint at,
                            output bit lane4);
    at    = -1;
    lane4 = 1'b0;
    for (int i = 0; i < limit && start_count[p] <= idx; i++) begin
      @(negedge clk);
    end
    if (start_count[p] <= idx) begin
      fail($sformatf("no start %0d on port %0d within %0d cycles", idx, p, limit));
    end else begin
      at    = starts[p][idx];
      lane4 = start_lanes[p][idx];
    end
  endtask

  // Waits for the wire frame that started in cycle at
  task automatic wait_wire(input int p, input longint at, output wire_t w);
    bit found;
    found = 1'b0;
    for (int i = 0; i < 200 && !found; i++) begin
      foreach (wires[p][k]) begin
        if (wires[p][k].start == at) begin
          w     = wires[p][k];
          found = 1'b1;
        end
      end
      if (!found) begin
        @(negedge clk);
      end
    end
    if (!found) begin
      fail($sformatf("frame started at %0d on port %0d never ended", at, p));
    end
  endtask

  task automatic wait_status(input int s, input longint after, output longint at,
                             output gy_ord_status_t st);
    bit found;
    found = 1'b0;
    at    = -1;
    for (int i = 0; i < 300 && !found; i++) begin
      foreach (status_log[k]) begin
        if (!found && status_at[k] > after && int'(status_log[k].session) == s) begin
          at    = status_at[k];
          st    = status_log[k];
          found = 1'b1;
        end
      end
      if (!found) begin
        @(negedge clk);
      end
    end
    if (!found) begin
      fail($sformatf("no status for session %0d after %0d", s, after));
    end
  endtask

  function automatic int find_commit(input int p, input int s, input longint after);
    foreach (commits[p][k]) begin
      if (commits[p][k].at > after && int'(commits[p][k].commit.session) == s) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int find_append(input int p, input int s, input longint after);
    foreach (appends[p][k]) begin
      if (appends[p][k].first > after && appends[p][k].session == s) begin
        return k;
      end
    end
    return -1;
  endfunction

  // An append starts in the cycle after its commit, or right after the append
  // ahead of it on the port when that one is still running.
  function automatic longint append_due(input int p, input int ai, input longint commit_at);
    longint due;
    due = commit_at + 1;
    if (ai > 0) begin
      longint ahead_end;
      ahead_end = appends[p][ai-1].first + (appends[p][ai-1].data.size() + 7) / 8;
      if (ahead_end > due) begin
        due = ahead_end;
      end
    end
    return due;
  endfunction

  function automatic int find_start(input int p, input longint at);
    foreach (starts[p][k]) begin
      if (starts[p][k] == at) begin
        return k;
      end
    end
    return 0;
  endfunction

  function automatic int frame_len(input int s, input int msg_len);
    return 54 + (tagged_of(s) ? 4 : 0) + msg_len;
  endfunction

  // Cycle of the first FCS byte, from the interface specification
  function automatic longint fcs_cycle(input longint s_at, input int n, input bit lane4);
    return s_at + 1 + (n + (lane4 ? 4 : 0)) / 8;
  endfunction

  // ---- Order checker ------------------------------------------------------------------------------------
  // Checks the frame, status, commit and append of an order whose start
  // character was seen in cycle s_at. expect_status is the specification's
  // outcome.

  typedef struct {
    int        session;
    int        tpl;
    bit [63:0] clid;
    bit [63:0] orig;
    bit [63:0] price;
    bit [31:0] qty;
    bit [31:0] seq;
    bit [31:0] vseq;
    bit [31:0] ack;
  } order_t;

  task automatic check_order(input order_t o, input longint s_at, input bit lane4,
                             input gy_ostat_e expect_status);
    int             p;
    wire_t          w;
    frame_t         f;
    longint         st_at;
    gy_ord_status_t st;
    int             ci;
    int             ai;
    bytes_t         msg;
    longint         f_cycle;
    p       = port_of(o.session);
    msg     = order_message(tpl_bytes[o.tpl], o.clid, o.orig, o.price, o.qty);
    f_cycle = fcs_cycle(s_at, frame_len(o.session, msg.size()), lane4);
    wait_wire(p, s_at, w);
    wait_status(o.session, s_at, st_at, st);
    idle(40);
    if (st.status != expect_status) begin
      fail($sformatf(
           "session %0d clid %0h status %0d, expected %0d (start %0d lane4 %0d)",
           o.session,
           o.clid,
           st.status,
           expect_status,
           s_at,
           lane4
           ));
    end
    if (st.clid != o.clid) begin
      fail($sformatf("status clid %0h, expected %0h", st.clid, o.clid));
    end
    ci = find_commit(p, o.session, s_at);
    if (ci < 0) begin
      fail("no commit");
      return;
    end
    if (commits[p][ci].at > f_cycle) begin
      fail($sformatf("commit in %0d after F = %0d", commits[p][ci].at, f_cycle));
    end
    if (st_at != commits[p][ci].at + 1) begin
      fail($sformatf("status in %0d, commit in %0d", st_at, commits[p][ci].at));
    end
    // Transmit timestamp: time of the start cycle plus the lane offset
    begin
      longint stamp;
      bit     seen;
      stamp = start_times[p][find_start(p, s_at)] + (lane4 ? (64'd1 << 16) + 64'd18350 : 64'd0);
      seen  = 1'b0;
      foreach (start_at[k]) begin
        if (start_at[k] == s_at + 1) begin
          seen = 1'b1;
          if ({start_log[k].ts.ns, start_log[k].ts.frac} != 46'(stamp)
              || int'(start_log[k].session) != o.session) begin
            fail($sformatf(
                 "ord_start ts %0d.%0d session %0d",
                 start_log[k].ts.ns,
                 start_log[k].ts.frac,
                 start_log[k].session
                 ));
          end
        end
      end
      if (!seen) begin
        fail($sformatf("no ord_start in cycle s+1 = %0d", s_at + 1));
      end
      if ({st.ts.ns, st.ts.frac} != 46'(stamp)) begin
        fail("status timestamp differs from the start stamp");
      end
    end
    if (expect_status == GY_OSTAT_SENT) begin
      if (w.killed) begin
        fail($sformatf("order frame at %0d killed", s_at));
        return;
      end
      f = parse_frame(w.data);
      if (!f.ok) begin
        return;
      end
      if (f.payload != msg) begin
        fail($sformatf("payload %s, expected %s", bytes_str(f.payload), bytes_str(msg)));
      end
      if (f.seq != o.seq || f.ack != o.ack || f.flags != 8'h18) begin
        fail($sformatf(
             "seq %08h ack %08h flags %02h, expected %08h %08h 18",
             f.seq,
             f.ack,
             f.flags,
             o.seq,
             o.ack
             ));
      end
      if (f.vlan != tagged_of(
              o.session
          ) || f.src_ip != local_ip(
              o.session
          ) || f.dst_port != peer_port(
              o.session
          ) || f.dst_mac != peer_mac(
              o.session
          )) begin
        fail("header fields differ from the template");
      end
      if (st.vseq != o.vseq) begin
        fail($sformatf("vseq %0d, expected %0d", st.vseq, o.vseq));
      end
      ai = find_append(p, o.session, commits[p][ci].at);
      if (ai < 0) begin
        fail("no append after the commit");
      end else begin
        if (appends[p][ai].first != append_due(p, ai, commits[p][ci].at)) begin
          fail($sformatf(
               "append starts in %0d, commit in %0d, due in %0d",
               appends[p][ai].first,
               commits[p][ci].at,
               append_due(
                   p, ai, commits[p][ci].at
               )
               ));
        end
        if (appends[p][ai].data != msg || appends[p][ai].seq != o.seq) begin
          fail($sformatf("append %s seq %08h", bytes_str(appends[p][ai].data), appends[p][ai].seq));
        end
      end
    end else begin
      if (!w.killed) begin
        fail($sformatf("aborted order frame at %0d ended with a terminate", s_at));
      end
      if (commits[p][ci].commit.commit) begin
        fail("aborted order committed");
      end
      if (find_append(p, o.session, s_at) >= 0) begin
        fail("aborted order appended");
      end
    end
  endtask

  function automatic order_t new_order(input int s, input int tpl, input bit [63:0] clid);
    order_t o;
    o.session = s;
    o.tpl     = tpl;
    o.clid    = clid;
    o.orig    = clid ^ 64'h5A5A_0000_0000_A5A5;
    o.price   = {clid[31:0], 32'hC0FF_EE00} ^ 64'h1357_9BDF_0246_8ACE;
    o.qty     = clid[31:0] ^ 32'h0F0F_1234;
    o.seq     = hot[s].snd_nxt;
    o.vseq    = hot[s].out_vseq;
    o.ack     = rcv_nxt[s];
    return o;
  endfunction

  // Arms an order now and checks that it is accepted
  task automatic arm_order(input order_t o, output longint at);
    arm(o.session, o.tpl, o.clid, o.orig, at);
    idle(3);
    if (find_refusal(at + 3) >= 0) begin
      fail($sformatf("arm at %0d refused with cause %0d", at, find_refusal(at + 3)));
    end
    if (!took(at + 2)) begin
      fail($sformatf("arm at %0d not taken in cycle 2", at));
    end
  endtask

  // ---- Tests ----------------------------------------------------------------------------------------------

  `include "tb_tx_tests.svh"

  // ---- Run ------------------------------------------------------------------------------------------------

  initial begin
    cyc             = 0;
    errors          = 0;
    time_frac_total = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "none";
    end
    setup();
    run_test(test_name);
    idle(50);
    $display("INFO: %s: %0d cycles, frames %0d/%0d, commits %0d/%0d, refusals %0d", test_name, cyc,
             wire_count[0], wire_count[1], commits[0].size(), commits[1].size(), refusals.size());
    if (errors == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      $display("FAIL: %s: %0d errors", test_name, errors);
    end
    $finish;
  end

  initial begin
    #(MaxCycles * 2);
    $display("FAIL: %s: watchdog expired", test_name);
    $finish;
  end

endmodule
