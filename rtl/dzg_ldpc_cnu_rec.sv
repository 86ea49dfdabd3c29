// =============================================================================
// dzg_ldpc_cnu_rec.sv : C2V record memory and its port arbitration
// =============================================================================

module dzg_ldpc_cnu_rec
  import dzg_ldpc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               ctrl_cnu_early_valid,
    input  logic               ctrl_cnu_early_first,
    input  logic               ctrl_cnu_early_first_iter,
    input  logic [LAYER_W-1:0] ctrl_cnu_early_layer,
    input  logic               v2c_all_layer_valid_e4,
    input  logic [LAYER_W-1:0] v2c_all_layer_row_e4,
    input  logic               v2c_all_layer_spec_e4,
    input  logic [  REC_W-1:0] v2c_rec_wr_data_e4,
    input  logic               upd_rec_verdict_known,
    input  logic               upd_rec_verdict_drop,
    output logic [  REC_W-1:0] rec_v2c_rd_data
);

  // Each group of macros has its own copy of the port controls
  localparam int TileWidth = 256;
  localparam int GroupTiles = 4;
  localparam int GroupW = GroupTiles * TileWidth;
  localparam int Groups = (REC_W + GroupW - 1) / GroupW;

  // ===========================================================================
  // Read at E2 of a layer's first edge, decided at E1
  // ===========================================================================

  logic               rd_req_e1;
  logic               rd_req_q;
  logic [LAYER_W-1:0] rd_row_q;
  logic               rd_req;

  // Row of the read, compared in the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LAYER_W-1:0] rd_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_req_e1 = ctrl_cnu_early_valid && ctrl_cnu_early_first && !ctrl_cnu_early_first_iter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q <= 1'b0;
    end else begin
      rd_req_q <= rd_req_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_e1) begin
      rd_row_q <= ctrl_cnu_early_layer;
    end
  end

  assign rd_req = rd_req_q;
  assign rd_row = rd_row_q;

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
  logic               wb_valid_next;
  logic               wb_hold_next;
  logic [LAYER_W-1:0] wb_row_next;

  assign wb_load = v2c_all_layer_valid_e4
      && !(v2c_all_layer_spec_e4 && upd_rec_verdict_known && upd_rec_verdict_drop);
  assign wb_load_hold = v2c_all_layer_spec_e4 && !upd_rec_verdict_known;
  assign wb_write = wb_valid_q && !wb_hold_q && !rd_req;
  assign wb_release = wb_valid_q && wb_hold_q && upd_rec_verdict_known && !upd_rec_verdict_drop;
  assign wb_cancel = wb_valid_q && wb_hold_q && upd_rec_verdict_known && upd_rec_verdict_drop;

  always_comb begin
    wb_valid_next = wb_valid_q;
    wb_hold_next  = wb_hold_q;
    if (wb_load) begin
      wb_valid_next = 1'b1;
      wb_hold_next  = wb_load_hold;
    end else if (wb_write || wb_cancel) begin
      wb_valid_next = 1'b0;
      wb_hold_next  = 1'b0;
    end else if (wb_release) begin
      wb_hold_next = 1'b0;
    end
    wb_row_next = wb_load ? v2c_all_layer_row_e4 : wb_row_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_hold_q  <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_next;
      wb_hold_q  <= wb_hold_next;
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

  // The port is settled a cycle ahead from the E1 tag and the next state of
  // the write buffer, so the macros see flops only. Reads keep priority and
  // the buffer writes in the next cycle without a read.
  logic ram_en_next;
  logic ram_we_next;
  logic [LAYER_W-1:0] ram_row_next;

  assign ram_en_next  = rd_req_e1 || (wb_valid_next && !wb_hold_next);
  assign ram_we_next  = !rd_req_e1;
  assign ram_row_next = rd_req_e1 ? ctrl_cnu_early_layer : wb_row_next;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int Low = g * GroupW;
    localparam int Width = (REC_W - Low < GroupW) ? REC_W - Low : GroupW;

    // Kept apart so that synthesis does not merge the copies
    (* keep *)logic               ram_en_q;
    (* keep *)logic               ram_we_q;
    (* keep *)logic [LAYER_W-1:0] ram_row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_en_q <= 1'b0;
        ram_we_q <= 1'b0;
      end else begin
        ram_en_q <= ram_en_next;
        ram_we_q <= ram_we_next;
      end
    end

    always_ff @(posedge clk) begin
      ram_row_q <= ram_row_next;
    end

    dzg_ram_sp_wide #(
        .DEPTH(REC_DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en_q),
        .we   (ram_we_q),
        .addr (ram_row_q),
        .wdata(wb_data_q[Low+:Width]),
        .rdata(rec_v2c_rd_data[Low+:Width])
    );
  end

endmodule
