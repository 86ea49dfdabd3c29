// =============================================================================
// dzg_ram_sp.sv : single-port RAM tiled from SRAM macros
// =============================================================================

module dzg_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 25
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Up to 64 rows the 64 x 25 macro is used, four across a 96-bit LLR word
  // (36 x 96 at NW = 32). Deeper arrays use 256 x 32, three across, so that
  // 144 x 96 (NW = 8) and 288 x 96 (NW = 4) take 3 and 6 macros rather than
  // 12 and 20 of the small shape. Rows and bits past DEPTH and WIDTH are idle.
  localparam bit Shallow    = (DEPTH <= 64);
  localparam int TileDepth  = Shallow ? 64 : 256;
  localparam int TileWidth  = Shallow ? 25 : 32;
  localparam int TileAddrW  = $clog2(TileDepth);
  localparam int AddrW      = $clog2(DEPTH);
  localparam int DepthTiles = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int PadWidth   = WidthTiles * TileWidth;

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [ TileAddrW-1:0] tile_addr;
  logic [DepthTiles-1:0] tile_sel;
  logic [DepthTiles-1:0] tile_ce;
  logic [DepthTiles-1:0] rd_sel_q;
  logic                  rd_take;

  if (AddrW > TileAddrW) begin : g_deep
    assign tile_addr = addr[TileAddrW-1:0];

    always_comb begin
      for (int d = 0; d < DepthTiles; d++) begin
        tile_sel[d] = (addr[AddrW-1:TileAddrW] == (AddrW - TileAddrW)'(d));
      end
    end
  end else begin : g_single
    assign tile_addr = TileAddrW'(addr);
    assign tile_sel  = 1'b1;
  end

  assign tile_ce = tile_sel & {DepthTiles{en}};
  assign rd_take = en && !we;

  // Read tile, held with the macro output until the next read
  always_ff @(posedge clk) begin
    if (rd_take) begin
      rd_sel_q <= tile_sel;
    end
  end

  // ===========================================================================
  // Macro array
  // ===========================================================================

  logic [PadWidth-1:0] wdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadWidth-1:0] rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PadWidth-1:0] tile_rdata[DepthTiles];

  assign wdata_pad = PadWidth'(wdata);

  for (genvar d = 0; d < DepthTiles; d++) begin : g_row
    for (genvar w = 0; w < WidthTiles; w++) begin : g_col
      if (Shallow) begin : g_m64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce[d]),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*TileWidth+:TileWidth]),
            .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
        );
      end else begin : g_m256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (tile_ce[d]),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*TileWidth+:TileWidth]),
            .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
        );
      end
    end
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  always_comb begin
    rdata_pad = '0;
    for (int d = 0; d < DepthTiles; d++) begin
      rdata_pad |= tile_rdata[d] & {PadWidth{rd_sel_q[d]}};
    end
  end

  assign rdata = rdata_pad[WIDTH-1:0];

endmodule
