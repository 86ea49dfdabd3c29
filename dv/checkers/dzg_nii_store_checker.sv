// =============================================================================
// dzg_nii_store_checker.sv : NII store queue and port collision checks
// =============================================================================

module dzg_nii_store_checker
  import dzg_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   NLOG_W-1:0] n_log2,
    input logic                 queue_push,
    input logic [   FOLD_W-1:0] queue_fold,
    input logic [NII_ROW_W-1:0] queue_row,
    input logic                 queue_pop,
    input logic [   FOLD_W-1:0] pop_fold,
    input logic [NII_ROW_W-1:0] pop_row,
    input logic [   GROUPS-1:0] rd_group_en,
    input logic [NII_ROW_W-1:0] rd_row,
    input logic                 wr_valid,
    input logic [   GROUPS-1:0] wr_group_en,
    input logic [NII_ROW_W-1:0] wr_row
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
  // Write address queue
  // ===========================================================================

  int queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 0;
    end else begin
      queued <= queued + int'(queue_push) - int'(queue_pop);
    end
  end

  // a fold other than 0 needs whole lane groups per fold
  a_fold_geometry :
  assert property (@(posedge clk) disable iff (!checks_on)
    queue_push && queue_fold != '0 |-> (1 << n_log2) >= GROUP_SIZE)
  else $error("NII fold %0d with %0d workers", queue_fold, 1 << n_log2);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) queued <= QUEUE_DEPTH)
  else $error("NII write queue holds %0d entries", queued);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> queued > 0 || queue_push)
  else $error("NII write without a queued location");

  // Each entry is read once and then rewritten before its next read, whatever
  // the segment and the decoder
  bit read_open[1<<FOLD_W][1<<NII_ROW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_open[fold, row]) read_open[fold][row] <= 1'b0;
    end else if (checks_on) begin
      if (queue_pop) begin
        a_write_after_read :
        assert (read_open[pop_fold][pop_row])
        else $error("NII entry fold %0d row %0d rewritten without a read", pop_fold, pop_row);
        read_open[pop_fold][pop_row] <= 1'b0;
      end
      if (queue_push) begin
        a_read_once :
        assert (!read_open[queue_fold][queue_row]
                || (queue_pop && (pop_fold == queue_fold) && (pop_row == queue_row)))
        else
          $error("NII entry fold %0d row %0d read twice before its write", queue_fold, queue_row);
        read_open[queue_fold][queue_row] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // RAM ports
  // ===========================================================================

  // The register files return X for a read of the row written in that cycle
  a_no_row_collision :
  assert property (@(posedge clk) disable iff (!checks_on)
    wr_valid && ((rd_group_en & wr_group_en) != '0) |-> rd_row != wr_row)
  else $error("NII read and write of row %0d in one cycle", wr_row);

  a_write_in_fold :
  assert property (@(posedge clk) disable iff (!checks_on) wr_valid |-> wr_group_en != '0)
  else $error("NII write enables no lane group");

endmodule

bind dzg_nii_store dzg_nii_store_checker #(
    .QUEUE_DEPTH(QueueDepth)
) u_nii_store_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .n_log2     (n_log2),
    .queue_push (rd_d[1].valid),
    .queue_fold (rd_d[1].at.fold),
    .queue_row  (rd_d[1].at.row),
    .queue_pop  (wr_due_d[WrLat]),
    .pop_fold   (wr_access.fold),
    .pop_row    (wr_access.row),
    .rd_group_en(rd_group_en),
    .rd_row     (rd_d[RdLat].at.row),
    .wr_valid   (wr_valid_q),
    .wr_group_en(wr_group_en_q),
    .wr_row     (wr_row_q)
);
