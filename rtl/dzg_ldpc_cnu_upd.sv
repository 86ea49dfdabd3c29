// =============================================================================
// dzg_ldpc_cnu_upd.sv : V2C FIFO, record queue and APP update
// =============================================================================

module dzg_ldpc_cnu_upd
  import dzg_ldpc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctrl_cnu_valid,
    input  logic                         v2c_upd_push_valid_e3,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ldpc_edge_t                   v2c_upd_push_edge_e3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [FIFO_W-1:0] v2c_upd_push_data_e3,
    input  logic                         v2c_all_layer_valid_e4,
    input  logic                         v2c_upd_parity_bad_e4,
    input  logic            [ UPD_W-1:0] v2c_upd_rec_e4,
    input  ldpc_ctx_t                    ctrl_cnu_ctx          [2],
    input  logic                         ctrl_cnu_verdict_valid,
    input  logic                         ctrl_cnu_verdict_drop,
    output logic                         upd_rec_verdict_known,
    output logic                         upd_rec_verdict_drop,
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
  // Lane layouts and edge tag
  // ===========================================================================

  typedef struct packed {
    logic               bank;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic [EDGE_W-1:0]  index;
    logic               last;
    logic               spec;
  } tag_t;

  localparam int QueueW = $clog2(LAYERS_INFLIGHT);
  localparam int AvailW = $clog2(LAYERS_INFLIGHT + 1);

  // ===========================================================================
  // Verdict of the speculative layer
  // ===========================================================================

  // The pulse can come before the layer reaches this unit, so it is kept
  // until the layer's last edge has been issued to the update.
  logic verdict_have_q;
  logic verdict_drop_q;
  logic verdict_known;
  logic verdict_drop;
  logic verdict_used;

  assign verdict_known = verdict_have_q || ctrl_cnu_verdict_valid;
  assign verdict_drop  = verdict_have_q ? verdict_drop_q : ctrl_cnu_verdict_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_have_q <= 1'b0;
      verdict_drop_q <= 1'b0;
    end else if (verdict_used) begin
      verdict_have_q <= 1'b0;
      verdict_drop_q <= 1'b0;
    end else if (ctrl_cnu_verdict_valid) begin
      verdict_have_q <= 1'b1;
      verdict_drop_q <= ctrl_cnu_verdict_drop;
    end
  end

  assign upd_rec_verdict_known = verdict_known;
  assign upd_rec_verdict_drop  = verdict_drop;

  // ===========================================================================
  // V2C FIFO and tag FIFO
  // ===========================================================================

  logic [FIFO_PTR_W-1:0] push_ptr_q;
  logic [FIFO_PTR_W-1:0] pop_ptr_q;
  logic [FIFO_PTR_W-1:0] pop_ptr_next;
  logic [FIFO_PTR_W-1:0] push_ptr_next;
  logic [FIFO_DEPTH-1:0] push_onehot_q;
  logic [FIFO_DEPTH-1:0] pop_onehot_q;
  tag_t                  tag_q         [FIFO_DEPTH];
  tag_t                  push_tag;
  tag_t                  head_q;
  tag_t                  head;
  tag_t                  second;
  logic [    FIFO_W-1:0] fifo_rd_data;
  logic                  issue_u0;

  assign push_tag = '{
          bank: v2c_upd_push_edge_e3.bank,
          col: v2c_upd_push_edge_e3.col,
          shift: v2c_upd_push_edge_e3.shift,
          index: v2c_upd_push_edge_e3.index,
          last: v2c_upd_push_edge_e3.last,
          spec: v2c_upd_push_edge_e3.spec
      };

  // The push valid fans out to every tag entry, the one-hot ring, the head
  // and the FIFO macros. Each of these takes its own copy, registered from
  // the E2 valid as the original is, so that no flop drives them all.
  (* keep *)logic push_ring_valid_q;
  (* keep *)logic push_tag_valid_q;
  (* keep *)logic push_head_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ring_valid_q <= 1'b0;
      push_tag_valid_q  <= 1'b0;
      push_head_valid_q <= 1'b0;
    end else begin
      push_ring_valid_q <= ctrl_cnu_valid;
      push_tag_valid_q  <= ctrl_cnu_valid;
      push_head_valid_q <= ctrl_cnu_valid;
    end
  end

  assign pop_ptr_next  = issue_u0 ? pop_ptr_q + FIFO_PTR_W'(1) : pop_ptr_q;
  assign push_ptr_next = v2c_upd_push_valid_e3 ? push_ptr_q + FIFO_PTR_W'(1) : push_ptr_q;

  // The pointers are also kept one-hot, which select tag entries without a
  // decoder behind the issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ptr_q <= '0;
    end else if (v2c_upd_push_valid_e3) begin
      push_ptr_q <= push_ptr_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_onehot_q <= FIFO_DEPTH'(1);
    end else if (push_ring_valid_q) begin
      push_onehot_q <= {push_onehot_q[FIFO_DEPTH-2:0], push_onehot_q[FIFO_DEPTH-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ptr_q    <= '0;
      pop_onehot_q <= FIFO_DEPTH'(1);
    end else if (issue_u0) begin
      pop_ptr_q    <= pop_ptr_next;
      pop_onehot_q <= {pop_onehot_q[FIFO_DEPTH-2:0], pop_onehot_q[FIFO_DEPTH-1]};
    end
  end

  // One register per entry, so that synthesis keeps flops and no memory
  for (genvar entry = 0; entry < FIFO_DEPTH; entry++) begin : g_tag
    always_ff @(posedge clk) begin
      if (push_tag_valid_q && push_onehot_q[entry]) begin
        tag_q[entry] <= push_tag;
      end
    end
  end

  // Entry after the head
  always_comb begin
    second = '0;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (pop_onehot_q[(entry+FIFO_DEPTH-1)%FIFO_DEPTH]) second |= tag_q[entry];
    end
  end

  // The head entry is held in a register of its own, so the issue decision
  // reads flops. A push into the entry that becomes the head is passed on.
  always_ff @(posedge clk) begin
    if (push_head_valid_q && (push_ptr_q == pop_ptr_next)) begin
      head_q <= push_tag;
    end else if (issue_u0) begin
      head_q <= second;
    end
  end

  assign head = head_q;

  // ===========================================================================
  // V2C FIFO memory
  // ===========================================================================

  // The macros read the head row in every cycle where the FIFO holds an
  // entry, so the enable comes from a flop. Such a row is never the one being
  // written, and the word is used only after an issue. The memory registers
  // the enable and both pointers from their next values, apart from the
  // copies of the logic.
  logic [FIFO_PTR_W:0] fill_q;
  logic [FIFO_PTR_W:0] fill_next;
  logic                fifo_rd_en_next;

  assign fill_next = fill_q + (FIFO_PTR_W + 1)'(v2c_upd_push_valid_e3)
      - (FIFO_PTR_W + 1)'(issue_u0);
  assign fifo_rd_en_next = fill_next != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_next;
    end
  end

  dzg_ldpc_cnu_fifo u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en_next  (fifo_rd_en_next),
      .rd_addr_next(pop_ptr_next),
      .rd_data     (fifo_rd_data),
      .wr_en_next  (ctrl_cnu_valid),
      .wr_addr_next(push_ptr_next),
      .wr_data     (v2c_upd_push_data_e3)
  );

  // ===========================================================================
  // Record queue
  // ===========================================================================

  logic [ UPD_W-1:0] queue_rec_q       [LAYERS_INFLIGHT];
  logic              queue_parity_bad_q[LAYERS_INFLIGHT];
  logic [QueueW-1:0] queue_wr_q;
  logic [QueueW-1:0] queue_rd_q;
  logic              queue_parity_bad;
  logic              queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
    end else if (v2c_all_layer_valid_e4) begin
      queue_wr_q <= (queue_wr_q == QueueW'(LAYERS_INFLIGHT - 1)) ? '0 : queue_wr_q + QueueW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q <= '0;
    end else if (queue_pop) begin
      queue_rd_q <= (queue_rd_q == QueueW'(LAYERS_INFLIGHT - 1)) ? '0 : queue_rd_q + QueueW'(1);
    end
  end

  for (genvar entry = 0; entry < LAYERS_INFLIGHT; entry++) begin : g_queue
    always_ff @(posedge clk) begin
      if (v2c_all_layer_valid_e4 && (queue_wr_q == QueueW'(entry))) begin
        queue_rec_q[entry]        <= v2c_upd_rec_e4;
        queue_parity_bad_q[entry] <= v2c_upd_parity_bad_e4;
      end
    end
  end

  always_comb begin
    queue_parity_bad = queue_parity_bad_q[0];
    for (int entry = 1; entry < LAYERS_INFLIGHT; entry++) begin
      if (queue_rd_q == QueueW'(entry)) begin
        queue_parity_bad = queue_parity_bad_q[entry];
      end
    end
  end

  // ===========================================================================
  // U0, FIFO read issue
  // ===========================================================================

  // A layer may start in the cycle its record is formed at E4. A speculative
  // layer waits for the verdict, and a dropped one still runs through the
  // FIFO so that its write events keep their order.
  logic [AvailW-1:0] avail_q;
  logic [AvailW-1:0] avail_now;

  assign avail_now    = avail_q + AvailW'(v2c_all_layer_valid_e4);
  assign issue_u0     = (avail_now != '0) && (!head.spec || verdict_known);
  assign verdict_used = issue_u0 && head.spec && head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
    end else begin
      avail_q <= avail_now - AvailW'(issue_u0 && head.last);
    end
  end

  // ===========================================================================
  // U0 to U1
  // ===========================================================================

  // The spec flag is spent at U0, where it becomes u1_drop_q
  logic u1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t u1_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic u1_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= issue_u0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_u0) begin
      u1_tag_q  <= head;
      u1_drop_q <= head.spec && verdict_drop;
    end
  end

  assign queue_pop = u1_valid_q && u1_tag_q.last;

  // ===========================================================================
  // U1 per lane group
  // ===========================================================================

  // Every group of lanes has its own copy of the queue read select, kept
  // one-hot, and of the U1 tag fields it reads
  localparam int GroupLanes = (Z_MAX < 16) ? Z_MAX : 16;
  localparam int LaneGroups = (Z_MAX + GroupLanes - 1) / GroupLanes;

  logic [WORD_W-1:0] u1_app;
  logic [ Z_MAX-1:0] u1_change;
  logic              u1_change_any;

  for (genvar group = 0; group < LaneGroups; group++) begin : g_group
    // Kept apart so that synthesis does not merge the copies
    (* keep *)logic [LAYERS_INFLIGHT-1:0] queue_sel_q;
    (* keep *)logic [         EDGE_W-1:0] index_q;
    (* keep *)logic                       bank_q;

    logic [            Z_W-1:0] z;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_sel_q <= LAYERS_INFLIGHT'(1);
      end else if (queue_pop) begin
        queue_sel_q <= {queue_sel_q[LAYERS_INFLIGHT-2:0], queue_sel_q[LAYERS_INFLIGHT-1]};
      end
    end

    always_ff @(posedge clk) begin
      if (issue_u0) begin
        index_q <= head.index;
        bank_q  <= head.bank;
      end
    end

    assign z = ctrl_cnu_ctx[bank_q].z;

    for (genvar offset = 0; offset < GroupLanes; offset++) begin : g_lane
      localparam int Lane = group * GroupLanes + offset;

      if (Lane < Z_MAX) begin : g_live
        ldpc_fifo_lane_t                 entry;
        ldpc_upd_lane_t                  rec;
        logic                            c2v_neg;
        logic            [C2V_MAG_W-1:0] c2v_mag;
        logic            [    APP_W-1:0] app;

        always_comb begin
          rec = '0;
          for (int slot = 0; slot < LAYERS_INFLIGHT; slot++) begin
            rec |= queue_rec_q[slot][Lane*UPD_LANE_W+:UPD_LANE_W] & {UPD_LANE_W{queue_sel_q[slot]}};
          end
        end

        assign entry   = fifo_rd_data[Lane*FIFO_LANE_W+:FIFO_LANE_W];
        assign c2v_neg = rec.sign ^ entry.v2c[V2C_W-1];
        assign c2v_mag = (rec.idx == index_q) ? rec.m2 : rec.m1;

        dzg_ldpc_cnu_add u_app (
            .add_value(entry.v2c),
            .add_minus(c2v_neg),
            .add_mag  (c2v_mag),
            .add_sum  (app)
        );

        assign u1_app[Lane*APP_W+:APP_W] = app;
        assign u1_change[Lane] = (app[APP_W-1] != entry.hard) && (Z_W'(Lane) < z);
      end
    end
  end

  assign u1_change_any = |u1_change;

  // ===========================================================================
  // U1 to U2, outputs
  // ===========================================================================

  logic layer_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_change_q <= 1'b0;
    end else if (u1_valid_q) begin
      layer_change_q <= !u1_tag_q.last && (layer_change_q || u1_change_any);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_appmem_wr_valid  <= 1'b0;
      cnu_ctrl_write_valid <= 1'b0;
      cnu_ctrl_layer_valid <= 1'b0;
    end else begin
      cnu_appmem_wr_valid  <= u1_valid_q && !u1_drop_q;
      cnu_ctrl_write_valid <= u1_valid_q;
      cnu_ctrl_layer_valid <= u1_valid_q && u1_tag_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_valid_q) begin
      cnu_appmem_wr_bank     <= u1_tag_q.bank;
      cnu_appmem_wr_col      <= u1_tag_q.col;
      cnu_ctrl_write.bank    <= u1_tag_q.bank;
      cnu_ctrl_write.col     <= u1_tag_q.col;
      cnu_ctrl_write.shift   <= u1_tag_q.shift;
      cnu_ctrl_write.dropped <= u1_drop_q;
    end
    if (u1_valid_q && !u1_drop_q) begin
      cnu_appmem_wr_data <= u1_app;
    end
    if (u1_valid_q && u1_tag_q.last) begin
      cnu_ctrl_layer.bank <= u1_tag_q.bank;
      cnu_ctrl_layer.dropped <= u1_drop_q;
      cnu_ctrl_layer.ok <= !u1_drop_q && !queue_parity_bad && !layer_change_q && !u1_change_any;
    end
  end

endmodule
