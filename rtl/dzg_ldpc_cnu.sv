// =============================================================================
// dzg_ldpc_cnu.sv : LDPC check-node and APP update datapath
// =============================================================================

module dzg_ldpc_cnu
  import dzg_ldpc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         shift_cnu_valid,
    input  logic            [WORD_W-1:0] shift_cnu_data,
    input  logic                         ctrl_cnu_early_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ldpc_edge_t                   ctrl_cnu_early_edge,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         ctrl_cnu_valid,
    input  ldpc_edge_t                   ctrl_cnu_edge,
    input  ldpc_ctx_t                    ctrl_cnu_ctx          [2],
    input  logic                         ctrl_cnu_verdict_valid,
    input  logic                         ctrl_cnu_verdict_drop,
    output logic                         cnu_appmem_wr_valid,
    output logic                         cnu_appmem_wr_bank,
    output logic            [ COL_W-1:0] cnu_appmem_wr_col,
    output logic            [WORD_W-1:0] cnu_appmem_wr_data,
    output logic                         cnu_ctrl_write_valid,
    output ldpc_write_evt_t              cnu_ctrl_write,
    output logic                         cnu_ctrl_layer_valid,
    output ldpc_layer_evt_t              cnu_ctrl_layer
);

  // ===========================================================================
  // Internal links
  // ===========================================================================

  logic                     v2c_upd_push_valid_e3;
  ldpc_edge_t               v2c_upd_push_edge_e3;
  logic       [ FIFO_W-1:0] v2c_upd_push_data_e3;
  logic                     v2c_all_layer_valid_e4;
  logic       [LAYER_W-1:0] v2c_all_layer_row_e4;
  logic                     v2c_all_layer_spec_e4;
  logic                     v2c_upd_parity_bad_e4;
  logic       [  UPD_W-1:0] v2c_upd_rec_e4;
  logic       [  REC_W-1:0] v2c_rec_wr_data_e4;
  logic       [  REC_W-1:0] rec_v2c_rd_data;
  logic                     upd_rec_verdict_known;
  logic                     upd_rec_verdict_drop;

  // The rotated word is timed by the edge tag one cycle earlier. Its valid
  // is compared with the tag only in the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     shift_valid_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift_valid_unused = shift_cnu_valid;

  // ===========================================================================
  // E2 to E4
  // ===========================================================================

  dzg_ldpc_cnu_v2c u_v2c (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_cnu_valid        (ctrl_cnu_valid),
      .ctrl_cnu_edge         (ctrl_cnu_edge),
      .ctrl_cnu_ctx          (ctrl_cnu_ctx),
      .shift_cnu_data        (shift_cnu_data),
      .rec_v2c_rd_data       (rec_v2c_rd_data),
      .v2c_upd_push_valid_e3 (v2c_upd_push_valid_e3),
      .v2c_upd_push_edge_e3  (v2c_upd_push_edge_e3),
      .v2c_upd_push_data_e3  (v2c_upd_push_data_e3),
      .v2c_all_layer_valid_e4(v2c_all_layer_valid_e4),
      .v2c_all_layer_row_e4  (v2c_all_layer_row_e4),
      .v2c_all_layer_spec_e4 (v2c_all_layer_spec_e4),
      .v2c_upd_parity_bad_e4 (v2c_upd_parity_bad_e4),
      .v2c_upd_rec_e4        (v2c_upd_rec_e4),
      .v2c_rec_wr_data_e4    (v2c_rec_wr_data_e4)
  );

  // ===========================================================================
  // C2V records
  // ===========================================================================

  dzg_ldpc_cnu_rec u_rec (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_cnu_early_valid     (ctrl_cnu_early_valid),
      .ctrl_cnu_early_first     (ctrl_cnu_early_edge.first),
      .ctrl_cnu_early_first_iter(ctrl_cnu_early_edge.first_iter),
      .ctrl_cnu_early_layer     (ctrl_cnu_early_edge.layer),
      .v2c_all_layer_valid_e4   (v2c_all_layer_valid_e4),
      .v2c_all_layer_row_e4     (v2c_all_layer_row_e4),
      .v2c_all_layer_spec_e4    (v2c_all_layer_spec_e4),
      .v2c_rec_wr_data_e4       (v2c_rec_wr_data_e4),
      .upd_rec_verdict_known    (upd_rec_verdict_known),
      .upd_rec_verdict_drop     (upd_rec_verdict_drop),
      .rec_v2c_rd_data          (rec_v2c_rd_data)
  );

  // ===========================================================================
  // Update side
  // ===========================================================================

  dzg_ldpc_cnu_upd u_upd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_cnu_valid        (ctrl_cnu_valid),
      .v2c_upd_push_valid_e3 (v2c_upd_push_valid_e3),
      .v2c_upd_push_edge_e3  (v2c_upd_push_edge_e3),
      .v2c_upd_push_data_e3  (v2c_upd_push_data_e3),
      .v2c_all_layer_valid_e4(v2c_all_layer_valid_e4),
      .v2c_upd_parity_bad_e4 (v2c_upd_parity_bad_e4),
      .v2c_upd_rec_e4        (v2c_upd_rec_e4),
      .ctrl_cnu_ctx          (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid(ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop (ctrl_cnu_verdict_drop),
      .upd_rec_verdict_known (upd_rec_verdict_known),
      .upd_rec_verdict_drop  (upd_rec_verdict_drop),
      .cnu_appmem_wr_valid   (cnu_appmem_wr_valid),
      .cnu_appmem_wr_bank    (cnu_appmem_wr_bank),
      .cnu_appmem_wr_col     (cnu_appmem_wr_col),
      .cnu_appmem_wr_data    (cnu_appmem_wr_data),
      .cnu_ctrl_write_valid  (cnu_ctrl_write_valid),
      .cnu_ctrl_write        (cnu_ctrl_write),
      .cnu_ctrl_layer_valid  (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer        (cnu_ctrl_layer)
  );

endmodule
