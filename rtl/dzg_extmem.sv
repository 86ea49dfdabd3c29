// =============================================================================
// dzg_extmem.sv : extrinsic memory, one 1R1W RAM per lane group
// =============================================================================

module dzg_extmem
  import dzg_pkg::*;
(
    input  logic                   clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   rst_n,
    input  lanes_t                 qpp_all_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output ext_word_t [    NW-1:0] extmem_xbar_rd_data,
    input  logic                   xbar_extmem_wr_valid,
    input  logic      [GROUPS-1:0] xbar_extmem_wr_group_en,
    input  logic      [ ROW_W-1:0] xbar_extmem_wr_row,
    input  ext_word_t [    NW-1:0] xbar_extmem_wr_data
);

  localparam int GroupWordW = GROUP_SIZE * EXT_WORD_W;

  // ===========================================================================
  // Group RAMs
  // ===========================================================================

  // Every read fetches the whole row, whichever groups the fold uses
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                  group_wr_en;
    logic [GroupWordW-1:0] group_rd_word;
    logic [GroupWordW-1:0] group_wr_word;

    assign group_wr_en   = xbar_extmem_wr_valid && xbar_extmem_wr_group_en[g];
    assign group_wr_word = xbar_extmem_wr_data[g*GROUP_SIZE+:GROUP_SIZE];

    dzg_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(GroupWordW)
    ) u_ram (
        .clk    (clk),
        .rd_en  (qpp_all_rd.valid),
        .rd_addr(qpp_all_rd.row),
        .rd_data(group_rd_word),
        .wr_en  (group_wr_en),
        .wr_addr(xbar_extmem_wr_row),
        .wr_data(group_wr_word)
    );

    assign extmem_xbar_rd_data[g*GROUP_SIZE+:GROUP_SIZE] = group_rd_word;
  end

endmodule
