// =============================================================================
// dzg_ldpc_cnu_fifo.sv : V2C FIFO memory in groups of macros
// =============================================================================

module dzg_ldpc_cnu_fifo
  import dzg_ldpc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rd_en_next,
    input  logic [FIFO_PTR_W-1:0] rd_addr_next,
    output logic [    FIFO_W-1:0] rd_data,
    input  logic                  wr_en_next,
    input  logic [FIFO_PTR_W-1:0] wr_addr_next,
    input  logic [    FIFO_W-1:0] wr_data
);

  // Every group of four macros has its own copy of both enables and the
  // addresses, registered here from their next values, so that no flop
  // drives more than one group.
  localparam int GroupW = 256;
  localparam int Groups = (FIFO_W + GroupW - 1) / GroupW;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int Low = g * GroupW;
    localparam int Width = (FIFO_W - Low < GroupW) ? FIFO_W - Low : GroupW;

    // Kept apart so that synthesis does not merge the copies
    (* keep *)logic                  rd_en_q;
    (* keep *)logic [FIFO_PTR_W-1:0] rd_addr_q;
    (* keep *)logic                  wr_en_q;
    (* keep *)logic [FIFO_PTR_W-1:0] wr_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_en_q   <= 1'b0;
        rd_addr_q <= '0;
        wr_en_q   <= 1'b0;
        wr_addr_q <= '0;
      end else begin
        rd_en_q   <= rd_en_next;
        rd_addr_q <= rd_addr_next;
        wr_en_q   <= wr_en_next;
        wr_addr_q <= wr_addr_next;
      end
    end

    dzg_ram_1r1w #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en_q),
        .rd_addr(rd_addr_q),
        .rd_data(rd_data[Low+:Width]),
        .wr_en  (wr_en_q),
        .wr_addr(wr_addr_q),
        .wr_data(wr_data[Low+:Width])
    );
  end

endmodule
