// =============================================================================
// dzg_ldpc_cnu_checker.sv : cnu FIFO, queue, event order and verdict bounds
// =============================================================================

module dzg_ldpc_cnu_checker
  import dzg_ldpc_pkg::*;
#(
    parameter int AvailW = $clog2(LAYERS_INFLIGHT + 1),
    parameter int QueueW = $clog2(LAYERS_INFLIGHT)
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
    input logic                          wb_hold,
    input logic            [LAYER_W-1:0] wb_row,
    input logic                          wb_load,
    input logic                          wb_write,
    input logic                          wb_cancel,
    input logic            [ FIFO_PTR_W:0] fill,
    input logic            [FIFO_PTR_W-1:0] push_ptr,
    input logic            [FIFO_PTR_W-1:0] pop_ptr,
    input logic            [FIFO_DEPTH-1:0] push_onehot,
    input logic            [FIFO_DEPTH-1:0] pop_onehot,
    input logic                          head_ok,
    input logic                          u1_last,
    input logic            [ QueueW-1:0] queue_wr,
    input logic            [ QueueW-1:0] queue_rd,
    // copies in the first and the last lane group
    input ldpc_edge_t                    e3_edge,
    input logic            [        1:0] e3_copy_valid,
    input logic            [ EDGE_W-1:0] e3_copy_index        [2],
    input logic            [DEG_MAX-1:0] e3_copy_onehot       [2],
    input logic            [        1:0] e3_copy_first,
    input logic            [        1:0] e3_copy_first_iter,
    input logic            [ EDGE_W-1:0] u1_index,
    input logic                          u1_bank,
    input logic    [LAYERS_INFLIGHT-1:0] u1_copy_queue_sel    [2],
    input logic            [ EDGE_W-1:0] u1_copy_index        [2],
    input logic            [        1:0] u1_copy_bank,
    input logic            [        1:0] fifo_copy_rd_en,
    input logic            [FIFO_PTR_W-1:0] fifo_copy_rd_addr [2],
    input logic            [FIFO_PTR_W-1:0] fifo_copy_wr_addr [2],
    input logic            [        1:0] fifo_copy_wr_en,
    input logic            [        2:0] push_copy_valid
);

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && reset_seen;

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
      if (reset_seen && cnu_ctrl_write_valid) begin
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
  assert property (@(posedge clk) disable iff (!checks_live) shift_cnu_valid == e3_valid);

  // The early tag is the E2 tag of the next cycle
  a_early_tag :
  assert property (@(posedge clk) disable iff (!checks_live) ctrl_cnu_valid == $past(
      ctrl_cnu_early_valid
  ) && !(ctrl_cnu_valid && (ctrl_cnu_edge != $past(
      ctrl_cnu_early_edge
  ))));

  a_wr_with_event :
  assert property (@(posedge clk) disable iff (!checks_live)
      cnu_appmem_wr_valid |-> cnu_ctrl_write_valid);

  a_layer_with_write :
  assert property (@(posedge clk) disable iff (!checks_live)
      cnu_ctrl_layer_valid |-> cnu_ctrl_write_valid);

  // ===========================================================================
  // V2C FIFO
  // ===========================================================================

  // A push at the full count would land on the row that is read next
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_live) fifo_push |-> fifo_count < FIFO_DEPTH);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!checks_live) fifo_pop |-> fifo_count > 0);

  // ===========================================================================
  // Record queue and layer order
  // ===========================================================================

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!checks_live)
    layer_formed |-> queue_count - int'(queue_pop) < LAYERS_INFLIGHT);

  a_queue_filled :
  assert property (@(posedge clk) disable iff (!checks_live) u1_valid |-> queue_count > 0);

  a_avail_bound :
  assert property (@(posedge clk) disable iff (!checks_live)
    (avail <= AvailW'(LAYERS_INFLIGHT)) && !(layer_formed && avail == AvailW'(LAYERS_INFLIGHT)));

  a_write_after_record :
  assert property (@(posedge clk) disable iff (!checks_live)
      cnu_ctrl_write_valid |-> records_ahead > 0);

  // ===========================================================================
  // Speculative layer and verdict
  // ===========================================================================

  // The verdict may lead the layer's first tag by up to the two cycles from
  // issue to E2, and at most one speculative layer is open at a time.
  a_verdict_single :
  assert property (@(posedge clk) disable iff (!checks_live)
      ctrl_cnu_verdict_valid |-> !verdict_have);

  a_verdict_waits :
  assert property (@(posedge clk) disable iff (!checks_live)
    ctrl_cnu_verdict_valid && spec_balance + int'(spec_first) < 1 |-> ##[1:2] spec_first);

  a_spec_one_open :
  assert property (@(posedge clk) disable iff (!checks_live) spec_first |-> spec_balance <= 0);

  a_spec_balance :
  assert property (@(posedge clk) disable iff (!checks_live)
      spec_balance >= -1 && spec_balance <= 1);

  // ===========================================================================
  // FIFO and queue state against the counts
  // ===========================================================================

  a_fifo_fill :
  assert property (@(posedge clk) disable iff (!checks_live)
    (int'(fill) == fifo_count) && (push_ptr - pop_ptr == FIFO_PTR_W'(fifo_count)));

  a_fifo_onehot :
  assert property (@(posedge clk) disable iff (!checks_live)
    (push_onehot == FIFO_DEPTH'(1) << push_ptr) && (pop_onehot == FIFO_DEPTH'(1) << pop_ptr));

  // The head register is a copy of the tag entry at the read pointer
  a_fifo_head :
  assert property (@(posedge clk) disable iff (!checks_live) fill != '0 |-> head_ok);

  a_queue_avail :
  assert property (@(posedge clk) disable iff (!checks_live)
    queue_count == int'(avail) + int'(u1_valid && u1_last));

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!checks_live)
    (int'(queue_rd) < LAYERS_INFLIGHT)
    && (int'(queue_wr) == (int'(queue_rd) + queue_count) % LAYERS_INFLIGHT));

  a_records_ahead :
  assert property (@(posedge clk) disable iff (!checks_live)
    records_ahead == queue_count + int'(cnu_ctrl_layer_valid));

  // ===========================================================================
  // Lane group copies
  // ===========================================================================

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    a_e3_copy :
    assert property (@(posedge clk) disable iff (!checks_live)
      (e3_copy_valid[copy] == e3_valid)
      && (!e3_valid || ((e3_copy_index[copy] == e3_edge.index)
                        && (e3_copy_onehot[copy] == DEG_MAX'(1) << e3_edge.index)
                        && (e3_copy_first[copy] == e3_edge.first)
                        && (e3_copy_first_iter[copy] == e3_edge.first_iter))));

    a_u1_copy :
    assert property (@(posedge clk) disable iff (!checks_live)
      (u1_copy_queue_sel[copy] == LAYERS_INFLIGHT'(1) << queue_rd)
      && (!u1_valid || ((u1_copy_index[copy] == u1_index) && (u1_copy_bank[copy] == u1_bank))));

    a_fifo_copy :
    assert property (@(posedge clk) disable iff (!checks_live)
      (fifo_copy_rd_en[copy] == (fill != '0)) && (fifo_copy_rd_addr[copy] == pop_ptr)
      && (fifo_copy_wr_addr[copy] == push_ptr) && (fifo_copy_wr_en[copy] == e3_valid));
  end

  // copies of the push valid in the update side
  a_push_copy :
  assert property (@(posedge clk) disable iff (!checks_live)
    push_copy_valid == {3{e3_valid}});

  // ===========================================================================
  // C2V record port
  // ===========================================================================

  // The edge ahead of a first edge is a last edge
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!checks_live)
    ctrl_cnu_valid && ctrl_cnu_edge.first && e3_valid |-> e3_edge.last);

  // A held record has nothing behind it past E2 but the next layer's first
  // edge
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
    wb_hold |-> wb_valid && !e3_valid && !layer_formed && (!ctrl_cnu_valid || ctrl_cnu_edge.first));

  a_wb_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_live)
    wb_load |-> !wb_valid || wb_write || wb_cancel);

  a_read_not_pending :
  assert property (@(posedge clk) disable iff (!checks_live)
      rd_req && wb_valid |-> rd_row != wb_row);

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
    .wb_hold               (u_rec.wb_hold_q),
    .wb_row                (u_rec.wb_row_q),
    .wb_load               (u_rec.wb_load),
    .wb_write              (u_rec.wb_write),
    .wb_cancel             (u_rec.wb_cancel),
    .fill                  (u_upd.fill_q),
    .push_ptr              (u_upd.push_ptr_q),
    .pop_ptr               (u_upd.pop_ptr_q),
    .push_onehot           (u_upd.push_onehot_q),
    .pop_onehot            (u_upd.pop_onehot_q),
    .head_ok               (u_upd.head_q == u_upd.tag_q[u_upd.pop_ptr_q]),
    .u1_last               (u_upd.u1_tag_q.last),
    .queue_wr              (u_upd.queue_wr_q),
    .queue_rd              (u_upd.queue_rd_q),
    .e3_edge               (v2c_upd_push_edge_e3),
    .e3_copy_valid         ({u_v2c.g_group[(dzg_ldpc_pkg::Z_MAX < 8) ? 0 : (dzg_ldpc_pkg::Z_MAX + 7) / 8 - 1].valid_q, u_v2c.g_group[0].valid_q}),
    .e3_copy_index         ('{u_v2c.g_group[0].index_q, u_v2c.g_group[(dzg_ldpc_pkg::Z_MAX < 8) ? 0 : (dzg_ldpc_pkg::Z_MAX + 7) / 8 - 1].index_q}),
    .e3_copy_onehot        ('{u_v2c.g_group[0].onehot_q, u_v2c.g_group[(dzg_ldpc_pkg::Z_MAX < 8) ? 0 : (dzg_ldpc_pkg::Z_MAX + 7) / 8 - 1].onehot_q}),
    .e3_copy_first         ({u_v2c.g_group[(dzg_ldpc_pkg::Z_MAX < 8) ? 0 : (dzg_ldpc_pkg::Z_MAX + 7) / 8 - 1].first_q, u_v2c.g_group[0].first_q}),
    .e3_copy_first_iter    ({u_v2c.g_group[(dzg_ldpc_pkg::Z_MAX < 8) ? 0 : (dzg_ldpc_pkg::Z_MAX + 7) / 8 - 1].first_iter_q, u_v2c.g_group[0].first_iter_q}),
    .u1_index              (u_upd.u1_tag_q.index),
    .u1_bank               (u_upd.u1_tag_q.bank),
    .u1_copy_queue_sel     ('{u_upd.g_group[0].queue_sel_q, u_upd.g_group[(dzg_ldpc_pkg::Z_MAX < 16) ? 0 : (dzg_ldpc_pkg::Z_MAX + 15) / 16 - 1].queue_sel_q}),
    .u1_copy_index         ('{u_upd.g_group[0].index_q, u_upd.g_group[(dzg_ldpc_pkg::Z_MAX < 16) ? 0 : (dzg_ldpc_pkg::Z_MAX + 15) / 16 - 1].index_q}),
    .u1_copy_bank          ({u_upd.g_group[(dzg_ldpc_pkg::Z_MAX < 16) ? 0 : (dzg_ldpc_pkg::Z_MAX + 15) / 16 - 1].bank_q, u_upd.g_group[0].bank_q}),
    .fifo_copy_rd_en       ({u_upd.u_fifo.g_group[(dzg_ldpc_pkg::FIFO_W + 255) / 256 - 1].rd_en_q, u_upd.u_fifo.g_group[0].rd_en_q}),
    .fifo_copy_rd_addr     ('{u_upd.u_fifo.g_group[0].rd_addr_q, u_upd.u_fifo.g_group[(dzg_ldpc_pkg::FIFO_W + 255) / 256 - 1].rd_addr_q}),
    .fifo_copy_wr_addr     ('{u_upd.u_fifo.g_group[0].wr_addr_q, u_upd.u_fifo.g_group[(dzg_ldpc_pkg::FIFO_W + 255) / 256 - 1].wr_addr_q}),
    .fifo_copy_wr_en       ({u_upd.u_fifo.g_group[(dzg_ldpc_pkg::FIFO_W + 255) / 256 - 1].wr_en_q, u_upd.u_fifo.g_group[0].wr_en_q}),
    .push_copy_valid       ({u_upd.push_head_valid_q, u_upd.push_tag_valid_q, u_upd.push_ring_valid_q})
);
