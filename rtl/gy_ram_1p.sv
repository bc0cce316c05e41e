// =============================================================================
// gy_ram_1p.sv : single-port RAM wrapper, flops or fakeram tiles
// =============================================================================

module gy_ram_1p
  import gy_pkg::*;
#(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // ---- Macro table -----------------------------------------------------------
  // Words, bits and LEF outline in nm of the platform fakeram7 macros
  localparam longint Bits = longint'(WIDTH) * longint'(DEPTH);
  localparam bit UseMacro = (Bits > GY_RAM_FLOP_BITS);

  localparam int Fakeram256x256 = 0;
  localparam int Fakeram64x256 = 1;
  localparam int Fakeram256x32 = 2;
  localparam int Fakeram256x34 = 3;
  localparam int Fakeram2048x39 = 4;
  localparam int Fakeram128x64 = 5;
  localparam int Fakeram64x21 = 6;
  localparam int Fakeram64x25 = 7;
  localparam int Fakeram64x28 = 8;

  localparam gy_ram_macros_t Macros = '{
      Fakeram256x256: '{depth: 256, width: 256, x_nm: 33250, y_nm: 84000},
      Fakeram64x256: '{depth: 64, width: 256, x_nm: 33250, y_nm: 46800},
      Fakeram256x32: '{depth: 256, width: 32, x_nm: 8360, y_nm: 42000},
      Fakeram256x34: '{depth: 256, width: 34, x_nm: 8930, y_nm: 42000},
      Fakeram2048x39: '{depth: 2048, width: 39, x_nm: 20330, y_nm: 166600},
      Fakeram128x64: '{depth: 128, width: 64, x_nm: 16720, y_nm: 21600},
      Fakeram64x21: '{depth: 64, width: 21, x_nm: 5510, y_nm: 11200},
      Fakeram64x25: '{depth: 64, width: 25, x_nm: 13110, y_nm: 6000},
      Fakeram64x28: '{depth: 64, width: 28, x_nm: 14630, y_nm: 6000},
      default: '0
  };

  localparam int Kind = UseMacro ? gy_ram_pick(Macros, 9, longint'(DEPTH), longint'(WIDTH)) : 0;

  // ---- Parameter checks ------------------------------------------------------
  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_size
    $fatal(1, "gy_ram_1p: unsupported size %0d x %0d", DEPTH, WIDTH);
  end

  // ---- Storage ---------------------------------------------------------------
  if (!UseMacro) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // Read data after a write is undefined, as with the macro.
    always_ff @(posedge clk) begin
      if (en) begin
        rdata_q <= we ? 'x : mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end else if (Kind < 0) begin : g_bad_fit
    $fatal(1, "gy_ram_1p: %0d x %0d has no fakeram7 tiling", DEPTH, WIDTH);
  end else begin : g_macro
    // Macro tiles
    localparam int MacroDepth = int'(Macros[Kind].depth);
    localparam int MacroWidth = int'(Macros[Kind].width);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadWidth = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0]               macro_addr;
    logic [      RowWidth-1:0]               row;
    logic [      PadWidth-1:0]               wdata_pad;
    logic [          Rows-1:0][PadWidth-1:0] rdata_row;
    logic [      PadWidth-1:0]               rdata_sel;

    always_comb begin
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = wdata;
    end

    assign rdata = rdata_sel[WIDTH-1:0];

    // Row decode
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] row_q;

      assign row        = addr[ADDR_WIDTH-1:MacroAddrWidth];
      assign macro_addr = addr[MacroAddrWidth-1:0];

      always_ff @(posedge clk) begin
        if (en) begin
          row_q <= row;
        end
      end

      assign rdata_sel = rdata_row[row_q];
    end else begin : g_one_row
      always_comb begin
        macro_addr                 = '0;
        macro_addr[ADDR_WIDTH-1:0] = addr;
      end

      assign row = '0;
      assign rdata_sel = rdata_row[0];
    end

    // Tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata                             = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          Fakeram256x256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram64x256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram256x32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram256x34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram2048x39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram128x64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram64x21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram64x25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Fakeram64x28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_no_macro
            $fatal(1, "gy_ram_1p: no macro of kind %0d", Kind);
          end
        endcase
      end
    end
  end

endmodule
