// =============================================================================
// gy_txspec_tpl.sv : Header and message template stores of one port
// =============================================================================

module gy_txspec_tpl
  import gy_pkg::*;
  import gy_txspec_pkg::*;
#(
    parameter  int unsigned SESSIONS   = GY_LARGE_SESSIONS,
    localparam int unsigned SESS_IDX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1
) (
    input logic clk,
    input logic rst_n,

    input gy_tpl_wr_t  csr_tpl_wr,
    input gy_mtpl_wr_t csr_mtpl_wr,

    // ---- Header template rows, data one cycle after the read --------------------
    input  logic            asm_tpl_hdr_re,
    input  gy_sess_t        asm_tpl_hdr_session,
    input  logic     [ 2:0] asm_tpl_hdr_row,
    output logic     [63:0] tpl_asm_hdr_data,

    // ---- Per-session header fields held in flops ---------------------------------
    input  gy_sess_t        asm_tpl_field_session,
    output logic            tpl_asm_vlan,
    output logic     [15:0] tpl_asm_tci,
    output logic     [ 7:0] tpl_asm_tos,
    output logic     [ 7:0] tpl_asm_ttl,

    // ---- Message template words, data one cycle after the read -------------------
    input  logic                asm_tpl_msg_re,
    input  logic [GY_TPL_W-1:0] asm_tpl_msg_tpl,
    input  logic [         4:0] asm_tpl_msg_word,
    output logic [        63:0] tpl_asm_msg_data,

    // ---- Message template summary ------------------------------------------------
    input  logic    [GY_TPL_W-1:0] asm_tpl_info_tpl,
    output gy_len_t                tpl_asm_msg_len,
    output logic    [         7:0] tpl_asm_msg_type,
    output logic    [        15:0] tpl_asm_msg_sum,
    output logic                   tpl_asm_msg_written
);

  localparam int unsigned Templates = GY_MSG_TEMPLATES;
  localparam int unsigned HdrWords = 11;
  localparam int unsigned HdrDepth = SESSIONS * GY_HTPL_ROWS;
  localparam int unsigned HdrAddrW = SESS_IDX_W + 3;
  localparam int unsigned MsgDepth = Templates * GY_TX_WORDS;
  localparam int unsigned MsgAddrW = GY_TPL_W + 5;

  // ---- Header template RAMs ------------------------------------------------------
  // Row r holds words 2r and 2r+1 in two RAMs, so a row reads in one cycle and
  // a CSR word is written without a mask.

  logic                hdr_we;
  logic                hdr_we_even;
  logic                hdr_we_odd;
  logic [HdrAddrW-1:0] hdr_waddr;
  logic [HdrAddrW-1:0] hdr_raddr;
  logic [        31:0] hdr_even_rdata;
  logic [        31:0] hdr_odd_rdata;

  assign hdr_we      = csr_tpl_wr.valid && (32'(csr_tpl_wr.session) < SESSIONS)
                     && (32'(csr_tpl_wr.word) < HdrWords);
  assign hdr_we_even = hdr_we && !csr_tpl_wr.word[0];
  assign hdr_we_odd = hdr_we && csr_tpl_wr.word[0];
  assign hdr_waddr = {csr_tpl_wr.session[SESS_IDX_W-1:0], csr_tpl_wr.word[3:1]};
  assign hdr_raddr = {asm_tpl_hdr_session[SESS_IDX_W-1:0], asm_tpl_hdr_row};

  gy_ram_1r1w #(
      .WIDTH          (32),
      .DEPTH          (HdrDepth),
      .ALLOW_COLLISION(1'b1)
  ) u_hdr_even (
      .clk  (clk),
      .re   (asm_tpl_hdr_re),
      .raddr(hdr_raddr),
      .rdata(hdr_even_rdata),
      .we   (hdr_we_even),
      .waddr(hdr_waddr),
      .wdata(csr_tpl_wr.data)
  );

  gy_ram_1r1w #(
      .WIDTH          (32),
      .DEPTH          (HdrDepth),
      .ALLOW_COLLISION(1'b1)
  ) u_hdr_odd (
      .clk  (clk),
      .re   (asm_tpl_hdr_re),
      .raddr(hdr_raddr),
      .rdata(hdr_odd_rdata),
      .we   (hdr_we_odd),
      .waddr(hdr_waddr),
      .wdata(csr_tpl_wr.data)
  );

  // ---- Write-first forwarding ------------------------------------------------------
  // A CSR write to the row being read in the same cycle can come from software
  // on a live session. The word written is forwarded and the RAM output of that
  // half is ignored, because the macros leave a same-word read undefined.

  logic        hdr_fwd_even;
  logic        hdr_fwd_odd;
  logic        hdr_fwd_even_q;
  logic        hdr_fwd_odd_q;
  logic [31:0] hdr_fwd_data_q;

  assign hdr_fwd_even = asm_tpl_hdr_re && hdr_we_even && (hdr_waddr == hdr_raddr);
  assign hdr_fwd_odd  = asm_tpl_hdr_re && hdr_we_odd && (hdr_waddr == hdr_raddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_fwd_even_q <= 1'b0;
      hdr_fwd_odd_q  <= 1'b0;
    end else if (asm_tpl_hdr_re) begin
      hdr_fwd_even_q <= hdr_fwd_even;
      hdr_fwd_odd_q  <= hdr_fwd_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fwd_even || hdr_fwd_odd) begin
      hdr_fwd_data_q <= csr_tpl_wr.data;
    end
  end

  assign tpl_asm_hdr_data[63:32] = hdr_fwd_even_q ? hdr_fwd_data_q : hdr_even_rdata;
  assign tpl_asm_hdr_data[31:0]  = hdr_fwd_odd_q ? hdr_fwd_data_q : hdr_odd_rdata;

  // ---- Per-session fields ------------------------------------------------------------
  // The tag and IP type-of-service bytes are needed in the second beat, before
  // a row read could return them.

  logic [SESSIONS-1:0]       vlan_q;
  logic [SESSIONS-1:0][15:0] tci_q;
  logic [SESSIONS-1:0][ 7:0] tos_q;
  logic [SESSIONS-1:0][ 7:0] ttl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q <= '0;
      tci_q  <= '0;
      tos_q  <= '0;
      ttl_q  <= '0;
    end else if (hdr_we) begin
      if (csr_tpl_wr.word == 4'd3) begin
        vlan_q[csr_tpl_wr.session[SESS_IDX_W-1:0]] <= csr_tpl_wr.data[31];
        tci_q[csr_tpl_wr.session[SESS_IDX_W-1:0]]  <= csr_tpl_wr.data[15:0];
      end
      if (csr_tpl_wr.word == 4'd7) begin
        ttl_q[csr_tpl_wr.session[SESS_IDX_W-1:0]] <= csr_tpl_wr.data[7:0];
        tos_q[csr_tpl_wr.session[SESS_IDX_W-1:0]] <= csr_tpl_wr.data[15:8];
      end
    end
  end

  assign tpl_asm_vlan = vlan_q[asm_tpl_field_session[SESS_IDX_W-1:0]];
  assign tpl_asm_tci  = tci_q[asm_tpl_field_session[SESS_IDX_W-1:0]];
  assign tpl_asm_tos  = tos_q[asm_tpl_field_session[SESS_IDX_W-1:0]];
  assign tpl_asm_ttl  = ttl_q[asm_tpl_field_session[SESS_IDX_W-1:0]];

  // ---- Message template RAMs ------------------------------------------------------------
  // Stored in lane order, byte 8m of the message in bits [7:0] of word m

  logic                msg_we_even;
  logic                msg_we_odd;
  logic [MsgAddrW-1:0] msg_waddr;
  logic [MsgAddrW-1:0] msg_raddr;
  logic [        31:0] msg_wdata;

  assign msg_we_even = csr_mtpl_wr.valid && !csr_mtpl_wr.word[0];
  assign msg_we_odd  = csr_mtpl_wr.valid && csr_mtpl_wr.word[0];
  assign msg_waddr   = {csr_mtpl_wr.tpl, csr_mtpl_wr.word[5:1]};
  assign msg_raddr   = {asm_tpl_msg_tpl, asm_tpl_msg_word};
  assign msg_wdata   = gy_lanes32(csr_mtpl_wr.data);

  // A write can meet the read of an undecided order of the same template.
  // The read returns an undefined word and the order is aborted, so no word
  // of that read reaches a committed frame.
  gy_ram_1r1w #(
      .WIDTH          (32),
      .DEPTH          (MsgDepth),
      .ALLOW_COLLISION(1'b1)
  ) u_msg_even (
      .clk  (clk),
      .re   (asm_tpl_msg_re),
      .raddr(msg_raddr),
      .rdata(tpl_asm_msg_data[31:0]),
      .we   (msg_we_even),
      .waddr(msg_waddr),
      .wdata(msg_wdata)
  );

  gy_ram_1r1w #(
      .WIDTH          (32),
      .DEPTH          (MsgDepth),
      .ALLOW_COLLISION(1'b1)
  ) u_msg_odd (
      .clk  (clk),
      .re   (asm_tpl_msg_re),
      .raddr(msg_raddr),
      .rdata(tpl_asm_msg_data[63:32]),
      .we   (msg_we_odd),
      .waddr(msg_waddr),
      .wdata(msg_wdata)
  );

  // ---- Message template summary ------------------------------------------------------------
  // Word 0 sets the length and type and restarts the sum. Each later word adds
  // its bytes below the length that the engine does not overwrite, so the sum
  // is right when every word is written once after word 0, the order the
  // scheduler requires before it accepts the template.

  logic    [Templates-1:0][GY_LEN_W-1:0] len_q;
  logic    [Templates-1:0][         7:0] type_q;
  logic    [Templates-1:0][        15:0] sum_q;

  logic                                  first_word;
  logic    [         16:0]               prefix_len;
  gy_len_t                               write_len;
  logic    [          7:0]               write_type;
  logic    [          3:0]               byte_keep;
  logic    [         31:0]               kept_data;

  assign first_word = (csr_mtpl_wr.word == '0);
  assign prefix_len = {1'b0, csr_mtpl_wr.data[31:16]} + 17'd2;
  assign write_len  = first_word
                    ? ((prefix_len > 17'((1 << GY_LEN_W) - 1)) ? '1 : prefix_len[GY_LEN_W-1:0])
                    : len_q[csr_mtpl_wr.tpl];
  assign write_type = first_word ? csr_mtpl_wr.data[15:8] : type_q[csr_mtpl_wr.tpl];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      int unsigned offset;
      offset                = 4 * int'(csr_mtpl_wr.word) + i;
      byte_keep[i]          = (offset < int'(write_len)) && !gy_tpl_field_byte(write_type, offset);
      kept_data[8*(3-i)+:8] = byte_keep[i] ? csr_mtpl_wr.data[8*(3-i)+:8] : 8'h00;
    end
  end

  logic                sum_valid_q;
  logic                sum_first_q;
  logic [GY_TPL_W-1:0] sum_tpl_q;
  logic [        15:0] sum_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= csr_mtpl_wr.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_mtpl_wr.valid) begin
      sum_first_q <= first_word;
      sum_tpl_q   <= csr_mtpl_wr.tpl;
      sum_part_q  <= gy_oc_add(kept_data[31:16], kept_data[15:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_q  <= '0;
      type_q <= '0;
      sum_q  <= '0;
    end else begin
      if (csr_mtpl_wr.valid && first_word) begin
        len_q[csr_mtpl_wr.tpl]  <= write_len;
        type_q[csr_mtpl_wr.tpl] <= write_type;
      end
      if (sum_valid_q) begin
        sum_q[sum_tpl_q] <= sum_first_q ? sum_part_q : gy_oc_add(sum_q[sum_tpl_q], sum_part_q);
      end
    end
  end

  assign tpl_asm_msg_len  = len_q[asm_tpl_info_tpl];
  assign tpl_asm_msg_type = type_q[asm_tpl_info_tpl];
  assign tpl_asm_msg_sum  = sum_q[asm_tpl_info_tpl];

  // Write to the template of the frame in this cycle
  assign tpl_asm_msg_written = csr_mtpl_wr.valid && (csr_mtpl_wr.tpl == asm_tpl_info_tpl);

  logic unused_tpl;
  assign unused_tpl = ^{csr_tpl_wr.session, asm_tpl_hdr_session, asm_tpl_field_session};

endmodule
