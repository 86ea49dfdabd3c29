// =============================================================================
// dzg_ldpc_appmem.sv : two APP banks with port multiplexing
// =============================================================================

module dzg_ldpc_appmem
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              ingress_appmem_wr_valid,
    input logic              ingress_appmem_wr_bank,
    input logic [ COL_W-1:0] ingress_appmem_wr_col,
    input logic [WORD_W-1:0] ingress_appmem_wr_data,

    input  logic              ctrl_appmem_rd_valid,
    input  logic              ctrl_appmem_rd_bank,
    input  logic [ COL_W-1:0] ctrl_appmem_rd_col,
    output logic [WORD_W-1:0] appmem_shift_rd_data,

    input logic              cnu_appmem_wr_valid,
    input logic              cnu_appmem_wr_bank,
    input logic [ COL_W-1:0] cnu_appmem_wr_col,
    input logic [WORD_W-1:0] cnu_appmem_wr_data,

    input  logic             egress_appmem_rd_valid,
    input  logic             egress_appmem_rd_bank,
    input  logic [COL_W-1:0] egress_appmem_rd_col,
    output logic [Z_MAX-1:0] appmem_egress_rd_hard
);

  localparam int Banks = 2;

  // ===========================================================================
  // Port selection per bank
  // ===========================================================================

  // Loads and updates never meet on one bank, nor do the two readers, so each
  // port takes whichever request names its bank.
  logic [Banks-1:0]             ingress_wr_hit;
  logic [Banks-1:0]             cnu_wr_hit;
  logic [Banks-1:0]             ctrl_rd_hit;
  logic [Banks-1:0]             egress_rd_hit;

  logic [Banks-1:0]             bank_wr_en;
  logic [Banks-1:0][ COL_W-1:0] bank_wr_col;
  logic [Banks-1:0][WORD_W-1:0] bank_wr_data;
  logic [Banks-1:0]             bank_rd_en;
  logic [Banks-1:0][ COL_W-1:0] bank_rd_col;
  logic [Banks-1:0][WORD_W-1:0] bank_rd_data;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      ingress_wr_hit[b] = ingress_appmem_wr_valid && (ingress_appmem_wr_bank == 1'(b));
      cnu_wr_hit[b]     = cnu_appmem_wr_valid && (cnu_appmem_wr_bank == 1'(b));
      ctrl_rd_hit[b]    = ctrl_appmem_rd_valid && (ctrl_appmem_rd_bank == 1'(b));
      egress_rd_hit[b]  = egress_appmem_rd_valid && (egress_appmem_rd_bank == 1'(b));

      bank_wr_en[b]     = ingress_wr_hit[b] || cnu_wr_hit[b];
      bank_wr_col[b]    = cnu_wr_hit[b] ? cnu_appmem_wr_col : ingress_appmem_wr_col;
      bank_wr_data[b]   = cnu_wr_hit[b] ? cnu_appmem_wr_data : ingress_appmem_wr_data;

      bank_rd_en[b]     = ctrl_rd_hit[b] || egress_rd_hit[b];
      bank_rd_col[b]    = ctrl_rd_hit[b] ? ctrl_appmem_rd_col : egress_appmem_rd_col;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    dzg_ram_1r1w #(
        .DEPTH(APP_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_col[b]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_col[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // Each reader's bank is kept until its next read, like the macro output
  logic ctrl_bank_q;
  logic egress_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_bank_q   <= 1'b0;
      egress_bank_q <= 1'b0;
    end else begin
      if (ctrl_appmem_rd_valid) begin
        ctrl_bank_q <= ctrl_appmem_rd_bank;
      end
      if (egress_appmem_rd_valid) begin
        egress_bank_q <= egress_appmem_rd_bank;
      end
    end
  end

  // Egress takes the sign bits only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Z_MAX-1:0][APP_W-1:0] egress_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign appmem_shift_rd_data = bank_rd_data[ctrl_bank_q];
  assign egress_word          = bank_rd_data[egress_bank_q];

  always_comb begin
    for (int i = 0; i < Z_MAX; i++) begin
      appmem_egress_rd_hard[i] = egress_word[i][APP_W-1];
    end
  end

endmodule
