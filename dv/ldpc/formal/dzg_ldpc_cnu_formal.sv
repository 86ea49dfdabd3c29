// =============================================================================
// dzg_ldpc_cnu_formal.sv : LDPC cnu harness with an abstract edge issue
// =============================================================================

module dzg_ldpc_cnu_formal
  import dzg_ldpc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // abstract ctrl at E0
    input logic                   free_issue,
    input logic                   free_layer_end,
    input logic                   free_layer_spec,
    input logic                   free_layer_first_iter,
    input logic                   free_layer_bank,
    input logic                   free_layer_wrap,
    input logic [      COL_W-1:0] free_col,
    input logic [    SHIFT_W-1:0] free_shift,
    input logic                   free_verdict,
    input logic                   free_verdict_drop,
    input ldpc_ctx_t              free_ctx         [2],
    input logic [     WORD_W-1:0] free_shift_data,
    // edge number whose write event is followed
    input logic [            7:0] free_watch
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int EDGE_CNT_W  = $clog2(EDGES_INFLIGHT + 1);
  localparam int LAYER_CNT_W = $clog2(LAYERS_INFLIGHT + 1);
  localparam int FIFO_CNT_W  = FIFO_PTR_W + 1;
  localparam int AVAIL_W     = $clog2(LAYERS_INFLIGHT + 1);

  // Layout of a V2C FIFO tag entry
  typedef struct packed {
    logic               bank;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic [EDGE_W-1:0]  index;
    logic               last;
    logic               spec;
  } fifo_tag_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         ctrl_cnu_early_valid;
  ldpc_edge_t                   ctrl_cnu_early_edge;
  logic                         ctrl_cnu_valid;
  ldpc_edge_t                   ctrl_cnu_edge;
  ldpc_ctx_t                    ctrl_cnu_ctx          [2];
  logic                         ctrl_cnu_verdict_valid;
  logic                         ctrl_cnu_verdict_drop;
  logic                         shift_cnu_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         cnu_appmem_wr_valid;
  logic                         cnu_appmem_wr_bank;
  logic           [  COL_W-1:0] cnu_appmem_wr_col;
  logic           [ WORD_W-1:0] cnu_appmem_wr_data;
  ldpc_layer_evt_t              cnu_ctrl_layer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         cnu_ctrl_write_valid;
  ldpc_write_evt_t              cnu_ctrl_write;
  logic                         cnu_ctrl_layer_valid;

  dzg_ldpc_cnu u_cnu (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .shift_cnu_valid       (shift_cnu_valid),
      .shift_cnu_data        (free_shift_data),
      .ctrl_cnu_early_valid  (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge   (ctrl_cnu_early_edge),
      .ctrl_cnu_valid        (ctrl_cnu_valid),
      .ctrl_cnu_edge         (ctrl_cnu_edge),
      .ctrl_cnu_ctx          (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid(ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop (ctrl_cnu_verdict_drop),
      .cnu_appmem_wr_valid   (cnu_appmem_wr_valid),
      .cnu_appmem_wr_bank    (cnu_appmem_wr_bank),
      .cnu_appmem_wr_col     (cnu_appmem_wr_col),
      .cnu_appmem_wr_data    (cnu_appmem_wr_data),
      .cnu_ctrl_write_valid  (cnu_ctrl_write_valid),
      .cnu_ctrl_write        (cnu_ctrl_write),
      .cnu_ctrl_layer_valid  (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer        (cnu_ctrl_layer)
  );

  // ===========================================================================
  // Reset and constant job context
  // ===========================================================================

  logic      formal_first = 1'b1;
  ldpc_ctx_t ctx_q        [2];

  always_ff @(posedge clk) begin
    formal_first <= 1'b0;
    if (formal_first) ctx_q <= free_ctx;
  end

  assign ctrl_cnu_ctx = free_ctx;

  // ===========================================================================
  // Abstract issue at E0
  // ===========================================================================

  // Edges follow the limits of ctrl: at most EDGES_INFLIGHT issued and not
  // written, and a layer's last edge only while fewer than LAYERS_INFLIGHT
  // layers wait for their writes. Layers have 3 to DEG_MAX edges.
  logic [ EDGE_CNT_W-1:0] edges_inflight_q;
  logic [LAYER_CNT_W-1:0] layers_inflight_q;
  logic [     EDGE_W-1:0] index_q;
  logic [    LAYER_W-1:0] layer_q;
  logic                   layer_bank_q;
  logic                   layer_spec_q;
  logic                   layer_first_iter_q;
  logic                   spec_waiting_q;
  logic                   issue;
  logic                   issue_last;
  logic                   layer_bank;
  logic                   layer_spec;
  logic                   layer_first_iter;
  ldpc_edge_t             edge_e0;

  assign issue      = free_issue && rst_n;
  assign issue_last = free_layer_end && (index_q >= EDGE_W'(2));

  always_comb begin
    layer_bank       = (index_q == '0) ? free_layer_bank : layer_bank_q;
    layer_spec       = (index_q == '0) ? free_layer_spec : layer_spec_q;
    layer_first_iter = (index_q == '0) ? free_layer_first_iter : layer_first_iter_q;

    edge_e0            = '0;
    edge_e0.bank       = layer_bank;
    edge_e0.layer      = layer_q;
    edge_e0.index      = index_q;
    edge_e0.col        = free_col;
    edge_e0.shift      = free_shift;
    edge_e0.first      = index_q == '0;
    edge_e0.last       = issue_last;
    edge_e0.first_iter = layer_first_iter;
    edge_e0.spec       = layer_spec;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_inflight_q   <= '0;
      layers_inflight_q  <= '0;
      index_q            <= '0;
      layer_q            <= '0;
      layer_bank_q       <= 1'b0;
      layer_spec_q       <= 1'b0;
      layer_first_iter_q <= 1'b0;
    end else begin
      edges_inflight_q  <= edges_inflight_q + EDGE_CNT_W'(issue)
                           - EDGE_CNT_W'(cnu_ctrl_write_valid);
      layers_inflight_q <= layers_inflight_q + LAYER_CNT_W'(issue && issue_last)
                           - LAYER_CNT_W'(cnu_ctrl_layer_valid);
      if (issue) begin
        layer_bank_q       <= layer_bank;
        layer_spec_q       <= layer_spec;
        layer_first_iter_q <= layer_first_iter;
        if (issue_last) begin
          index_q <= '0;
          if ((layer_q == LAYER_W'(LAYERS_MAX - 1))
              || (free_layer_wrap && (layer_q >= LAYER_W'(M_MIN - 1)))) begin
            layer_q <= '0;
          end else begin
            layer_q <= layer_q + 1'b1;
          end
        end else begin
          index_q <= index_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // E1 and E2
  // ===========================================================================

  logic       valid_e1_q;
  ldpc_edge_t edge_e1_q;
  logic       valid_e3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1_q     <= 1'b0;
      ctrl_cnu_valid <= 1'b0;
      valid_e3_q     <= 1'b0;
      edge_e1_q      <= '0;
      ctrl_cnu_edge  <= '0;
    end else begin
      valid_e1_q     <= issue;
      ctrl_cnu_valid <= valid_e1_q;
      valid_e3_q     <= ctrl_cnu_valid;
      if (issue) edge_e1_q <= edge_e0;
      if (valid_e1_q) ctrl_cnu_edge <= edge_e1_q;
    end
  end

  assign ctrl_cnu_early_valid = valid_e1_q;
  assign ctrl_cnu_early_edge  = edge_e1_q;
  assign shift_cnu_valid      = valid_e3_q;

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // One pulse per speculative layer, at the earliest when its last edge has
  // left E2. The next speculative layer is issued after that pulse, and its
  // own pulse follows the layer event of the one before, because that event
  // is part of the verdict it carries.
  logic       spec_issued_q;
  logic       spec_past_e2_q;
  logic [7:0] layers_issued_q;
  logic [7:0] layer_events_q;
  logic [7:0] spec_number_q;
  logic [7:0] spec_before_q;
  logic       spec_live_q;
  logic       spec_before_live_q;
  logic       spec_start;
  logic       spec_event;
  logic       spec_before_event;
  logic       spec_before_done;

  // A speculative layer is live from its first edge to its layer event.
  // Layer events come in issue order, so a live layer's number is matched
  // exactly once by the event count.
  assign spec_start        = issue && layer_spec && (index_q == '0);
  assign spec_event        = cnu_ctrl_layer_valid && spec_live_q
                             && (layer_events_q == spec_number_q);
  assign spec_before_event = cnu_ctrl_layer_valid && spec_before_live_q
                             && (layer_events_q == spec_before_q);
  assign spec_before_done  = !spec_before_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_issued_q    <= '0;
      layer_events_q     <= '0;
      spec_number_q      <= '0;
      spec_before_q      <= '0;
      spec_live_q        <= 1'b0;
      spec_before_live_q <= 1'b0;
    end else begin
      if (issue && issue_last) layers_issued_q <= layers_issued_q + 1'b1;
      if (cnu_ctrl_layer_valid) layer_events_q <= layer_events_q + 1'b1;
      if (spec_start) begin
        spec_number_q      <= layers_issued_q;
        spec_before_q      <= spec_number_q;
        spec_live_q        <= 1'b1;
        spec_before_live_q <= spec_live_q && !spec_event;
      end else begin
        if (spec_event) spec_live_q <= 1'b0;
        if (spec_before_event) spec_before_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_issued_q  <= 1'b0;
      spec_past_e2_q <= 1'b0;
    end else begin
      if (spec_start) spec_issued_q <= 1'b1;
      else if (ctrl_cnu_verdict_valid) spec_issued_q <= 1'b0;
      if (ctrl_cnu_valid && ctrl_cnu_edge.spec && ctrl_cnu_edge.last) spec_past_e2_q <= 1'b1;
      else if (ctrl_cnu_verdict_valid) spec_past_e2_q <= 1'b0;
    end
  end

  assign spec_waiting_q         = spec_issued_q;
  assign ctrl_cnu_verdict_valid = free_verdict && spec_past_e2_q && spec_before_done;
  assign ctrl_cnu_verdict_drop  = free_verdict_drop;

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic                   fifo_push;
  logic                   fifo_pop;
  logic                   layer_formed;
  logic                   queue_pop;
  logic                   u1_valid;
  logic [    AVAIL_W-1:0] avail;
  logic [ FIFO_CNT_W-1:0] fifo_count_q;
  logic [LAYER_CNT_W:0]   queue_count_q;
  logic [LAYER_CNT_W:0]   records_ahead_q;

  assign fifo_push    = u_cnu.v2c_upd_push_valid_e3;
  assign fifo_pop     = u_cnu.u_upd.issue_u0;
  assign layer_formed = u_cnu.v2c_all_layer_valid_e4;
  assign queue_pop    = u_cnu.u_upd.queue_pop;
  assign u1_valid     = u_cnu.u_upd.u1_valid_q;
  assign avail        = u_cnu.u_upd.avail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q    <= '0;
      queue_count_q   <= '0;
      records_ahead_q <= '0;
    end else begin
      fifo_count_q    <= fifo_count_q + FIFO_CNT_W'(fifo_push) - FIFO_CNT_W'(fifo_pop);
      queue_count_q   <= queue_count_q + (LAYER_CNT_W + 1)'(layer_formed)
                         - (LAYER_CNT_W + 1)'(queue_pop);
      records_ahead_q <= records_ahead_q + (LAYER_CNT_W + 1)'(layer_formed)
                         - (LAYER_CNT_W + 1)'(cnu_ctrl_layer_valid);
    end
  end

  // ===========================================================================
  // One edge followed from E2 to its write event
  // ===========================================================================

  logic [7:0] watch_q;
  logic [7:0] e2_count_q;
  logic [7:0] write_count_q;
  logic       watch_seen_q;
  logic       watch_bank_q;
  logic [COL_W-1:0] watch_col_q;
  logic [SHIFT_W-1:0] watch_shift_q;
  logic       watch_last_q;
  logic       watch_spec_q;

  always_ff @(posedge clk) begin
    if (formal_first) watch_q <= free_watch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_count_q    <= '0;
      write_count_q <= '0;
      watch_seen_q  <= 1'b0;
      watch_bank_q  <= 1'b0;
      watch_col_q   <= '0;
      watch_shift_q <= '0;
      watch_last_q  <= 1'b0;
      watch_spec_q  <= 1'b0;
    end else begin
      if (ctrl_cnu_valid) e2_count_q <= e2_count_q + 1'b1;
      if (cnu_ctrl_write_valid) write_count_q <= write_count_q + 1'b1;
      if (ctrl_cnu_valid && (e2_count_q == free_watch) && !watch_seen_q) begin
        watch_seen_q  <= 1'b1;
        watch_bank_q  <= ctrl_cnu_edge.bank;
        watch_col_q   <= ctrl_cnu_edge.col;
        watch_shift_q <= ctrl_cnu_edge.shift;
        watch_last_q  <= ctrl_cnu_edge.last;
        watch_spec_q  <= ctrl_cnu_edge.spec;
      end
    end
  end

  // Stage of the followed edge after E2
  logic                  watch_capture;
  logic                  watch_e3_q;
  logic                  watch_fifo_q;
  logic                  watch_u1_q;
  logic                  watch_u2_q;
  logic                  watch_done_q;
  logic                  watch_issue;
  logic [FIFO_PTR_W-1:0] watch_row_q;

  assign watch_capture = ctrl_cnu_valid && (e2_count_q == free_watch) && !watch_seen_q;
  assign watch_issue   = watch_fifo_q && fifo_pop && (u_cnu.u_upd.pop_ptr_q == watch_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_e3_q   <= 1'b0;
      watch_fifo_q <= 1'b0;
      watch_u1_q   <= 1'b0;
      watch_u2_q   <= 1'b0;
      watch_done_q <= 1'b0;
      watch_row_q  <= '0;
    end else begin
      watch_e3_q <= watch_capture;
      if (watch_e3_q) begin
        watch_fifo_q <= 1'b1;
        watch_row_q  <= u_cnu.u_upd.push_ptr_q;
      end else if (watch_issue) begin
        watch_fifo_q <= 1'b0;
      end
      watch_u1_q <= watch_issue;
      watch_u2_q <= watch_u1_q;
      if (watch_u2_q) watch_done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic fifo_overflow_ok;
  logic fifo_underflow_ok;
  logic fifo_pointers_ok;
  logic fifo_within_ok;
  logic queue_bound_ok;
  logic queue_filled_ok;
  logic avail_bound_ok;
  logic write_after_record_ok;
  logic wr_with_event_ok;
  logic layer_with_write_ok;
  logic verdict_single_ok;
  logic write_order_ok;
  logic write_known_ok;
  logic wb_room_ok;
  logic read_not_pending_ok;

  always_comb begin
    fifo_overflow_ok      = !(fifo_push && (32'(fifo_count_q) >= FIFO_DEPTH));
    fifo_underflow_ok     = !(fifo_pop && (fifo_count_q == '0));
    fifo_pointers_ok      = u_cnu.u_upd.push_ptr_q - u_cnu.u_upd.pop_ptr_q
                            == FIFO_PTR_W'(fifo_count_q);
    fifo_within_ok        = 32'(fifo_count_q) <= 32'(edges_inflight_q);
    queue_bound_ok        = !(layer_formed
                              && (32'(queue_count_q) - 32'(queue_pop) >= LAYERS_INFLIGHT));
    queue_filled_ok       = !(u1_valid && (queue_count_q == '0));
    avail_bound_ok        = (avail <= AVAIL_W'(LAYERS_INFLIGHT))
                            && !(layer_formed && (avail == AVAIL_W'(LAYERS_INFLIGHT)));
    write_after_record_ok = !(cnu_ctrl_write_valid && (records_ahead_q == '0));
    wr_with_event_ok      = !(cnu_appmem_wr_valid && !cnu_ctrl_write_valid);
    layer_with_write_ok   = !(cnu_ctrl_layer_valid && !cnu_ctrl_write_valid);
    verdict_single_ok     = !(ctrl_cnu_verdict_valid && u_cnu.u_upd.verdict_have_q);
    write_known_ok        = !(cnu_ctrl_write_valid && (write_count_q == e2_count_q));
    write_order_ok        = !(cnu_ctrl_write_valid && (write_count_q == watch_q) && !watch_done_q
                              && !(watch_seen_q && (cnu_ctrl_write.bank == watch_bank_q)
                                   && (cnu_ctrl_write.col == watch_col_q)
                                   && (cnu_ctrl_write.shift == watch_shift_q)
                                   && (cnu_ctrl_layer_valid == watch_last_q)
                                   && (!cnu_ctrl_write.dropped || watch_spec_q)));
    wb_room_ok            = !(u_cnu.u_rec.wb_load && u_cnu.u_rec.wb_valid_q
                              && !u_cnu.u_rec.wb_write && !u_cnu.u_rec.wb_cancel);
    read_not_pending_ok   = !(u_cnu.u_rec.rd_req && u_cnu.u_rec.wb_valid_q
                              && (u_cnu.u_rec.rd_row == u_cnu.u_rec.wb_row_q));
  end

  // ===========================================================================
  // Induction helpers
  // ===========================================================================

  // Edges and layers are counted stage by stage from E1 to U2. The FIFO rows
  // of the last edges between push and issue are kept here, oldest first, so
  // that the tag of every row in the window can be stated on its own.
  logic [FIFO_PTR_W-1:0] last_row_q   [LAYERS_INFLIGHT];
  logic [   AVAIL_W-1:0] last_count_q;
  logic                  push_last;
  logic                  pop_last;
  logic                  head_marked;

  assign head_marked = (last_count_q != '0) && (u_cnu.u_upd.pop_ptr_q == last_row_q[0]);
  assign push_last   = fifo_push && u_cnu.u_v2c.e3_edge_q.last;
  assign pop_last    = fifo_pop && head_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
      for (int k = 0; k < LAYERS_INFLIGHT; k++) last_row_q[k] <= '0;
    end else begin
      last_count_q <= last_count_q + AVAIL_W'(push_last) - AVAIL_W'(pop_last);
      for (int k = 0; k < LAYERS_INFLIGHT; k++) begin
        if (push_last && (32'(last_count_q) - 32'(pop_last) == k)) begin
          last_row_q[k] <= u_cnu.u_upd.push_ptr_q;
        end else if (pop_last && (k + 1 < LAYERS_INFLIGHT)) begin
          last_row_q[k] <= last_row_q[k+1];
        end
      end
    end
  end

  logic                  stage_last_e1;
  logic                  stage_last_e2;
  logic                  stage_last_e3;
  logic                  u1_last;
  logic [FIFO_CNT_W-1:0] fill;
  logic                  last_rows_ok;
  logic                  last_tags_ok;
  logic                  e3_copies_ok;
  logic                  u1_copies_ok;
  logic                  fifo_copies_ok;
  int                    edges_staged;
  int                    layers_staged;

  function automatic logic [FIFO_PTR_W-1:0] fifo_age(input logic [FIFO_PTR_W-1:0] row);
    return row - u_cnu.u_upd.pop_ptr_q;
  endfunction

  always_comb begin
    stage_last_e1 = valid_e1_q && edge_e1_q.last;
    stage_last_e2 = ctrl_cnu_valid && ctrl_cnu_edge.last;
    stage_last_e3 = u_cnu.u_v2c.e3_valid_q && u_cnu.u_v2c.e3_edge_q.last;
    u1_last       = u1_valid && u_cnu.u_upd.u1_tag_q.last;
    fill          = u_cnu.u_upd.fill_q;

    edges_staged  = 32'(valid_e1_q) + 32'(ctrl_cnu_valid) + 32'(u_cnu.u_v2c.e3_valid_q)
                    + 32'(fill) + 32'(u1_valid) + 32'(cnu_ctrl_write_valid);
    layers_staged = 32'(stage_last_e1) + 32'(stage_last_e2) + 32'(stage_last_e3)
                    + 32'(layer_formed) + 32'(queue_count_q) + 32'(cnu_ctrl_layer_valid);

    // marked rows lie in the window, in push order
    last_rows_ok = 1'b1;
    for (int k = 0; k < LAYERS_INFLIGHT; k++) begin
      if (k < 32'(last_count_q)) begin
        last_rows_ok = last_rows_ok && (FIFO_CNT_W'(fifo_age(last_row_q[k])) < fill);
      end
      if (k + 1 < 32'(last_count_q)) begin
        last_rows_ok = last_rows_ok
                       && (fifo_age(last_row_q[k]) < fifo_age(last_row_q[k+1]));
      end
    end

    // a row in the window holds a last edge exactly when it is marked
    last_tags_ok = 1'b1;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      logic marked;
      marked = 1'b0;
      for (int k = 0; k < LAYERS_INFLIGHT; k++) begin
        marked = marked || ((k < 32'(last_count_q)) && (last_row_q[k] == FIFO_PTR_W'(entry)));
      end
      if (FIFO_CNT_W'(fifo_age(FIFO_PTR_W'(entry))) < fill) begin
        last_tags_ok = last_tags_ok && (u_cnu.u_upd.tag_q[entry].last == marked);
      end
    end

    // copies of the E3 tag, the U1 tag and the FIFO pointers
    e3_copies_ok = (u_cnu.u_v2c.g_group[0].valid_q == u_cnu.u_v2c.e3_valid_q)
                   && (!u_cnu.u_v2c.e3_valid_q
                       || ((u_cnu.u_v2c.g_group[0].index_q == u_cnu.u_v2c.e3_edge_q.index)
                           && (u_cnu.u_v2c.g_group[0].onehot_q
                               == DEG_MAX'(1) << u_cnu.u_v2c.e3_edge_q.index)
                           && (u_cnu.u_v2c.g_group[0].first_q == u_cnu.u_v2c.e3_edge_q.first)
                           && (u_cnu.u_v2c.g_group[0].first_iter_q
                               == u_cnu.u_v2c.e3_edge_q.first_iter)));
    u1_copies_ok = (u_cnu.u_upd.g_group[0].queue_sel_q
                    == LAYERS_INFLIGHT'(1) << u_cnu.u_upd.queue_rd_q)
                   && (!u1_valid
                       || ((u_cnu.u_upd.g_group[0].index_q == u_cnu.u_upd.u1_tag_q.index)
                           && (u_cnu.u_upd.g_group[0].bank_q == u_cnu.u_upd.u1_tag_q.bank)
                           && (!u_cnu.u_upd.u1_drop_q || u_cnu.u_upd.u1_tag_q.spec)));
    fifo_copies_ok = (u_cnu.u_upd.u_fifo.g_group[0].rd_en_q == (fill != '0))
                     && (u_cnu.u_upd.u_fifo.g_group[0].rd_addr_q == u_cnu.u_upd.pop_ptr_q)
                     && (u_cnu.u_upd.u_fifo.g_group[0].wr_addr_q == u_cnu.u_upd.push_ptr_q);
  end

  always_comb begin
    if (rst_n) begin
      f_edges_bound : assert (32'(edges_inflight_q) <= EDGES_INFLIGHT);
      f_layers_bound : assert (32'(layers_inflight_q) <= LAYERS_INFLIGHT);
      f_edges_staged : assert (edges_staged == 32'(edges_inflight_q));
      f_layers_staged : assert (layers_staged == 32'(layers_inflight_q));
      f_fill_count : assert (fill == fifo_count_q);
      f_push_onehot : assert (u_cnu.u_upd.push_onehot_q == FIFO_DEPTH'(1) << u_cnu.u_upd.push_ptr_q);
      f_pop_onehot : assert (u_cnu.u_upd.pop_onehot_q == FIFO_DEPTH'(1) << u_cnu.u_upd.pop_ptr_q);
      f_head_copy : assert ((fill == '0)
                            || (u_cnu.u_upd.head_q == u_cnu.u_upd.tag_q[u_cnu.u_upd.pop_ptr_q]));
      f_last_count : assert (32'(last_count_q) == 32'(avail) + 32'(layer_formed));
      f_last_rows : assert (last_rows_ok);
      f_last_tags : assert (last_tags_ok);
      f_queue_avail : assert (32'(queue_count_q) == 32'(avail) + 32'(u1_last));
      f_queue_pointers : assert ((32'(u_cnu.u_upd.queue_rd_q) < LAYERS_INFLIGHT)
                                 && (32'(u_cnu.u_upd.queue_wr_q)
                                     == (32'(u_cnu.u_upd.queue_rd_q) + 32'(queue_count_q))
                                        % LAYERS_INFLIGHT));
      f_u1_has_record : assert (!(u1_valid && !u1_last && (avail == '0)));
      f_u2_has_record : assert (!(cnu_ctrl_write_valid && !cnu_ctrl_layer_valid
                                  && (queue_count_q == '0)));
      f_records_ahead : assert (32'(records_ahead_q) == 32'(queue_count_q)
                                + 32'(cnu_ctrl_layer_valid));
      f_e3_copies : assert (e3_copies_ok);
      f_u1_copies : assert (u1_copies_ok);
      f_fifo_copies : assert (fifo_copies_ok);
    end
  end

  // Followed edge, one stage at a time
  logic [7:0] after_e2;
  logic [7:0] watch_ahead;
  logic       watch_stage_ok;
  logic       watch_e3_ok;
  logic       watch_fifo_ok;
  logic       watch_u1_ok;
  logic       watch_u2_ok;

  function automatic logic watch_fields(input logic bank, input logic [COL_W-1:0] col,
                                        input logic [SHIFT_W-1:0] shift, input logic last,
                                        input logic spec);
    return (bank == watch_bank_q) && (col == watch_col_q) && (shift == watch_shift_q)
           && (last == watch_last_q) && (spec == watch_spec_q);
  endfunction

  always_comb begin
    logic [FIFO_PTR_W-1:0] row_age;
    fifo_tag_t             row_tag;

    after_e2    = 8'(u_cnu.u_v2c.e3_valid_q) + 8'(fill) + 8'(u1_valid) + 8'(cnu_ctrl_write_valid);
    watch_ahead = watch_q - write_count_q;
    row_age     = fifo_age(watch_row_q);
    row_tag     = u_cnu.u_upd.tag_q[watch_row_q];

    watch_stage_ok = (32'(watch_e3_q) + 32'(watch_fifo_q) + 32'(watch_u1_q) + 32'(watch_u2_q)
                      + 32'(watch_done_q) == 32'(watch_seen_q));
    watch_e3_ok    = !watch_e3_q
                     || (u_cnu.u_v2c.e3_valid_q
                         && watch_fields(u_cnu.u_v2c.e3_edge_q.bank, u_cnu.u_v2c.e3_edge_q.col,
                                         u_cnu.u_v2c.e3_edge_q.shift, u_cnu.u_v2c.e3_edge_q.last,
                                         u_cnu.u_v2c.e3_edge_q.spec)
                         && (watch_ahead == 8'(fill) + 8'(u1_valid) + 8'(cnu_ctrl_write_valid)));
    watch_fifo_ok  = !watch_fifo_q
                     || ((FIFO_CNT_W'(row_age) < fill)
                         && watch_fields(row_tag.bank, row_tag.col, row_tag.shift, row_tag.last,
                                         row_tag.spec)
                         && (watch_ahead == 8'(row_age) + 8'(u1_valid)
                                            + 8'(cnu_ctrl_write_valid)));
    watch_u1_ok    = !watch_u1_q
                     || (u1_valid
                         && watch_fields(u_cnu.u_upd.u1_tag_q.bank, u_cnu.u_upd.u1_tag_q.col,
                                         u_cnu.u_upd.u1_tag_q.shift, u_cnu.u_upd.u1_tag_q.last,
                                         u_cnu.u_upd.u1_tag_q.spec)
                         && (watch_ahead == 8'(cnu_ctrl_write_valid)));
    watch_u2_ok    = !watch_u2_q
                     || (cnu_ctrl_write_valid
                         && watch_fields(cnu_ctrl_write.bank, cnu_ctrl_write.col,
                                         cnu_ctrl_write.shift, cnu_ctrl_layer_valid, watch_spec_q)
                         && (!cnu_ctrl_write.dropped || watch_spec_q)
                         && (watch_ahead == '0));
  end

  always_comb begin
    if (rst_n) begin
      f_after_e2 : assert (8'(e2_count_q - write_count_q) == after_e2);
      f_watch_before : assert (watch_seen_q
                               || ((e2_count_q <= watch_q) && (after_e2 <= e2_count_q)));
      f_watch_stage : assert (watch_stage_ok);
      f_watch_e3 : assert (watch_e3_ok);
      f_watch_fifo : assert (watch_fifo_ok);
      f_watch_u1 : assert (watch_u1_ok);
      f_watch_u2 : assert (watch_u2_ok);
    end
  end

  // Speculative layers, by layer number. Numbers count from the first layer
  // after reset and are compared in eight bits, relative to the layer events.
  logic [7:0] u0_layers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u0_layers_q <= '0;
    end else if (pop_last) begin
      u0_layers_q <= u0_layers_q + 1'b1;
    end
  end

  function automatic logic spec_of(input logic [7:0] layer);
    return (spec_live_q && (layer == spec_number_q))
           || (spec_before_live_q && (layer == spec_before_q));
  endfunction

  function automatic logic [7:0] since_events(input logic [7:0] layer);
    return layer - layer_events_q;
  endfunction

  logic [7:0] e1_layer;
  logic [7:0] e2_layer;
  logic [7:0] e3_layer;
  logic [7:0] u1_layer;
  logic [7:0] past_e2;
  logic       spec_stages_ok;
  logic       young_any;
  logic       young_last;
  logic [EDGE_W-1:0] young_index;
  logic       issue_open_ok;
  logic       spec_fifo_ok;
  logic       window_spec    [LAYERS_INFLIGHT+1];
  logic       spec_order_ok;
  logic       fifo_tail_last;
  logic       verdict_owner_ok;

  always_comb begin
    e1_layer = layers_issued_q - 8'(stage_last_e1);
    e2_layer = e1_layer - 8'(stage_last_e2);
    e3_layer = e2_layer - 8'(stage_last_e3);
    u1_layer = u0_layers_q - 8'(u1_last);
    past_e2  = since_events(u0_layers_q) + 8'(last_count_q) + 8'(stage_last_e3);

    spec_stages_ok = (!valid_e1_q || (edge_e1_q.spec == spec_of(e1_layer)))
                     && (!ctrl_cnu_valid || (ctrl_cnu_edge.spec == spec_of(e2_layer)))
                     && (!u_cnu.u_v2c.e3_valid_q
                         || (u_cnu.u_v2c.e3_edge_q.spec == spec_of(e3_layer)))
                     && (!layer_formed
                         || (u_cnu.u_v2c.e4_spec_q
                             == spec_of(u0_layers_q + 8'(last_count_q) - 8'd1)))
                     && (!u1_valid || (u_cnu.u_upd.u1_tag_q.spec == spec_of(u1_layer)))
                     && ((index_q == '0) ? !(spec_live_q && (spec_number_q == layers_issued_q))
                                         : (layer_spec_q == spec_of(layers_issued_q)));

    // the layer being issued has edges in flight exactly when it has started
    young_any   = 1'b1;
    young_last  = 1'b0;
    young_index = '0;
    if (valid_e1_q) begin
      young_last  = edge_e1_q.last;
      young_index = edge_e1_q.index;
    end else if (ctrl_cnu_valid) begin
      young_last  = ctrl_cnu_edge.last;
      young_index = ctrl_cnu_edge.index;
    end else if (u_cnu.u_v2c.e3_valid_q) begin
      young_last  = u_cnu.u_v2c.e3_edge_q.last;
      young_index = u_cnu.u_v2c.e3_edge_q.index;
    end else if (fill != '0) begin
      young_last  = u_cnu.u_upd.tag_q[u_cnu.u_upd.push_ptr_q-FIFO_PTR_W'(1)].last;
      young_index = u_cnu.u_upd.tag_q[u_cnu.u_upd.push_ptr_q-FIFO_PTR_W'(1)].index;
    end else begin
      young_any = 1'b0;
    end
    issue_open_ok = (32'(index_q) < DEG_MAX)
                    && ((index_q == '0) ? (!young_any || young_last)
                                        : (young_any && !young_last
                                           && (index_q == young_index + 1'b1)));

    // rows after the k-th marked row belong to layer u0_layers_q + k + 1
    for (int k = 0; k <= LAYERS_INFLIGHT; k++) window_spec[k] = spec_of(u0_layers_q + 8'(k));
    spec_fifo_ok = 1'b1;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      logic [FIFO_PTR_W-1:0] age;
      logic [   AVAIL_W-1:0] marks;
      age    = fifo_age(FIFO_PTR_W'(entry));
      marks  = '0;
      for (int k = 0; k < LAYERS_INFLIGHT; k++) begin
        if ((k < 32'(last_count_q)) && (fifo_age(last_row_q[k]) < age)) marks += AVAIL_W'(1);
      end
      if (FIFO_CNT_W'(age) < fill) begin
        spec_fifo_ok = spec_fifo_ok && (u_cnu.u_upd.tag_q[entry].spec == window_spec[marks]);
      end
    end

    fifo_tail_last = u_cnu.u_upd.tag_q[u_cnu.u_upd.push_ptr_q-FIFO_PTR_W'(1)].last;
    spec_order_ok = (!spec_live_q
                     || (since_events(spec_number_q) <= since_events(layers_issued_q)))
                    && (!spec_before_live_q
                        || (spec_live_q
                            && (since_events(spec_before_q) < since_events(spec_number_q))))
                    && (!spec_issued_q
                        || (spec_live_q
                            && (since_events(spec_number_q) >= since_events(u0_layers_q))
                            && !(u1_valid && (u1_layer == spec_number_q))))
                    && (spec_past_e2_q
                        == (spec_issued_q && (since_events(spec_number_q) < past_e2)))
                    && (!spec_issued_q
                        || ((!ctrl_cnu_valid || ctrl_cnu_edge.first
                             || (since_events(e2_layer) <= since_events(spec_number_q)))
                            && (!u_cnu.u_v2c.e3_valid_q
                                || (since_events(e3_layer) <= since_events(spec_number_q)))
                            && ((fill == '0)
                                || (since_events(u0_layers_q + 8'(last_count_q)
                                                 - 8'(fifo_tail_last))
                                    <= since_events(spec_number_q)))))
                    && (spec_issued_q || !spec_live_q
                        || (since_events(spec_number_q) < past_e2))
                    && (!spec_before_live_q
                        || (spec_issued_q && (since_events(spec_before_q) < past_e2)));

    // a verdict is kept exactly while its layer's last edge is ahead of U0
    verdict_owner_ok = u_cnu.u_upd.verdict_have_q
                       == (spec_issued_q
                           ? (spec_before_live_q
                              && (since_events(spec_before_q) >= since_events(u0_layers_q)))
                           : (spec_live_q
                              && (since_events(spec_number_q) >= since_events(u0_layers_q))));
  end

  always_comb begin
    if (rst_n) begin
      f_spec_layers_ahead : assert (8'(layers_issued_q - u0_layers_q)
                                    == 8'(stage_last_e1) + 8'(stage_last_e2)
                                       + 8'(stage_last_e3) + 8'(last_count_q));
      f_spec_layers_done : assert (8'(u0_layers_q - layer_events_q)
                                   == 8'(u1_last) + 8'(cnu_ctrl_layer_valid));
      f_issue_open : assert (issue_open_ok);
      f_spec_stages : assert (spec_stages_ok);
      f_spec_fifo : assert (spec_fifo_ok);
      f_spec_order : assert (spec_order_ok);
      f_verdict_owner : assert (verdict_owner_ok);
    end
  end

  // Record write buffer. Last edges are at least three stages apart, a held
  // record has nothing behind it past E2, and a record that waits only for
  // the port was loaded too late for another load to follow at once.
  logic stage_first_e2;
  logic stage_first_e3;
  logic layer_gaps_ok;
  logic edge_chain_ok;
  logic wb_hold_ok;
  logic wb_wait_ok;

  always_comb begin
    stage_first_e2 = ctrl_cnu_valid && ctrl_cnu_edge.first;
    stage_first_e3 = u_cnu.u_v2c.e3_valid_q && u_cnu.u_v2c.e3_edge_q.first;

    // each edge from E1 to E3 follows the next valid edge ahead of it
    edge_chain_ok = 1'b1;
    for (int stage = 0; stage < 3; stage++) begin
      logic       young_valid;
      ldpc_edge_t young;
      logic       ahead_valid;
      logic       ahead_first;
      logic       ahead_last;
      logic [EDGE_W-1:0] ahead_index;
      young_valid = (stage == 0) ? valid_e1_q
                  : (stage == 1) ? ctrl_cnu_valid : u_cnu.u_v2c.e3_valid_q;
      young       = (stage == 0) ? edge_e1_q
                  : (stage == 1) ? ctrl_cnu_edge : u_cnu.u_v2c.e3_edge_q;
      ahead_valid = 1'b0;
      ahead_first = 1'b0;
      ahead_last  = 1'b0;
      ahead_index = '0;
      if ((stage < 1) && ctrl_cnu_valid) begin
        ahead_valid = 1'b1;
        ahead_first = ctrl_cnu_edge.first;
        ahead_last  = ctrl_cnu_edge.last;
        ahead_index = ctrl_cnu_edge.index;
      end else if ((stage < 2) && u_cnu.u_v2c.e3_valid_q) begin
        ahead_valid = 1'b1;
        ahead_first = u_cnu.u_v2c.e3_edge_q.first;
        ahead_last  = u_cnu.u_v2c.e3_edge_q.last;
        ahead_index = u_cnu.u_v2c.e3_edge_q.index;
      end else if (fill != '0) begin
        fifo_tag_t tail;
        tail        = u_cnu.u_upd.tag_q[u_cnu.u_upd.push_ptr_q-FIFO_PTR_W'(1)];
        ahead_valid = 1'b1;
        ahead_first = tail.index == '0;
        ahead_last  = tail.last;
        ahead_index = tail.index;
      end
      if (young_valid) begin
        edge_chain_ok = edge_chain_ok && (young.first == (young.index == '0))
                        && (!young.last || (young.index >= EDGE_W'(2)))
                        && (!ahead_valid || (young.first == ahead_last))
                        && (!ahead_valid || young.first || (young.index == ahead_index + 1'b1));
      end
    end

    layer_gaps_ok = !(stage_last_e1 && stage_last_e2) && !(stage_last_e1 && stage_last_e3)
                    && !(stage_last_e2 && stage_last_e3) && !(stage_last_e2 && layer_formed)
                    && !(stage_last_e3 && layer_formed) && !(stage_first_e2 && stage_first_e3)
                    && !(stage_first_e2 && stage_last_e2) && !(stage_first_e3 && stage_last_e3)
                    && !(stage_first_e2 && u_cnu.u_v2c.e3_valid_q && !stage_last_e3)
                    && (u_cnu.u_rec.rd_req
                        == (stage_first_e2 && !ctrl_cnu_edge.first_iter));

    wb_hold_ok = !u_cnu.u_rec.wb_hold_q
                 || (u_cnu.u_rec.wb_valid_q && spec_issued_q && spec_past_e2_q
                     && !u_cnu.u_upd.verdict_have_q && !u_cnu.u_v2c.e3_valid_q && !layer_formed
                     && (!ctrl_cnu_valid || ctrl_cnu_edge.first));

    wb_wait_ok = !(u_cnu.u_rec.wb_valid_q && !u_cnu.u_rec.wb_hold_q)
                 || (!layer_formed && !stage_last_e3);
  end

  always_comb begin
    if (rst_n) begin
      f_wb_edge_chain : assert (edge_chain_ok);
      f_wb_layer_gaps : assert (layer_gaps_ok);
      f_wb_hold : assert (wb_hold_ok);
      f_wb_wait : assert (wb_wait_ok);
    end
  end

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic ctx_ok;

  always_comb begin
    ctx_ok = 1'b1;
    for (int b = 0; b < 2; b++) begin
      ctx_ok = ctx_ok && (free_ctx[b].z >= Z_W'(2)) && (32'(free_ctx[b].z) <= Z_MAX)
               && (free_ctx[b].alpha != '0) && (32'(free_ctx[b].alpha) <= ALPHA_MAX)
               && (formal_first || (free_ctx[b] == ctx_q[b]));
    end
  end

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_ctx : assume (ctx_ok);
    m_watch : assume (formal_first || (free_watch == watch_q));
    m_edges_limit : assume (!issue || (32'(edges_inflight_q) < EDGES_INFLIGHT));
    m_layers_limit : assume (!(issue && issue_last)
                             || (32'(layers_inflight_q) < LAYERS_INFLIGHT));
    m_layer_size : assume (!(issue && (32'(index_q) == DEG_MAX - 1)) || free_layer_end);
    m_one_spec : assume (!(issue && (index_q == '0) && free_layer_spec) || !spec_waiting_q);
    // ctrl holds the layer after a speculative one until it knows the verdict,
    // so the pulse comes by the time that layer's first edge is at E2
    m_verdict_in_time : assume (!(ctrl_cnu_valid && ctrl_cnu_edge.first && !ctrl_cnu_edge.spec
                                  && spec_issued_q && !ctrl_cnu_verdict_valid));
  end

  always_comb begin
    if (rst_n) begin
      f_fifo_no_overflow : assert (fifo_overflow_ok);
      f_fifo_no_underflow : assert (fifo_underflow_ok);
      f_fifo_pointers : assert (fifo_pointers_ok);
      f_fifo_within_inflight : assert (fifo_within_ok);
      f_queue_bound : assert (queue_bound_ok);
      f_queue_filled : assert (queue_filled_ok);
      f_avail_bound : assert (avail_bound_ok);
      f_write_after_record : assert (write_after_record_ok);
      f_wr_with_event : assert (wr_with_event_ok);
      f_layer_with_write : assert (layer_with_write_ok);
      f_verdict_single : assert (verdict_single_ok);
      f_write_known : assert (write_known_ok);
      f_write_order : assert (write_order_ok);
      f_wb_no_overflow : assert (wb_room_ok);
      f_read_not_pending : assert (read_not_pending_ok);
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_fifo_full :
  cover property (@(posedge clk) rst_n && (32'(fifo_count_q) == FIFO_DEPTH));
  c_spec_dropped :
  cover property (@(posedge clk) rst_n && cnu_ctrl_layer_valid && cnu_ctrl_write.dropped);
  c_queue_full :
  cover property (@(posedge clk) rst_n && (32'(queue_count_q) == LAYERS_INFLIGHT));

  // Two rounds of the smallest layer sequence written back
  c_two_rounds :
  cover property (@(posedge clk) rst_n && cnu_ctrl_layer_valid
                  && (layer_events_q == 8'(2 * M_MIN - 1)));

endmodule
