// Two-port RAM wrapper with one read and one write port; read data one cycle later.
// A read of the address written in the same cycle returns the old word.
module slc_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  parameter bit          MACRO = 1'b0,  // map onto macros at any size
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [WIDTH-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o
);

`ifndef SYNTHESIS
  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) memory_q[waddr_i] <= wdata_i;
    if (re_i) rdata_q <= memory_q[raddr_i];
  end

  // The word is driven only in the cycle after a read, as the macros promise
  logic read_q;

  always_ff @(posedge clk_i) read_q <= re_i;

  assign rdata_o = read_q ? rdata_q : 'x;
`else
  // MACRO SELECTION
  // Candidates are ASAP7 fakeregfile macros. The one with the smallest
  // footprint, halo included, over the whole tiling is chosen.
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned Candidates = 3;
  localparam longint unsigned HaloNm = 4000;  // 2 um on each side

  function automatic int unsigned macro_depth(int unsigned index);
    unique case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    unique case (index)
      0, 1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned index);
    unique case (index)
      0: return (longint'(8360) + HaloNm) * (longint'(33600) + HaloNm);
      1: return (longint'(8360) + HaloNm) * (longint'(28000) + HaloNm);
      default: return (longint'(6080) + HaloNm) * (longint'(16800) + HaloNm);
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
      if (we_i) memory_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= memory_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    // ROW DECODE
    logic [RowW-1:0]                      write_row;
    logic [RowW-1:0]                      read_row;
    logic [RowW-1:0]                      read_row_q;
    logic [MacroAddrW-1:0]                macro_waddr;
    logic [MacroAddrW-1:0]                macro_raddr;
    logic [Cols*MacroWidth-1:0]           wdata_wide;
    logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;

    if (Rows > 1) begin : g_row
      assign write_row = RowW'(waddr_i >> MacroAddrW);
      assign read_row  = RowW'(raddr_i >> MacroAddrW);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign wdata_wide  = (Cols * MacroWidth)'(wdata_i);

    // Read data is valid only in the cycle after a read, as with the
    // single-port macros. The write mask is unused and tied high.
    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
    end

    // TILES
    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : g_tile_row
      logic write_select;
      logic read_select;

      assign write_select = we_i && (write_row == RowW'(tile_row));
      assign read_select  = re_i && (read_row == RowW'(tile_row));

      for (genvar tile_col = 0; tile_col < Cols; tile_col++) begin : g_tile_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[tile_col*MacroWidth+:MacroWidth];
        assign row_rdata[tile_row][tile_col*MacroWidth+:MacroWidth] = tile_rdata;

        if (Macro == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .wclk      (clk_i),
            .wen_in    (write_select),
            .waddr_in  (macro_waddr),
            .wdata_in  (tile_wdata),
            .wmask_in  ({MacroWidth{1'b1}}),
            .rclk      (clk_i),
            .ren_in    (read_select),
            .raddr_in  (macro_raddr),
            .rdata_out (tile_rdata)
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .wclk      (clk_i),
            .wen_in    (write_select),
            .waddr_in  (macro_waddr),
            .wdata_in  (tile_wdata),
            .wmask_in  ({MacroWidth{1'b1}}),
            .rclk      (clk_i),
            .ren_in    (read_select),
            .raddr_in  (macro_raddr),
            .rdata_out (tile_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .wclk      (clk_i),
            .wen_in    (write_select),
            .waddr_in  (macro_waddr),
            .wdata_in  (tile_wdata),
            .wmask_in  ({MacroWidth{1'b1}}),
            .rclk      (clk_i),
            .ren_in    (read_select),
            .raddr_in  (macro_raddr),
            .rdata_out (tile_rdata)
          );
        end
      end
    end

    // READ MUX
    assign rdata_o = WIDTH'(row_rdata[read_row_q]);
  end
`endif

endmodule
