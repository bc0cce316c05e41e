// =============================================================================
// gy_csr_pkg.sv : Register map, counter and host queue types
// =============================================================================

package gy_csr_pkg;

  import gy_pkg::*;

  // ---- Identification -------------------------------------------------------

  localparam logic [31:0] GY_CSR_ID = 32'h4759_544F;
  localparam logic [31:0] GY_CSR_VERSION = 32'h0001_0000;

  // ---- Register offsets -----------------------------------------------------

  localparam logic [15:0] GY_CSR_ID_ADDR = 16'h0000;
  localparam logic [15:0] GY_CSR_VERSION_ADDR = 16'h0004;
  localparam logic [15:0] GY_CSR_BUILD_ADDR = 16'h0008;
  localparam logic [15:0] GY_CSR_STATUS_ADDR = 16'h000C;
  localparam logic [15:0] GY_CSR_IRQ_STATUS_ADDR = 16'h0010;
  localparam logic [15:0] GY_CSR_IRQ_ENABLE_ADDR = 16'h0014;
  localparam logic [15:0] GY_CSR_EVENT_LO_ADDR = 16'h0018;
  localparam logic [15:0] GY_CSR_EVENT_HI_ADDR = 16'h001C;
  localparam logic [15:0] GY_CSR_TIME_BASE = 16'h0020;
  localparam logic [15:0] GY_CSR_SHADOW_PORT_ADDR = 16'h0040;
  localparam logic [15:0] GY_CSR_SHADOW_ISS_ADDR = 16'h0044;
  localparam logic [15:0] GY_CSR_RESERVED_0_ADDR = 16'h0048;
  localparam logic [15:0] GY_CSR_RESERVED_1_ADDR = 16'h004C;
  localparam logic [15:0] GY_CSR_RESERVED_2_ADDR = 16'h0050;
  localparam logic [15:0] GY_CSR_SHADOW_TIMERS_ADDR = 16'h0054;
  localparam logic [15:0] GY_CSR_SHADOW_THR_N_ADDR = 16'h0058;
  localparam logic [15:0] GY_CSR_SHADOW_THR_W_ADDR = 16'h005C;
  localparam logic [15:0] GY_CSR_SHADOW_RTO_ADDR = 16'h0060;
  localparam logic [15:0] GY_CSR_SHADOW_COMMIT_ADDR = 16'h0064;
  localparam logic [15:0] GY_CSR_SESSION_CMD_ADDR = 16'h0068;
  localparam logic [15:0] GY_CSR_TPL_ADDR_ADDR = 16'h0070;
  localparam logic [15:0] GY_CSR_TPL_DATA_ADDR = 16'h0074;
  localparam logic [15:0] GY_CSR_MTPL_ADDR_ADDR = 16'h0078;
  localparam logic [15:0] GY_CSR_MTPL_DATA_ADDR = 16'h007C;
  localparam logic [15:0] GY_CSR_CAM_REMOTE_IP_ADDR = 16'h0080;
  localparam logic [15:0] GY_CSR_CAM_LOCAL_IP_ADDR = 16'h0084;
  localparam logic [15:0] GY_CSR_CAM_PORTS_ADDR = 16'h0088;
  localparam logic [15:0] GY_CSR_CAM_CTRL_ADDR = 16'h008C;
  localparam logic [15:0] GY_CSR_SHADOW_KEEPALIVE_ADDR = 16'h0090;
  localparam logic [15:0] GY_CSR_SHADOW_CLOSE_ADDR = 16'h0094;
  localparam logic [15:0] GY_CSR_SHADOW_RECONNECT_ADDR = 16'h0098;
  localparam logic [15:0] GY_CSR_SELECT_ADDR = 16'h0100;
  localparam logic [15:0] GY_CSR_SESS_STATE_ADDR = 16'h0104;
  localparam logic [15:0] GY_CSR_SESS_SND_UNA_ADDR = 16'h0108;
  localparam logic [15:0] GY_CSR_SESS_SND_NXT_ADDR = 16'h010C;
  localparam logic [15:0] GY_CSR_SESS_OUT_VSEQ_ADDR = 16'h0110;
  localparam logic [15:0] GY_CSR_SESS_IN_VSEQ_ADDR = 16'h0114;
  localparam logic [15:0] GY_CSR_SESS_CNT_BASE = 16'h0118;
  localparam logic [15:0] GY_CSR_PORT_CNT_BASE = 16'h0200;
  localparam logic [15:0] GY_CSR_PORT_CNT_STRIDE = 16'h0040;
  localparam logic [15:0] GY_CSR_TIME_TICK_STEP_ADDR = 16'h00F0;

  // Shadow set and SHADOW_COMMIT, held off while a commit is pending
  localparam logic [15:0] GY_CSR_SHADOW_FIRST = GY_CSR_SHADOW_PORT_ADDR;
  localparam logic [15:0] GY_CSR_SHADOW_LAST = GY_CSR_SHADOW_COMMIT_ADDR;
  localparam logic [15:0] GY_CSR_SHADOW_TMR_FIRST = GY_CSR_SHADOW_KEEPALIVE_ADDR;
  localparam logic [15:0] GY_CSR_SHADOW_TMR_LAST = GY_CSR_SHADOW_RECONNECT_ADDR;

  localparam logic [15:0] GY_CSR_MSS_DEFAULT = 16'd536;
  localparam logic [15:0] GY_CSR_CLOSE_DEFAULT_MS = 16'd1_000;
  localparam logic [3:0] GY_CSR_TPL_WORD_MSS = 4'd10;

  // ---- Shadow set -----------------------------------------------------------

  typedef struct packed {
    gy_port_t    port;
    gy_seq_t     iss;
    logic [15:0] hb_interval_ms;
    logic [15:0] silence_ms;
    logic [4:0]  throttle_n;
    logic [31:0] throttle_w;
    logic [15:0] rto_min_ms;
    logic [3:0]  retry_limit;
  } gy_csr_shadow_t;

  // ---- Register decode ------------------------------------------------------

  typedef enum logic [5:0] {
    GY_CSR_REG_NONE,
    GY_CSR_REG_ID,
    GY_CSR_REG_VERSION,
    GY_CSR_REG_BUILD,
    GY_CSR_REG_STATUS,
    GY_CSR_REG_IRQ_STATUS,
    GY_CSR_REG_IRQ_ENABLE,
    GY_CSR_REG_EVENT_LO,
    GY_CSR_REG_EVENT_HI,
    GY_CSR_REG_TIME_RX_NS,
    GY_CSR_REG_TIME_RX_FRAC,
    GY_CSR_REG_TIME_TX_NS,
    GY_CSR_REG_TIME_TX_FRAC,
    GY_CSR_REG_SHADOW_PORT,
    GY_CSR_REG_SHADOW_ISS,
    GY_CSR_REG_RESERVED,
    GY_CSR_REG_SHADOW_TIMERS,
    GY_CSR_REG_SHADOW_THR_N,
    GY_CSR_REG_SHADOW_THR_W,
    GY_CSR_REG_SHADOW_RTO,
    GY_CSR_REG_SHADOW_COMMIT,
    GY_CSR_REG_SESSION_CMD,
    GY_CSR_REG_TPL_ADDR,
    GY_CSR_REG_TPL_DATA,
    GY_CSR_REG_MTPL_ADDR,
    GY_CSR_REG_MTPL_DATA,
    GY_CSR_REG_CAM_REMOTE_IP,
    GY_CSR_REG_CAM_LOCAL_IP,
    GY_CSR_REG_CAM_PORTS,
    GY_CSR_REG_CAM_CTRL,
    GY_CSR_REG_SELECT,
    GY_CSR_REG_SESS_STATE,
    GY_CSR_REG_SESS_SND_UNA,
    GY_CSR_REG_SESS_SND_NXT,
    GY_CSR_REG_SESS_OUT_VSEQ,
    GY_CSR_REG_SESS_IN_VSEQ,
    GY_CSR_REG_SESS_CNT,
    GY_CSR_REG_PORT_CNT,
    GY_CSR_REG_SHADOW_KEEPALIVE,
    GY_CSR_REG_SHADOW_CLOSE,
    GY_CSR_REG_SHADOW_RECONNECT,
    GY_CSR_REG_TIME_TICK_STEP
  } gy_csr_reg_e;

  // Register, the port of a per-port register and the counter index
  typedef struct packed {
    gy_csr_reg_e reg_id;
    gy_port_t    port;
    logic [3:0]  index;
  } gy_csr_decode_t;

  // ---- Port counters --------------------------------------------------------

  typedef enum logic [3:0] {
    GY_PCNT_RX_GOOD,
    GY_PCNT_RX_RUNT,
    GY_PCNT_RX_OVERSIZE,
    GY_PCNT_RX_FCS,
    GY_PCNT_RX_ERROR,
    GY_PCNT_RX_HOST,
    GY_PCNT_RX_HOST_DROP,
    GY_PCNT_TX_FRAMES,
    GY_PCNT_TX_KILLED,
    GY_PCNT_TX_HOST_DROP
  } gy_pcnt_e;

  localparam int unsigned GY_PCNT_COUNT = 10;
  localparam int unsigned GY_SCNT_COUNT = 4;

  typedef logic [GY_PCNT_COUNT-1:0][GY_CNT_W-1:0] gy_pcnt_set_t;

  // ---- Address decode -------------------------------------------------------
  // Time offsets and port counters exist only for the ports of the build

  function automatic gy_csr_decode_t gy_csr_decode(input logic [15:0] addr,
                                                   input int unsigned ports);
    gy_csr_decode_t result;
    logic [15:0]    time_base;
    logic [15:0]    count_base;
    logic [15:0]    port_base;
    logic [15:0]    port_offset;
    result      = '0;
    time_base   = addr - GY_CSR_TIME_BASE;
    count_base  = addr - GY_CSR_SESS_CNT_BASE;
    port_base   = addr - GY_CSR_PORT_CNT_BASE;
    port_offset = port_base & (GY_CSR_PORT_CNT_STRIDE - 16'd1);
    unique case (addr)
      GY_CSR_ID_ADDR: result.reg_id = GY_CSR_REG_ID;
      GY_CSR_VERSION_ADDR: result.reg_id = GY_CSR_REG_VERSION;
      GY_CSR_BUILD_ADDR: result.reg_id = GY_CSR_REG_BUILD;
      GY_CSR_STATUS_ADDR: result.reg_id = GY_CSR_REG_STATUS;
      GY_CSR_IRQ_STATUS_ADDR: result.reg_id = GY_CSR_REG_IRQ_STATUS;
      GY_CSR_IRQ_ENABLE_ADDR: result.reg_id = GY_CSR_REG_IRQ_ENABLE;
      GY_CSR_EVENT_LO_ADDR: result.reg_id = GY_CSR_REG_EVENT_LO;
      GY_CSR_EVENT_HI_ADDR: result.reg_id = GY_CSR_REG_EVENT_HI;
      GY_CSR_SHADOW_PORT_ADDR: result.reg_id = GY_CSR_REG_SHADOW_PORT;
      GY_CSR_SHADOW_ISS_ADDR: result.reg_id = GY_CSR_REG_SHADOW_ISS;
      GY_CSR_RESERVED_0_ADDR, GY_CSR_RESERVED_1_ADDR, GY_CSR_RESERVED_2_ADDR:
      result.reg_id = GY_CSR_REG_RESERVED;
      GY_CSR_SHADOW_KEEPALIVE_ADDR: result.reg_id = GY_CSR_REG_SHADOW_KEEPALIVE;
      GY_CSR_SHADOW_CLOSE_ADDR: result.reg_id = GY_CSR_REG_SHADOW_CLOSE;
      GY_CSR_SHADOW_RECONNECT_ADDR: result.reg_id = GY_CSR_REG_SHADOW_RECONNECT;
      GY_CSR_SHADOW_TIMERS_ADDR: result.reg_id = GY_CSR_REG_SHADOW_TIMERS;
      GY_CSR_SHADOW_THR_N_ADDR: result.reg_id = GY_CSR_REG_SHADOW_THR_N;
      GY_CSR_SHADOW_THR_W_ADDR: result.reg_id = GY_CSR_REG_SHADOW_THR_W;
      GY_CSR_SHADOW_RTO_ADDR: result.reg_id = GY_CSR_REG_SHADOW_RTO;
      GY_CSR_SHADOW_COMMIT_ADDR: result.reg_id = GY_CSR_REG_SHADOW_COMMIT;
      GY_CSR_SESSION_CMD_ADDR: result.reg_id = GY_CSR_REG_SESSION_CMD;
      GY_CSR_TPL_ADDR_ADDR: result.reg_id = GY_CSR_REG_TPL_ADDR;
      GY_CSR_TPL_DATA_ADDR: result.reg_id = GY_CSR_REG_TPL_DATA;
      GY_CSR_MTPL_ADDR_ADDR: result.reg_id = GY_CSR_REG_MTPL_ADDR;
      GY_CSR_MTPL_DATA_ADDR: result.reg_id = GY_CSR_REG_MTPL_DATA;
      GY_CSR_CAM_REMOTE_IP_ADDR: result.reg_id = GY_CSR_REG_CAM_REMOTE_IP;
      GY_CSR_CAM_LOCAL_IP_ADDR: result.reg_id = GY_CSR_REG_CAM_LOCAL_IP;
      GY_CSR_CAM_PORTS_ADDR: result.reg_id = GY_CSR_REG_CAM_PORTS;
      GY_CSR_CAM_CTRL_ADDR: result.reg_id = GY_CSR_REG_CAM_CTRL;
      GY_CSR_SELECT_ADDR: result.reg_id = GY_CSR_REG_SELECT;
      GY_CSR_SESS_STATE_ADDR: result.reg_id = GY_CSR_REG_SESS_STATE;
      GY_CSR_SESS_SND_UNA_ADDR: result.reg_id = GY_CSR_REG_SESS_SND_UNA;
      GY_CSR_SESS_SND_NXT_ADDR: result.reg_id = GY_CSR_REG_SESS_SND_NXT;
      GY_CSR_SESS_OUT_VSEQ_ADDR: result.reg_id = GY_CSR_REG_SESS_OUT_VSEQ;
      GY_CSR_SESS_IN_VSEQ_ADDR: result.reg_id = GY_CSR_REG_SESS_IN_VSEQ;
      GY_CSR_TIME_TICK_STEP_ADDR: result.reg_id = GY_CSR_REG_TIME_TICK_STEP;
      default: result.reg_id = GY_CSR_REG_NONE;
    endcase

    // Time offsets, four registers per port
    if ((addr >= GY_CSR_TIME_BASE) && (addr < GY_CSR_SHADOW_FIRST) && (addr[1:0] == 2'b00)
        && (32'(time_base >> 4) < ports)) begin
      result.port = gy_port_t'(time_base >> 4);
      unique case (addr[3:2])
        2'd0:    result.reg_id = GY_CSR_REG_TIME_RX_NS;
        2'd1:    result.reg_id = GY_CSR_REG_TIME_RX_FRAC;
        2'd2:    result.reg_id = GY_CSR_REG_TIME_TX_NS;
        default: result.reg_id = GY_CSR_REG_TIME_TX_FRAC;
      endcase
    end

    // Session counters in gy_cnt_e order
    if ((addr >= GY_CSR_SESS_CNT_BASE) && (addr[1:0] == 2'b00)
        && (32'(count_base >> 2) < GY_SCNT_COUNT)) begin
      result.reg_id = GY_CSR_REG_SESS_CNT;
      result.index  = 4'(count_base >> 2);
    end

    // Port counters
    if ((addr >= GY_CSR_PORT_CNT_BASE) && (addr[1:0] == 2'b00)
        && (32'(port_base >> 6) < ports) && (32'(port_offset >> 2) < GY_PCNT_COUNT)) begin
      result.reg_id = GY_CSR_REG_PORT_CNT;
      result.port   = gy_port_t'(port_base >> 6);
      result.index  = 4'(port_offset >> 2);
    end
    return result;
  endfunction

  function automatic logic gy_csr_is_shadow(input logic [15:0] addr);
    return ((addr >= GY_CSR_SHADOW_FIRST) && (addr <= GY_CSR_SHADOW_LAST + 16'd3))
        || ((addr >= GY_CSR_SHADOW_TMR_FIRST) && (addr <= GY_CSR_SHADOW_TMR_LAST + 16'd3));
  endfunction

  // ---- Host receive queue ---------------------------------------------------

  // Per-port store of 2 KiB in 64-bit words
  localparam int unsigned GY_HRX_WORDS = 256;
  localparam int unsigned GY_HRX_PTR_W = $clog2(GY_HRX_WORDS) + 1;
  localparam int unsigned GY_HRX_FRAMES = 16;
  localparam int unsigned GY_HRX_OUT = 4;
  localparam int unsigned GY_FCS_BYTES = 4;

  typedef logic [GY_HRX_PTR_W-1:0] gy_hrx_ptr_t;

  typedef struct packed {
    gy_hrx_ptr_t start;
    gy_hrx_ptr_t words;
    gy_len_t     len;
    logic        lane4;
    gy_host_e    reason;
    gy_ts_t      ts;
  } gy_hrx_desc_t;

  typedef struct packed {
    logic [63:0]      data;
    logic [7:0]       keep;
    logic             last;
    gy_host_rx_user_t user;
  } gy_hrx_out_t;

  // ---- Host transmit queue --------------------------------------------------

  // Four frames of 256 bytes per port, 8 Kib, which maps to one register file
  localparam int unsigned GY_HTX_SLOTS = 4;
  localparam int unsigned GY_HTX_SLOT_W = $clog2(GY_HTX_SLOTS);
  localparam int unsigned GY_HTX_SLOT_WORDS = GY_NONORDER_MAX / 8;
  localparam int unsigned GY_HTX_IDX_W = $clog2(GY_HTX_SLOT_WORDS);
  localparam int unsigned GY_HTX_WORDS = GY_HTX_SLOTS * GY_HTX_SLOT_WORDS;

endpackage
