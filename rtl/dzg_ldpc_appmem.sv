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

    input  logic              ctrl_appmem_early_valid,
    input  logic              ctrl_appmem_early_bank,
    input  logic [ COL_W-1:0] ctrl_appmem_early_col,
    // the issue, compared in the checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              ctrl_appmem_rd_valid,
    input  logic              ctrl_appmem_rd_bank,
    input  logic [ COL_W-1:0] ctrl_appmem_rd_col,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int TileWidth = 64;
  localparam int GroupTiles = 8;
  localparam int GroupW = GroupTiles * TileWidth;
  localparam int Groups = (WORD_W + GroupW - 1) / GroupW;
  localparam int Punctured = 2;

  // ===========================================================================
  // Write port per bank
  // ===========================================================================

  // Loads and updates never meet on one bank, nor do the two readers, so each
  // port takes whichever request names its bank.
  logic [Banks-1:0]             ingress_wr_hit;
  logic [Banks-1:0]             cnu_wr_hit;
  logic [Banks-1:0]             egress_rd_hit;

  logic [Banks-1:0]             bank_wr_en;
  logic [Banks-1:0][ COL_W-1:0] bank_wr_col;
  logic [Banks-1:0][WORD_W-1:0] bank_wr_data;
  logic [Banks-1:0][WORD_W-1:0] bank_rd_data;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      ingress_wr_hit[b] = ingress_appmem_wr_valid && (ingress_appmem_wr_bank == 1'(b));
      cnu_wr_hit[b]     = cnu_appmem_wr_valid && (cnu_appmem_wr_bank == 1'(b));
      egress_rd_hit[b]  = egress_appmem_rd_valid && (egress_appmem_rd_bank == 1'(b));

      bank_wr_en[b]     = ingress_wr_hit[b] || cnu_wr_hit[b];
      bank_wr_col[b]    = cnu_wr_hit[b] ? cnu_appmem_wr_col : ingress_appmem_wr_col;
      bank_wr_data[b]   = cnu_wr_hit[b] ? cnu_appmem_wr_data : ingress_appmem_wr_data;
    end
  end

  // ===========================================================================
  // Punctured columns
  // ===========================================================================

  // Columns 0 and 1 are not loaded. Each reads as zero from the first load
  // write of its bank until cnu writes it.
  logic [Banks-1:0][Punctured-1:0] punctured_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      punctured_zero_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int c = 0; c < Punctured; c++) begin
          if (ingress_wr_hit[b]) begin
            punctured_zero_q[b][c] <= 1'b1;
          end else if (cnu_wr_hit[b] && (cnu_appmem_wr_col == COL_W'(c))) begin
            punctured_zero_q[b][c] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Banks, split in groups of macros
  // ===========================================================================

  // The ctrl read comes a cycle early and is registered once per group, so
  // each copy drives the read controls of a few macros only.
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int Low = g * GroupW;
    localparam int Width = (WORD_W - Low < GroupW) ? WORD_W - Low : GroupW;

    // Kept apart so that synthesis does not merge the copies
    (* keep *)logic             ctrl_rd_valid_q;
    (* keep *)logic             ctrl_rd_bank_q;
    (* keep *)logic [COL_W-1:0] ctrl_rd_col_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_rd_valid_q <= 1'b0;
      end else begin
        ctrl_rd_valid_q <= ctrl_appmem_early_valid;
      end
    end

    always_ff @(posedge clk) begin
      ctrl_rd_bank_q <= ctrl_appmem_early_bank;
      ctrl_rd_col_q  <= ctrl_appmem_early_col;
    end

    // Bank selects of the read data, taken with every macro read and held
    // until the next one like the macro output. Both are low for a column that
    // reads as zero, so the flags add no gate to the data path. The issue
    // strobe of ctrl is late in its cycle and is not used here.
    (* keep *)logic [Banks-1:0] ctrl_sel_q;
    logic             ctrl_rd_zero;

    assign ctrl_rd_zero = (int'(ctrl_rd_col_q) < Punctured)
                        && punctured_zero_q[ctrl_rd_bank_q][ctrl_rd_col_q[0]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_sel_q <= Banks'(1);
      end else if (ctrl_rd_valid_q) begin
        for (int b = 0; b < Banks; b++) begin
          ctrl_sel_q[b] <= (ctrl_rd_bank_q == 1'(b)) && !ctrl_rd_zero;
        end
      end
    end

    logic [Width-1:0] shift_word;

    always_comb begin
      shift_word = '0;
      for (int b = 0; b < Banks; b++) begin
        shift_word |= bank_rd_data[b][Low+:Width] & {Width{ctrl_sel_q[b]}};
      end
    end

    assign appmem_shift_rd_data[Low+:Width] = shift_word;

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic             ctrl_rd_hit;
      logic             rd_en;
      logic [COL_W-1:0] rd_col;

      assign ctrl_rd_hit = ctrl_rd_valid_q && (ctrl_rd_bank_q == 1'(b));
      assign rd_en       = ctrl_rd_hit || egress_rd_hit[b];
      assign rd_col      = ctrl_rd_hit ? ctrl_rd_col_q : egress_appmem_rd_col;

      dzg_ram_1r1w #(
          .DEPTH(APP_DEPTH),
          .WIDTH(Width)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_col),
          .rd_data(bank_rd_data[b][Low+:Width]),
          .wr_en  (bank_wr_en[b]),
          .wr_addr(bank_wr_col[b]),
          .wr_data(bank_wr_data[b][Low+:Width])
      );
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // The egress bank is kept until its next read, like the macro output
  logic egress_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_bank_q <= 1'b0;
    end else begin
      if (egress_appmem_rd_valid) begin
        egress_bank_q <= egress_appmem_rd_bank;
      end
    end
  end

  // Egress takes the sign bits only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Z_MAX-1:0][APP_W-1:0] egress_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign egress_word = bank_rd_data[egress_bank_q];

  always_comb begin
    for (int i = 0; i < Z_MAX; i++) begin
      appmem_egress_rd_hard[i] = egress_word[i][APP_W-1];
    end
  end

endmodule
