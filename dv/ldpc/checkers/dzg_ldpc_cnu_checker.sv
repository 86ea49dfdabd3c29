// =============================================================================
// dzg_ldpc_cnu_checker.sv : cnu FIFO, queue, event order and verdict bounds
// =============================================================================

module dzg_ldpc_cnu_checker
  import dzg_ldpc_pkg::*;
#(
    parameter int AvailW = $clog2(LAYERS_INFLIGHT + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          shift_cnu_valid,
    input logic                          ctrl_cnu_early_valid,
    input ldpc_edge_t                    ctrl_cnu_early_edge,
    input logic                          ctrl_cnu_valid,
    input ldpc_edge_t                    ctrl_cnu_edge,
    input logic                          ctrl_cnu_verdict_valid,
    input logic                          cnu_appmem_wr_valid,
    input logic                          cnu_ctrl_write_valid,
    input ldpc_write_evt_t               cnu_ctrl_write,
    input logic                          cnu_ctrl_layer_valid,
    input logic                          e3_valid,
    input logic                          fifo_push,
    input logic                          fifo_pop,
    input logic                          layer_formed,
    input logic                          queue_pop,
    input logic                          u1_valid,
    input logic            [ AvailW-1:0] avail,
    input logic                          verdict_have,
    input logic                          rd_req,
    input logic            [LAYER_W-1:0] rd_row,
    input logic                          wb_valid,
    input logic            [LAYER_W-1:0] wb_row,
    input logic                          wb_load,
    input logic                          wb_write,
    input logic                          wb_cancel
);

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct packed {
    logic               bank;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic               last;
  } issued_t;

  issued_t issued        [$];
  int      fifo_count;
  int      queue_count;
  int      records_ahead;
  int      spec_balance;
  logic    spec_first;

  assign spec_first = ctrl_cnu_valid && ctrl_cnu_edge.spec && ctrl_cnu_edge.first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued.delete();
      fifo_count    <= 0;
      queue_count   <= 0;
      records_ahead <= 0;
      spec_balance  <= 0;
    end else begin
      fifo_count    <= fifo_count + int'(fifo_push) - int'(fifo_pop);
      queue_count   <= queue_count + int'(layer_formed) - int'(queue_pop);
      records_ahead <= records_ahead + int'(layer_formed) - int'(cnu_ctrl_layer_valid);
      spec_balance  <= spec_balance + int'(spec_first) - int'(ctrl_cnu_verdict_valid);
      if (ctrl_cnu_valid) begin
        issued.push_back('{bank: ctrl_cnu_edge.bank, col: ctrl_cnu_edge.col,
                         shift: ctrl_cnu_edge.shift, last: ctrl_cnu_edge.last});
      end
      if (cnu_ctrl_write_valid) begin
        if (issued.size() == 0) begin
          $error("write event with no edge in flight");
        end else begin
          issued_t e;
          e = issued.pop_front();
          if (e.bank != cnu_ctrl_write.bank || e.col != cnu_ctrl_write.col
              || e.shift != cnu_ctrl_write.shift) begin
            $error(
                "write event bank %0d col %0d shift %0d out of issue order, expected %0d %0d %0d",
                cnu_ctrl_write.bank, cnu_ctrl_write.col, cnu_ctrl_write.shift, e.bank, e.col,
                e.shift);
          end
          if (cnu_ctrl_layer_valid != e.last) begin
            $error("layer event %0d on a write whose edge has last %0d", cnu_ctrl_layer_valid,
                   e.last);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage alignment
  // ===========================================================================

  a_shift_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n) shift_cnu_valid == e3_valid);

  // The early tag is the E2 tag of the next cycle
  a_early_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_cnu_valid == $past(
      ctrl_cnu_early_valid
  ) && !(ctrl_cnu_valid && (ctrl_cnu_edge != $past(
      ctrl_cnu_early_edge
  ))));

  a_wr_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_appmem_wr_valid |-> cnu_ctrl_write_valid);

  a_layer_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_ctrl_layer_valid |-> cnu_ctrl_write_valid);

  // ===========================================================================
  // V2C FIFO
  // ===========================================================================

  // A push at the full count would land on the row that is read next
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_count < FIFO_DEPTH);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count > 0);

  // ===========================================================================
  // Record queue and layer order
  // ===========================================================================

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    layer_formed |-> queue_count - int'(queue_pop) < LAYERS_INFLIGHT);

  a_queue_filled :
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid |-> queue_count > 0);

  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (avail <= AvailW'(LAYERS_INFLIGHT)) && !(layer_formed && avail == AvailW'(LAYERS_INFLIGHT)));

  a_write_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_ctrl_write_valid |-> records_ahead > 0);

  // ===========================================================================
  // Speculative layer and verdict
  // ===========================================================================

  // The verdict may lead the layer's first tag by up to the two cycles from
  // issue to E2, and at most one speculative layer is open at a time.
  a_verdict_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_cnu_verdict_valid |-> !verdict_have);

  a_verdict_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_cnu_verdict_valid && spec_balance + int'(spec_first) < 1 |-> ##[1:2] spec_first);

  a_spec_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) spec_first |-> spec_balance <= 0);

  a_spec_balance :
  assert property (@(posedge clk) disable iff (!rst_n) spec_balance >= -1 && spec_balance <= 1);

  // ===========================================================================
  // C2V record port
  // ===========================================================================

  a_wb_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_load |-> !wb_valid || wb_write || wb_cancel);

  a_read_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req && wb_valid |-> rd_row != wb_row);

endmodule

bind dzg_ldpc_cnu dzg_ldpc_cnu_checker u_cnu_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .shift_cnu_valid       (shift_cnu_valid),
    .ctrl_cnu_early_valid  (ctrl_cnu_early_valid),
    .ctrl_cnu_early_edge   (ctrl_cnu_early_edge),
    .ctrl_cnu_valid        (ctrl_cnu_valid),
    .ctrl_cnu_edge         (ctrl_cnu_edge),
    .ctrl_cnu_verdict_valid(ctrl_cnu_verdict_valid),
    .cnu_appmem_wr_valid   (cnu_appmem_wr_valid),
    .cnu_ctrl_write_valid  (cnu_ctrl_write_valid),
    .cnu_ctrl_write        (cnu_ctrl_write),
    .cnu_ctrl_layer_valid  (cnu_ctrl_layer_valid),
    .e3_valid              (v2c_upd_push_valid_e3),
    .fifo_push             (v2c_upd_push_valid_e3),
    .fifo_pop              (u_upd.issue_u0),
    .layer_formed          (v2c_all_layer_valid_e4),
    .queue_pop             (u_upd.queue_pop),
    .u1_valid              (u_upd.u1_valid_q),
    .avail                 (u_upd.avail_q),
    .verdict_have          (u_upd.verdict_have_q),
    .rd_req                (u_rec.rd_req),
    .rd_row                (u_rec.rd_row),
    .wb_valid              (u_rec.wb_valid_q),
    .wb_row                (u_rec.wb_row_q),
    .wb_load               (u_rec.wb_load),
    .wb_write              (u_rec.wb_write),
    .wb_cancel             (u_rec.wb_cancel)
);
