// =============================================================================
// dzg_ram_sp_wide.sv : wide single-port RAM tiled from 64 x 256 SRAMs
// =============================================================================

module dzg_ram_sp_wide #(
    parameter int DEPTH = 46,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro shape
  // ===========================================================================

  // The C2V records are 46 x 13,440 at Z_MAX = 384, which takes 53 macros in
  // one row. Rows past DEPTH and bits past WIDTH are idle.
  localparam int TileDepth = 64;
  localparam int TileWidth = 256;
  localparam int TileAddrW = $clog2(TileDepth);
  localparam int AddrW = $clog2(DEPTH);
  localparam int DepthTiles = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int PadWidth = WidthTiles * TileWidth;

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [ TileAddrW-1:0] tile_addr;
  logic [DepthTiles-1:0] tile_sel;
  logic [DepthTiles-1:0] tile_ce;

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
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (tile_ce[d]),
          .we_in  (we),
          .addr_in(tile_addr),
          .wd_in  (wdata_pad[w*TileWidth+:TileWidth]),
          .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
      );
    end
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  // One row of tiles needs no select, which keeps a single flop from driving
  // every output bit.
  if (DepthTiles == 1) begin : g_one_row
    assign rdata_pad = tile_rdata[0];
  end else begin : g_rows
    logic [DepthTiles-1:0] rd_sel_q;

    // read tile, held with the macro output until the next read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rd_sel_q <= tile_sel;
      end
    end

    for (genvar w = 0; w < WidthTiles; w++) begin : g_sel
      always_comb begin
        rdata_pad[w*TileWidth+:TileWidth] = '0;
        for (int d = 0; d < DepthTiles; d++) begin
          rdata_pad[w*TileWidth+:TileWidth] |= tile_rdata[d][w*TileWidth+:TileWidth]
              & {TileWidth{rd_sel_q[d]}};
        end
      end
    end
  end

  assign rdata = rdata_pad[WIDTH-1:0];

endmodule
