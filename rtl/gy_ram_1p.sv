// =============================================================================
// gy_ram_1p.sv : single-port RAM wrapper, flops or fakeram tiles
// =============================================================================

module gy_ram_1p #(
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
  // Words, bits and LEF outline in nm of the platform fakeram7 macros. A tile
  // is costed by its outline plus the placement halo on every side.
  localparam longint FlopMaxBits = 4096;
  localparam int MacroKinds = 9;
  localparam int MaxMacros = 128;
  localparam int MinFillPct = 50;
  localparam longint Halo = 4000;
  localparam longint Bits = longint'(WIDTH) * longint'(DEPTH);
  localparam bit UseMacro = (Bits > FlopMaxBits);

  localparam int Fakeram256x256 = 0;
  localparam int Fakeram64x256 = 1;
  localparam int Fakeram256x32 = 2;
  localparam int Fakeram256x34 = 3;
  localparam int Fakeram2048x39 = 4;
  localparam int Fakeram128x64 = 5;
  localparam int Fakeram64x21 = 6;
  localparam int Fakeram64x25 = 7;
  localparam int Fakeram64x28 = 8;

  function automatic int macro_depth(input int kind);
    case (kind)
      Fakeram256x256: return 256;
      Fakeram64x256:  return 64;
      Fakeram256x32:  return 256;
      Fakeram256x34:  return 256;
      Fakeram2048x39: return 2048;
      Fakeram128x64:  return 128;
      Fakeram64x21:   return 64;
      Fakeram64x25:   return 64;
      Fakeram64x28:   return 64;
      default:        return 1;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      Fakeram256x256: return 256;
      Fakeram64x256:  return 256;
      Fakeram256x32:  return 32;
      Fakeram256x34:  return 34;
      Fakeram2048x39: return 39;
      Fakeram128x64:  return 64;
      Fakeram64x21:   return 21;
      Fakeram64x25:   return 25;
      Fakeram64x28:   return 28;
      default:        return 1;
    endcase
  endfunction

  function automatic longint macro_footprint(input int kind);
    case (kind)
      Fakeram256x256: return (64'd33250 + Halo) * (64'd84000 + Halo);
      Fakeram64x256:  return (64'd33250 + Halo) * (64'd46800 + Halo);
      Fakeram256x32:  return (64'd8360 + Halo) * (64'd42000 + Halo);
      Fakeram256x34:  return (64'd8930 + Halo) * (64'd42000 + Halo);
      Fakeram2048x39: return (64'd20330 + Halo) * (64'd166600 + Halo);
      Fakeram128x64:  return (64'd16720 + Halo) * (64'd21600 + Halo);
      Fakeram64x21:   return (64'd5510 + Halo) * (64'd11200 + Halo);
      Fakeram64x25:   return (64'd13110 + Halo) * (64'd6000 + Halo);
      Fakeram64x28:   return (64'd14630 + Halo) * (64'd6000 + Halo);
      default:        return 64'd0;
    endcase
  endfunction

  function automatic int tile_count(input int kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  // A tiling that needs too many macros or leaves over half of their bits
  // unused is refused, so that the array is reshaped instead.
  function automatic bit macro_fits(input int kind);
    longint macro_bits;
    macro_bits = longint'(tile_count(kind)) * longint'(macro_depth(kind) * macro_width(kind));
    return (tile_count(kind) <= MaxMacros) && (Bits * 100 >= macro_bits * MinFillPct);
  endfunction

  // Least total footprint, then fewest macros
  function automatic int pick_macro();
    int     best;
    longint best_cost;
    longint cost;
    bit     cheaper;
    bit     fewer;
    best      = -1;
    best_cost = 0;
    for (int kind = 0; kind < MacroKinds; kind++) begin
      cost    = longint'(tile_count(kind)) * macro_footprint(kind);
      cheaper = (best < 0) || (cost < best_cost);
      fewer   = (best >= 0) && (cost == best_cost) && (tile_count(kind) < tile_count(best));
      if (macro_fits(kind) && (cheaper || fewer)) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int Kind = UseMacro ? pick_macro() : 0;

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
    localparam int MacroDepth = macro_depth(Kind);
    localparam int MacroWidth = macro_width(Kind);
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
