// =============================================================================
// dzg_polar_egress_tbufs.sv : traceback buffers and result records
// =============================================================================

module dzg_polar_egress_tbufs
  import dzg_polar_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // rows and records from list
    input  logic                         list_egress_tb_wr_valid,
    input  logic          [  TBUF_W-1:0] list_egress_tb_wr_buf,
    input  logic          [     K_W-1:0] list_egress_tb_wr_row,
    input  logic          [TB_ROW_W-1:0] list_egress_tb_wr_data,
    input  logic                         list_egress_result_valid,
    input  logic          [  TBUF_W-1:0] list_egress_result_buf,
    input  polar_result_t                list_egress_result,
    // traceback side
    input  logic                         trace_tbufs_rd_valid,
    input  logic          [  TBUF_W-1:0] trace_tbufs_rd_buf,
    input  logic          [     K_W-1:0] trace_tbufs_rd_row,
    output logic          [TB_ROW_W-1:0] tbufs_trace_rd_data,
    input  logic                         trace_tbufs_free_valid,
    input  logic          [  TBUF_W-1:0] trace_tbufs_free_buf,
    output logic          [   TBUFS-1:0] tbufs_trace_record_valid,
    output polar_result_t                tbufs_trace_record      [TBUFS]
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // Rows and records are both delayed by one cycle, so a record still
  // follows the last row of its job
  logic                         row_valid_e1;
  logic          [  TBUF_W-1:0] row_buf_e1;
  logic          [     K_W-1:0] row_index_e1;
  logic          [TB_ROW_W-1:0] row_data_e1;
  logic                         result_valid_e1;
  logic          [  TBUF_W-1:0] result_buf_e1;
  polar_result_t                result_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_e1    <= 1'b0;
      result_valid_e1 <= 1'b0;
    end else begin
      row_valid_e1    <= list_egress_tb_wr_valid;
      result_valid_e1 <= list_egress_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (list_egress_tb_wr_valid) begin
      row_buf_e1   <= list_egress_tb_wr_buf;
      row_index_e1 <= list_egress_tb_wr_row;
      row_data_e1  <= list_egress_tb_wr_data;
    end
    if (list_egress_result_valid) begin
      result_buf_e1 <= list_egress_result_buf;
      result_e1     <= list_egress_result;
    end
  end

  // ===========================================================================
  // Result records
  // ===========================================================================

  logic          [TBUFS-1:0] record_valid_q;
  polar_result_t             record_q       [TBUFS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= '0;
    end else begin
      for (int b = 0; b < TBUFS; b++) begin
        if (result_valid_e1 && (result_buf_e1 == TBUF_W'(b))) begin
          record_valid_q[b] <= 1'b1;
        end else if (trace_tbufs_free_valid && (trace_tbufs_free_buf == TBUF_W'(b))) begin
          record_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < TBUFS; b++) begin
      if (result_valid_e1 && (result_buf_e1 == TBUF_W'(b))) begin
        record_q[b] <= result_e1;
      end
    end
  end

  assign tbufs_trace_record_valid = record_valid_q;
  assign tbufs_trace_record       = record_q;

  // ===========================================================================
  // Buffers
  // ===========================================================================

  // list writes a buffer only while its job decodes and the traceback reads
  // it only after the record, so the two never meet on one buffer
  localparam int TbAddrW = $clog2(TB_DEPTH);

  logic [   TBUFS-1:0] buf_write;
  logic [   TBUFS-1:0] buf_read;
  logic [TB_ROW_W-1:0] buf_rdata [TBUFS];
  logic [  TBUF_W-1:0] rd_buf_q;

  for (genvar b = 0; b < TBUFS; b++) begin : g_buf
    assign buf_write[b] = row_valid_e1 && (row_buf_e1 == TBUF_W'(b));
    assign buf_read[b]  = trace_tbufs_rd_valid && (trace_tbufs_rd_buf == TBUF_W'(b));

    dzg_polar_tb_ram u_buf (
        .clk  (clk),
        .en   (buf_write[b] || buf_read[b]),
        .we   (buf_write[b]),
        .addr (TbAddrW'(buf_write[b] ? row_index_e1 : trace_tbufs_rd_row)),
        .wdata(row_data_e1),
        .rdata(buf_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (trace_tbufs_rd_valid) begin
      rd_buf_q <= trace_tbufs_rd_buf;
    end
  end

  always_comb begin
    tbufs_trace_rd_data = '0;
    for (int b = 0; b < TBUFS; b++) begin
      if (rd_buf_q == TBUF_W'(b)) begin
        tbufs_trace_rd_data = buf_rdata[b];
      end
    end
  end

endmodule
