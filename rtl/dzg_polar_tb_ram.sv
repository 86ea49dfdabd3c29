// =============================================================================
// dzg_polar_tb_ram.sv : one traceback buffer, single-port RAM
// =============================================================================

module dzg_polar_tb_ram
  import dzg_polar_pkg::*;
#(
    localparam int ADDR_W = $clog2(TB_DEPTH)
) (
    input  logic                clk,
    input  logic                en,
    input  logic                we,
    input  logic [  ADDR_W-1:0] addr,
    input  logic [TB_ROW_W-1:0] wdata,
    output logic [TB_ROW_W-1:0] rdata
);

  dzg_ram_sp #(
      .DEPTH(TB_DEPTH),
      .WIDTH(TB_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

endmodule
