// =============================================================================
// dzg_ldpc_cnu_rec.sv : C2V record memory and its port arbitration
// =============================================================================

module dzg_ldpc_cnu_rec
  import dzg_ldpc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               ctrl_cnu_valid,
    input  logic               ctrl_cnu_edge_first,
    input  logic               ctrl_cnu_edge_first_iter,
    input  logic [LAYER_W-1:0] ctrl_cnu_edge_layer,
    input  logic               v2c_all_layer_valid_e4,
    input  logic [LAYER_W-1:0] v2c_all_layer_row_e4,
    input  logic               v2c_all_layer_spec_e4,
    input  logic [  REC_W-1:0] v2c_rec_wr_data_e4,
    input  logic               upd_rec_verdict_known,
    input  logic               upd_rec_verdict_drop,
    output logic [  REC_W-1:0] rec_v2c_rd_data
);

  // ===========================================================================
  // Read at E2 of a layer's first edge
  // ===========================================================================

  logic               rd_req;
  logic [LAYER_W-1:0] rd_row;

  assign rd_req = ctrl_cnu_valid && ctrl_cnu_edge_first && !ctrl_cnu_edge_first_iter;
  assign rd_row = ctrl_cnu_edge_layer;

  // ===========================================================================
  // Write buffer
  // ===========================================================================

  // A speculative record is held until the verdict. If the verdict is already
  // known at E4 the record is taken or dropped at once.
  logic               wb_valid_q;
  logic               wb_hold_q;
  logic [LAYER_W-1:0] wb_row_q;
  logic [  REC_W-1:0] wb_data_q;
  logic               wb_load;
  logic               wb_load_hold;
  logic               wb_write;
  logic               wb_release;
  logic               wb_cancel;

  assign wb_load = v2c_all_layer_valid_e4
      && !(v2c_all_layer_spec_e4 && upd_rec_verdict_known && upd_rec_verdict_drop);
  assign wb_load_hold = v2c_all_layer_spec_e4 && !upd_rec_verdict_known;
  assign wb_write = wb_valid_q && !wb_hold_q && !rd_req;
  assign wb_release = wb_valid_q && wb_hold_q && upd_rec_verdict_known && !upd_rec_verdict_drop;
  assign wb_cancel = wb_valid_q && wb_hold_q && upd_rec_verdict_known && upd_rec_verdict_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_hold_q  <= 1'b0;
    end else if (wb_load) begin
      wb_valid_q <= 1'b1;
      wb_hold_q  <= wb_load_hold;
    end else if (wb_write || wb_cancel) begin
      wb_valid_q <= 1'b0;
      wb_hold_q  <= 1'b0;
    end else if (wb_release) begin
      wb_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_load) begin
      wb_row_q  <= v2c_all_layer_row_e4;
      wb_data_q <= v2c_rec_wr_data_e4;
    end
  end

  // ===========================================================================
  // Record memory
  // ===========================================================================

  dzg_ram_sp_wide #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_ram (
      .clk  (clk),
      .en   (rd_req || wb_write),
      .we   (!rd_req),
      .addr (rd_req ? rd_row : wb_row_q),
      .wdata(wb_data_q),
      .rdata(rec_v2c_rd_data)
  );

endmodule
