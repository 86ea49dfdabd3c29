// =============================================================================
// dzg_ram_1r1w.sv : 1R1W RAM tiled from register-file macros
// =============================================================================

module dzg_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Only the register files have a separate read and write port. Up to 32
  // rows take 32 x 46, deeper arrays stack 64 x 64 tiles:
  //   NII store  24 x 392 (NW = 32)    32 x 46, 1 x 9 tiles
  //   NII store  96 x 392 (NW = 8)     64 x 64, 2 x 7 tiles
  //   NII store  192 x 196 (NW = 4)    64 x 64, 3 x 4 tiles
  //   extmem     192 x 112 (NW = 32)   64 x 64, 3 x 2 tiles per group
  //   extmem     768 x 112 (NW = 8)    64 x 64, 12 x 2 tiles
  //   extmem     1536 x 56 (NW = 4)    64 x 64, 24 x 1 tiles
  // The 128 x 64 register file is not used. Its power rails run to 0.048 um
  // from the edge beside the data pins, which the router cannot clear on M4.
  // The write mask is tied high. Rows and bits past DEPTH and WIDTH are idle.
  localparam int Shape      = (DEPTH <= 32) ? 0 : 1;
  localparam int TileDepth  = (Shape == 0) ? 32 : 64;
  localparam int TileWidth  = (Shape == 0) ? 46 : 64;
  localparam int TileAddrW  = $clog2(TileDepth);
  localparam int AddrW      = $clog2(DEPTH);
  localparam int DepthTiles = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int PadWidth   = WidthTiles * TileWidth;

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [ TileAddrW-1:0] rd_tile_addr;
  logic [ TileAddrW-1:0] wr_tile_addr;
  logic [DepthTiles-1:0] rd_tile_sel;
  logic [DepthTiles-1:0] wr_tile_sel;
  logic [DepthTiles-1:0] rd_tile_en;
  logic [DepthTiles-1:0] wr_tile_en;
  logic [DepthTiles-1:0] rd_sel_q;

  if (AddrW > TileAddrW) begin : g_deep
    assign rd_tile_addr = rd_addr[TileAddrW-1:0];
    assign wr_tile_addr = wr_addr[TileAddrW-1:0];

    always_comb begin
      for (int d = 0; d < DepthTiles; d++) begin
        rd_tile_sel[d] = (rd_addr[AddrW-1:TileAddrW] == (AddrW - TileAddrW)'(d));
        wr_tile_sel[d] = (wr_addr[AddrW-1:TileAddrW] == (AddrW - TileAddrW)'(d));
      end
    end
  end else begin : g_single
    assign rd_tile_addr = TileAddrW'(rd_addr);
    assign wr_tile_addr = TileAddrW'(wr_addr);
    assign rd_tile_sel  = 1'b1;
    assign wr_tile_sel  = 1'b1;
  end

  assign rd_tile_en = rd_tile_sel & {DepthTiles{rd_en}};
  assign wr_tile_en = wr_tile_sel & {DepthTiles{wr_en}};

  // Read tile, held with the macro output until the next read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_sel_q <= rd_tile_sel;
    end
  end

  // ===========================================================================
  // Macro array
  // ===========================================================================

  logic [PadWidth-1:0] wr_data_pad;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadWidth-1:0] rd_data_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PadWidth-1:0] tile_rd_data[DepthTiles];

  assign wr_data_pad = PadWidth'(wr_data);

  for (genvar d = 0; d < DepthTiles; d++) begin : g_row
    for (genvar w = 0; w < WidthTiles; w++) begin : g_col
      if (Shape == 0) begin : g_r32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_tile_en[d]),
            .raddr_in (rd_tile_addr),
            .rdata_out(tile_rd_data[d][w*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (wr_tile_en[d]),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[w*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else begin : g_r64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_tile_en[d]),
            .raddr_in (rd_tile_addr),
            .rdata_out(tile_rd_data[d][w*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (wr_tile_en[d]),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[w*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  always_comb begin
    rd_data_pad = '0;
    for (int d = 0; d < DepthTiles; d++) begin
      rd_data_pad |= tile_rd_data[d] & {PadWidth{rd_sel_q[d]}};
    end
  end

  assign rd_data = rd_data_pad[WIDTH-1:0];

endmodule
