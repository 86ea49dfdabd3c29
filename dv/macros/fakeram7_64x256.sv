// =============================================================================
// fakeram7_64x256.sv : simulation model of the 64 x 256 single-port SRAM
// =============================================================================

// A read (ce_in high, we_in low) updates rd_out one edge later. A write leaves
// rd_out unchanged, so the last read word is held until the next read.

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int Depth = 64;
  localparam int Width = 256;

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
