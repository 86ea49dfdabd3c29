// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 1R1W register file
// =============================================================================

// A read of the row being written in the same cycle returns X, because the
// macro does not define the order of the two ports. The read word is held
// until the next read. wmask_in bits that are high are written.

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Depth = 128;
  localparam int Width = 64;

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
