// =============================================================================
// gy_ram_1r1w.sv : 1R1W RAM wrapper, flops or fakeregfile tiles
// =============================================================================

module gy_ram_1r1w
  import gy_pkg::*;
#(
    parameter  int WIDTH           = 64,
    parameter  int DEPTH           = 64,
    parameter  bit ALLOW_COLLISION = 1'b0,
    localparam int ADDR_WIDTH      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata
);

  // A read of the word written in the same cycle returns the old word from
  // flops and an undefined word from a macro. An instance that reads such a
  // word must set ALLOW_COLLISION and must not use the word read, forwarding
  // the new word itself where it needs it, otherwise the checker fails.

  // ---- Macro table -----------------------------------------------------------
  // Words, bits and LEF outline in nm of the platform fakeregfile macros
  localparam longint Bits = longint'(WIDTH) * longint'(DEPTH);
  localparam bit UseMacro = (Bits > GY_RAM_FLOP_BITS);

  localparam int Regfile64x64 = 0;
  localparam int Regfile128x64 = 1;
  localparam int Regfile32x46 = 2;

  localparam gy_ram_macros_t Macros = '{
      Regfile64x64: '{depth: 64, width: 64, x_nm: 8360, y_nm: 28000},
      Regfile128x64: '{depth: 128, width: 64, x_nm: 8360, y_nm: 33600},
      Regfile32x46: '{depth: 32, width: 46, x_nm: 6080, y_nm: 16800},
      default: '0
  };

  localparam int Kind = UseMacro ? gy_ram_pick(Macros, 3, longint'(DEPTH), longint'(WIDTH)) : 0;

  // ---- Parameter checks ------------------------------------------------------
  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_size
    $fatal(1, "gy_ram_1r1w: unsupported size %0d x %0d", DEPTH, WIDTH);
  end

  // ---- Storage ---------------------------------------------------------------
  if (!UseMacro) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;
  end else if (Kind < 0) begin : g_bad_fit
    $fatal(1, "gy_ram_1r1w: %0d x %0d has no fakeregfile tiling", DEPTH, WIDTH);
  end else begin : g_macro
    // Macro tiles
    localparam int MacroDepth = int'(Macros[Kind].depth);
    localparam int MacroWidth = int'(Macros[Kind].width);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadWidth = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0]               macro_raddr;
    logic [MacroAddrWidth-1:0]               macro_waddr;
    logic [      RowWidth-1:0]               read_row;
    logic [      RowWidth-1:0]               write_row;
    logic [      PadWidth-1:0]               wdata_pad;
    logic [    MacroWidth-1:0]               tile_wmask;
    logic [          Rows-1:0][PadWidth-1:0] rdata_row;
    logic [      PadWidth-1:0]               rdata_sel;

    always_comb begin
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = wdata;
    end

    // Whole-word writes only
    assign tile_wmask = '1;

    assign rdata = rdata_sel[WIDTH-1:0];

    // Row decode
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] read_row_q;

      assign read_row    = raddr[ADDR_WIDTH-1:MacroAddrWidth];
      assign write_row   = waddr[ADDR_WIDTH-1:MacroAddrWidth];
      assign macro_raddr = raddr[MacroAddrWidth-1:0];
      assign macro_waddr = waddr[MacroAddrWidth-1:0];

      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_sel = rdata_row[read_row_q];
    end else begin : g_one_row
      always_comb begin
        macro_raddr                 = '0;
        macro_waddr                 = '0;
        macro_raddr[ADDR_WIDTH-1:0] = raddr;
        macro_waddr[ADDR_WIDTH-1:0] = waddr;
      end

      assign read_row  = '0;
      assign write_row = '0;
      assign rdata_sel = rdata_row[0];
    end

    // Tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (read_row == RowWidth'(r));
      assign row_we = we && (write_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata                             = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          Regfile64x64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          Regfile128x64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          Regfile32x46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          default:
          begin : g_no_macro
            $fatal(1, "gy_ram_1r1w: no macro of kind %0d", Kind);
          end
        endcase
      end
    end
  end

endmodule
