// =============================================================================
// dzg_ldpc_appmem_checker.sv : APP bank port conflicts and read data
// =============================================================================

module dzg_ldpc_appmem_checker
  import dzg_ldpc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              ingress_appmem_wr_valid,
    input logic              ingress_appmem_wr_bank,
    input logic [ COL_W-1:0] ingress_appmem_wr_col,
    input logic [WORD_W-1:0] ingress_appmem_wr_data,
    input logic              ctrl_appmem_rd_valid,
    input logic              ctrl_appmem_rd_bank,
    input logic [ COL_W-1:0] ctrl_appmem_rd_col,
    input logic [WORD_W-1:0] appmem_shift_rd_data,
    input logic              macro_rd_valid,
    input logic              macro_rd_bank,
    input logic [ COL_W-1:0] macro_rd_col,
    input logic              cnu_appmem_wr_valid,
    input logic              cnu_appmem_wr_bank,
    input logic [ COL_W-1:0] cnu_appmem_wr_col,
    input logic [WORD_W-1:0] cnu_appmem_wr_data,
    input logic              egress_appmem_rd_valid,
    input logic              egress_appmem_rd_bank,
    input logic [ COL_W-1:0] egress_appmem_rd_col,
    input logic [ Z_MAX-1:0] appmem_egress_rd_hard
);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  // ===========================================================================
  // Port conflicts
  // ===========================================================================

  a_one_writer :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(ingress_appmem_wr_valid && cnu_appmem_wr_valid &&
        (ingress_appmem_wr_bank == cnu_appmem_wr_bank)))
  else $error("appmem: ingress and cnu write bank %0d in one cycle", cnu_appmem_wr_bank);

  // The macros read for ctrl also in cycles where the edge does not issue
  a_one_reader :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(macro_rd_valid && egress_appmem_rd_valid && (macro_rd_bank == egress_appmem_rd_bank)))
  else $error("appmem: ctrl and egress read bank %0d in one cycle", macro_rd_bank);

  a_issue_read :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctrl_appmem_rd_valid |-> macro_rd_valid && (macro_rd_bank == ctrl_appmem_rd_bank)
                               && (macro_rd_col == ctrl_appmem_rd_col))
  else $error("appmem: issue of bank %0d col %0d without its macro read", ctrl_appmem_rd_bank,
              ctrl_appmem_rd_col);

  // ===========================================================================
  // Addresses
  // ===========================================================================

  a_ingress_col :
  assert property (@(posedge clk) disable iff (!checks_on)
      ingress_appmem_wr_valid |-> int'(ingress_appmem_wr_col) < APP_DEPTH)
  else $error("appmem: ingress writes column %0d", ingress_appmem_wr_col);

  a_cnu_col :
  assert property (@(posedge clk) disable iff (!checks_on)
      cnu_appmem_wr_valid |-> int'(cnu_appmem_wr_col) < APP_DEPTH)
  else $error("appmem: cnu writes column %0d", cnu_appmem_wr_col);

  a_ctrl_col :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctrl_appmem_rd_valid |-> int'(ctrl_appmem_rd_col) < APP_DEPTH)
  else $error("appmem: ctrl reads column %0d", ctrl_appmem_rd_col);

  a_egress_col :
  assert property (@(posedge clk) disable iff (!checks_on)
      egress_appmem_rd_valid |-> int'(egress_appmem_rd_col) < APP_DEPTH)
  else $error("appmem: egress reads column %0d", egress_appmem_rd_col);

  // ===========================================================================
  // Read of the row being written
  // ===========================================================================

  // The register file returns X for such a read
  logic wr_valid;
  logic wr_bank;
  logic [COL_W-1:0] wr_col;

  assign wr_valid = ingress_appmem_wr_valid || cnu_appmem_wr_valid;
  assign wr_bank  = cnu_appmem_wr_valid ? cnu_appmem_wr_bank : ingress_appmem_wr_bank;
  assign wr_col   = cnu_appmem_wr_valid ? cnu_appmem_wr_col : ingress_appmem_wr_col;

  a_ctrl_not_written :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(macro_rd_valid && wr_valid && (macro_rd_bank == wr_bank) && (macro_rd_col == wr_col)))
  else $error("appmem: ctrl reads column %0d of bank %0d while it is written",
              macro_rd_col, macro_rd_bank);

  a_egress_not_written :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(egress_appmem_rd_valid && wr_valid && (egress_appmem_rd_bank == wr_bank) &&
        (egress_appmem_rd_col == wr_col)))
  else $error("appmem: egress reads column %0d of bank %0d while it is written",
              egress_appmem_rd_col, egress_appmem_rd_bank);

  // ===========================================================================
  // Read data against a shadow copy
  // ===========================================================================

  // A load write to a bank makes its punctured columns 0 and 1 read as zero
  // until cnu writes them
  logic [WORD_W-1:0] shadow      [2][APP_DEPTH];
  logic              shadow_set  [2][APP_DEPTH];
  logic              zero_owed_q [2][2];
  logic              shift_check_q;
  logic [WORD_W-1:0] shift_expect_q;
  logic              egress_check_q;
  logic [WORD_W-1:0] egress_expect_q;
  logic [ Z_MAX-1:0] egress_hard_expect;

  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < APP_DEPTH; c++) begin
        shadow_set[b][c] = 1'b0;
      end
      zero_owed_q[b][0] = 1'b0;
      zero_owed_q[b][1] = 1'b0;
    end
  end

  always @(posedge clk) begin
    shift_check_q  <= 1'b0;
    egress_check_q <= 1'b0;
    if (ctrl_appmem_rd_valid && int'(ctrl_appmem_rd_col) < APP_DEPTH) begin
      shift_check_q  <= shadow_set[ctrl_appmem_rd_bank][ctrl_appmem_rd_col];
      shift_expect_q <= shadow[ctrl_appmem_rd_bank][ctrl_appmem_rd_col];
    end
    if (egress_appmem_rd_valid && int'(egress_appmem_rd_col) < APP_DEPTH) begin
      egress_check_q  <= shadow_set[egress_appmem_rd_bank][egress_appmem_rd_col];
      egress_expect_q <= shadow[egress_appmem_rd_bank][egress_appmem_rd_col];
    end
    if (ingress_appmem_wr_valid) begin
      for (int c = 0; c < 2; c++) begin
        shadow[ingress_appmem_wr_bank][c]      <= '0;
        shadow_set[ingress_appmem_wr_bank][c]  <= 1'b1;
        zero_owed_q[ingress_appmem_wr_bank][c] <= 1'b1;
      end
    end
    if (ingress_appmem_wr_valid && int'(ingress_appmem_wr_col) < APP_DEPTH) begin
      shadow[ingress_appmem_wr_bank][ingress_appmem_wr_col]     <= ingress_appmem_wr_data;
      shadow_set[ingress_appmem_wr_bank][ingress_appmem_wr_col] <= 1'b1;
    end
    if (cnu_appmem_wr_valid && int'(cnu_appmem_wr_col) < APP_DEPTH) begin
      shadow[cnu_appmem_wr_bank][cnu_appmem_wr_col]     <= cnu_appmem_wr_data;
      shadow_set[cnu_appmem_wr_bank][cnu_appmem_wr_col] <= 1'b1;
    end
    if (cnu_appmem_wr_valid && int'(cnu_appmem_wr_col) < 2) begin
      zero_owed_q[cnu_appmem_wr_bank][cnu_appmem_wr_col[0]] <= 1'b0;
    end
  end

  always_comb begin
    for (int i = 0; i < Z_MAX; i++) begin
      egress_hard_expect[i] = egress_expect_q[i*APP_W+APP_W-1];
    end
  end

  a_shift_data :
  assert property (@(posedge clk) disable iff (!checks_on)
      shift_check_q |-> appmem_shift_rd_data == shift_expect_q)
  else $error("appmem: ctrl read data differs from the word last written");

  // egress reads the sign bits from the macros alone
  a_egress_punctured_written :
  assert property (@(posedge clk) disable iff (!checks_on)
      egress_appmem_rd_valid && (int'(egress_appmem_rd_col) < 2)
      |-> !zero_owed_q[egress_appmem_rd_bank][egress_appmem_rd_col[0]])
  else $error("appmem: egress reads punctured column %0d of bank %0d before cnu wrote it",
              egress_appmem_rd_col, egress_appmem_rd_bank);

  a_egress_data :
  assert property (@(posedge clk) disable iff (!checks_on)
      egress_check_q |-> appmem_egress_rd_hard == egress_hard_expect)
  else $error("appmem: egress sign bits differ from the word last written");

endmodule

bind dzg_ldpc_appmem dzg_ldpc_appmem_checker u_appmem_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ingress_appmem_wr_valid(ingress_appmem_wr_valid),
    .ingress_appmem_wr_bank (ingress_appmem_wr_bank),
    .ingress_appmem_wr_col  (ingress_appmem_wr_col),
    .ingress_appmem_wr_data (ingress_appmem_wr_data),
    .ctrl_appmem_rd_valid   (ctrl_appmem_rd_valid),
    .ctrl_appmem_rd_bank    (ctrl_appmem_rd_bank),
    .ctrl_appmem_rd_col     (ctrl_appmem_rd_col),
    .appmem_shift_rd_data   (appmem_shift_rd_data),
    .macro_rd_valid         (g_group[0].ctrl_rd_valid_q),
    .macro_rd_bank          (g_group[0].ctrl_rd_bank_q),
    .macro_rd_col           (g_group[0].ctrl_rd_col_q),
    .cnu_appmem_wr_valid    (cnu_appmem_wr_valid),
    .cnu_appmem_wr_bank     (cnu_appmem_wr_bank),
    .cnu_appmem_wr_col      (cnu_appmem_wr_col),
    .cnu_appmem_wr_data     (cnu_appmem_wr_data),
    .egress_appmem_rd_valid (egress_appmem_rd_valid),
    .egress_appmem_rd_bank  (egress_appmem_rd_bank),
    .egress_appmem_rd_col   (egress_appmem_rd_col),
    .appmem_egress_rd_hard  (appmem_egress_rd_hard)
);
