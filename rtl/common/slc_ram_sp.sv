// Single-port RAM wrapper: one read or write per cycle, read data one cycle later.
module slc_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  parameter bit          MACRO = 1'b0,  // map onto macros at any size
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic [WIDTH-1:0] rdata_o
);

`ifndef SYNTHESIS
  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  // The word is driven only in the cycle after a read, as the macros promise
  logic read_q;

  always_ff @(posedge clk_i) read_q <= req_i && !we_i;

  assign rdata_o = read_q ? rdata_q : 'x;
`else
  // MACRO SELECTION
  // Candidates are ASAP7 fakeram macros. The one with the smallest footprint,
  // halo included, over the whole tiling is chosen.
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned Candidates = 6;
  localparam longint unsigned HaloNm = 4000;  // 2 um on each side

  function automatic int unsigned macro_depth(int unsigned index);
    unique case (index)
      0: return 2048;
      1, 2, 3, 4: return 256;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    unique case (index)
      0: return 39;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned index);
    unique case (index)
      0: return (longint'(20330) + HaloNm) * (longint'(166600) + HaloNm);
      1: return (longint'(33250) + HaloNm) * (longint'(84000) + HaloNm);
      2: return (longint'(16720) + HaloNm) * (longint'(84000) + HaloNm);
      3: return (longint'(16720) + HaloNm) * (longint'(42000) + HaloNm);
      4: return (longint'(8360) + HaloNm) * (longint'(42000) + HaloNm);
      default: return (longint'(16720) + HaloNm) * (longint'(21600) + HaloNm);
    endcase
  endfunction

  function automatic longint unsigned tiles(longint unsigned size, longint unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic longint unsigned tiling_cost(int unsigned index);
    return tiles(longint'(DEPTH), longint'(macro_depth(index))) *
      tiles(longint'(WIDTH), longint'(macro_width(index))) * macro_footprint(index);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < Candidates; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) best = index;
    end
    return best;
  endfunction

  localparam int unsigned Macro = best_macro();
  localparam int unsigned MacroDepth = macro_depth(Macro);
  localparam int unsigned MacroWidth = macro_width(Macro);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (!MACRO && WIDTH * DEPTH <= FlopLimit) begin : g_flops
    logic [WIDTH-1:0] memory_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= memory_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    // ROW DECODE
    logic [RowW-1:0]                      row;
    logic [RowW-1:0]                      read_row_q;
    logic [MacroAddrW-1:0]                macro_addr;
    logic [Cols*MacroWidth-1:0]           wdata_wide;
    logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;

    if (Rows > 1) begin : g_row
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    assign macro_addr = MacroAddrW'(addr_i);
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    // The read row is kept for the output mux. Read data is valid only in the
    // cycle after a read, because a macro drives unknown data while idle.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) read_row_q <= row;
    end

    // TILES
    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : g_tile_row
      logic select;

      assign select = req_i && (row == RowW'(tile_row));

      for (genvar tile_col = 0; tile_col < Cols; tile_col++) begin : g_tile_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[tile_col*MacroWidth+:MacroWidth];
        assign row_rdata[tile_row][tile_col*MacroWidth+:MacroWidth] = tile_rdata;

        if (Macro == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (Macro == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (Macro == 2) begin : g_256x128
          fakeram_256x128 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (Macro == 3) begin : g_256x64
          fakeram_256x64 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (Macro == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk     (clk_i),
            .ce_in   (select),
            .we_in   (we_i),
            .addr_in (macro_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end
      end
    end

    // READ MUX
    assign rdata_o = WIDTH'(row_rdata[read_row_q]);
  end
`endif

endmodule
