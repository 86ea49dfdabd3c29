// =============================================================================
// dzg_ldpc_ctrl_issue.sv : edge issue, scoreboards and rotation registers
// =============================================================================

module dzg_ldpc_ctrl_issue
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       fetch_issue_valid,
    input  ldpc_edge_t fetch_issue_edge,
    input  logic       fetch_issue_job_first,
    input  logic       fetch_issue_job_last,
    input  logic       fetch_issue_iter_end,
    output logic       issue_fetch_pop,
    output logic       issue_fetch_flush,

    input  logic                           job_issue_clear_valid,
    input  logic                           job_issue_clear_bank,
    input  logic [1:0][           Z_W-1:0] job_issue_z,
    input  logic [1:0]                     job_issue_verdict_valid,
    input  logic [1:0]                     job_issue_verdict_pass,
    output logic                           issue_job_valid,
    output logic                           issue_job_bank,
    output logic                           issue_job_first,
    output logic                           issue_job_last,
    output logic                           issue_job_layer_last,
    output logic                           issue_job_flush,
    output logic                           issue_job_flush_bank,
    output logic [1:0]                     issue_job_idle,
    output logic [1:0][KB_MAX*SHIFT_W-1:0] issue_job_rot,

    output logic                     ctrl_appmem_early_valid,
    output logic                     ctrl_appmem_early_bank,
    output logic       [  COL_W-1:0] ctrl_appmem_early_col,
    output logic                     ctrl_appmem_rd_valid,
    output logic                     ctrl_appmem_rd_bank,
    output logic       [  COL_W-1:0] ctrl_appmem_rd_col,
    output logic                     ctrl_shift_valid,
    output logic       [SHIFT_W-1:0] ctrl_shift_delta,
    output logic       [    Z_W-1:0] ctrl_shift_z,
    output logic                     ctrl_cnu_early_valid,
    output ldpc_edge_t               ctrl_cnu_early_edge,
    output logic                     ctrl_cnu_valid,
    output ldpc_edge_t               ctrl_cnu_edge,
    output logic                     ctrl_cnu_verdict_valid,
    output logic                     ctrl_cnu_verdict_drop,

    input logic            cnu_ctrl_write_valid,
    input ldpc_write_evt_t cnu_ctrl_write,
    input logic            cnu_ctrl_layer_valid
);

  localparam int EdgeCountW  = $clog2(EDGES_INFLIGHT + 1);
  localparam int LayerCountW = $clog2(LAYERS_INFLIGHT + 1);
  localparam int ColSlots    = 1 << COL_W;

  // Normal issue, waiting for the verdict of the iteration just issued, or
  // finishing the speculative layer of a job that stops.
  typedef enum logic [1:0] {
    MODE_RUN   = 2'd0,
    MODE_AWAIT = 2'd1,
    MODE_STOP  = 2'd2
  } mode_e;

  // ===========================================================================
  // Scoreboards and rotation registers
  // ===========================================================================

  logic       [1:0][COLS-1:0]              pending_q;
  logic       [1:0][COLS-1:0][SHIFT_W-1:0] rot_q;
  logic       [1:0][COLS-1:0]              write_hit;
  logic       [1:0][COLS-1:0]              issue_hit;

  logic                                    issue_e0;
  ldpc_edge_t                              head_edge_q;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < COLS; c++) begin
        write_hit[b][c] = cnu_ctrl_write_valid && (cnu_ctrl_write.bank == 1'(b))
                          && (cnu_ctrl_write.col == COL_W'(c));
        issue_hit[b][c] = issue_e0 && (head_edge_q.bank == 1'(b)) && (head_edge_q.col == COL_W'(c));
      end
    end
  end

  // An issue and the write that frees its column never fall in one cycle,
  // because the column is issued at the earliest in the cycle after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~write_hit) | issue_hit;
    end
  end

  // Reloaded at job start, when no write of the bank is outstanding
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < COLS; c++) begin
        if (job_issue_clear_valid && (job_issue_clear_bank == 1'(b))) begin
          rot_q[b][c] <= '0;
        end else if (write_hit[b][c] && !cnu_ctrl_write.dropped) begin
          rot_q[b][c] <= cnu_ctrl_write.shift;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      issue_job_idle[b] = pending_q[b] == '0;
      for (int c = 0; c < KB_MAX; c++) issue_job_rot[b][c*SHIFT_W+:SHIFT_W] = rot_q[b][c];
    end
  end

  // Column numbers past the last column read zero, not X
  logic [1:0][ColSlots-1:0]              pending_pad;
  logic [1:0][ColSlots-1:0][SHIFT_W-1:0] rot_pad;

  always_comb begin
    pending_pad = '0;
    rot_pad     = '0;
    for (int b = 0; b < 2; b++) begin
      pending_pad[b][COLS-1:0] = pending_q[b];
      rot_pad[b][COLS-1:0]     = rot_q[b];
    end
  end

  // ===========================================================================
  // Head lookup
  // ===========================================================================

  // The FIFO front is looked up a cycle before it can issue, so the issue
  // decision reads only flops. The lookup folds in this cycle's write event
  // and this cycle's issue, which land in the scoreboard at the clock edge.
  logic               head_valid_q;
  logic               head_job_first_q;
  logic               head_job_last_q;
  logic               head_iter_end_q;
  logic               head_pending_q;
  logic [SHIFT_W-1:0] head_rot_q;

  logic               front_write_hit;
  logic               front_issue_hit;
  logic               front_pending;
  logic [SHIFT_W-1:0] front_rot;
  logic               head_write_hit;
  logic               head_load;
  logic               flush;

  always_comb begin
    front_write_hit = cnu_ctrl_write_valid && (cnu_ctrl_write.bank == fetch_issue_edge.bank)
                      && (cnu_ctrl_write.col == fetch_issue_edge.col);
    front_issue_hit = (head_edge_q.bank == fetch_issue_edge.bank)
                      && (head_edge_q.col == fetch_issue_edge.col);
    front_pending   = (pending_pad[fetch_issue_edge.bank][fetch_issue_edge.col] && !front_write_hit)
                      || (issue_e0 && front_issue_hit);
    front_rot       = (front_write_hit && !cnu_ctrl_write.dropped)
                      ? cnu_ctrl_write.shift : rot_pad[fetch_issue_edge.bank][fetch_issue_edge.col];

    head_write_hit  = cnu_ctrl_write_valid && (cnu_ctrl_write.bank == head_edge_q.bank)
                      && (cnu_ctrl_write.col == head_edge_q.col);
    head_load       = fetch_issue_valid && (!head_valid_q || issue_e0) && !flush;
    issue_fetch_pop = head_load;
  end

  // ===========================================================================
  // APP read a cycle ahead
  // ===========================================================================

  // The head's APP word is read in every cycle where the head is valid and
  // its column is not pending, whether or not it issues. A read without an
  // issue is never used, and a column that is not pending is not written in
  // that cycle. The request is formed from the next state of the head, so
  // appmem can drive the macros from flops.
  logic head_valid_next;
  logic head_pending_next;

  always_comb begin
    if (flush) begin
      head_valid_next = 1'b0;
    end else if (head_load) begin
      head_valid_next = 1'b1;
    end else if (issue_e0) begin
      head_valid_next = 1'b0;
    end else begin
      head_valid_next = head_valid_q;
    end
    head_pending_next = head_load ? front_pending : (head_pending_q && !head_write_hit);

    ctrl_appmem_early_valid = head_valid_next && !head_pending_next;
    ctrl_appmem_early_bank  = head_load ? fetch_issue_edge.bank : head_edge_q.bank;
    ctrl_appmem_early_col   = head_load ? fetch_issue_edge.col : head_edge_q.col;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (issue_e0) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_edge_q      <= '0;
      head_job_first_q <= 1'b0;
      head_job_last_q  <= 1'b0;
      head_iter_end_q  <= 1'b0;
      head_pending_q   <= 1'b0;
      head_rot_q       <= '0;
    end else if (head_load) begin
      head_edge_q      <= fetch_issue_edge;
      head_job_first_q <= fetch_issue_job_first;
      head_job_last_q  <= fetch_issue_job_last;
      head_iter_end_q  <= fetch_issue_iter_end;
      head_pending_q   <= front_pending;
      head_rot_q       <= front_rot;
    end else if (head_write_hit) begin
      head_pending_q <= 1'b0;
      if (!cnu_ctrl_write.dropped) head_rot_q <= cnu_ctrl_write.shift;
    end
  end

  // ===========================================================================
  // In-flight limits
  // ===========================================================================

  logic [ EdgeCountW-1:0] edges_inflight_q;
  logic [LayerCountW-1:0] layers_inflight_q;
  logic                   edges_full_q;
  logic                   layers_full_q;
  logic [ EdgeCountW-1:0] edges_inflight_next;
  logic [LayerCountW-1:0] layers_inflight_next;

  always_comb begin
    edges_inflight_next  = edges_inflight_q + EdgeCountW'(issue_e0)
                           - EdgeCountW'(cnu_ctrl_write_valid);
    layers_inflight_next = layers_inflight_q + LayerCountW'(issue_e0 && head_edge_q.last)
                           - LayerCountW'(cnu_ctrl_layer_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_inflight_q  <= '0;
      layers_inflight_q <= '0;
      edges_full_q      <= 1'b0;
      layers_full_q     <= 1'b0;
    end else begin
      edges_inflight_q  <= edges_inflight_next;
      layers_inflight_q <= layers_inflight_next;
      edges_full_q      <= edges_inflight_next == EdgeCountW'(EDGES_INFLIGHT);
      layers_full_q     <= layers_inflight_next == LayerCountW'(LAYERS_INFLIGHT);
    end
  end

  // ===========================================================================
  // Issue decision
  // ===========================================================================

  mode_e mode_q;
  logic  await_bank_q;
  logic  spec_active_q;
  logic  spec_done_q;

  // While the verdict is awaited only layer 0 may go, as the speculative layer.
  always_comb begin
    issue_e0 = head_valid_q && !head_pending_q && !edges_full_q
               && !(head_edge_q.last && layers_full_q)
               && !((mode_q == MODE_AWAIT) && (head_edge_q.layer != '0));
  end

  // ===========================================================================
  // Speculative layer and stop
  // ===========================================================================

  logic       spec_e0;
  logic       spec_issue;
  logic       spec_last;
  logic       spec_started;
  logic       spec_complete;
  logic       verdict_valid;
  logic       verdict_pass;
  logic       pulse_pending_q;
  logic       pulse_drop_q;
  logic       pulse_fire;

  logic       shift_valid_q;
  ldpc_edge_t edge_e1_q;

  always_comb begin
    spec_e0       = (mode_q == MODE_AWAIT) || spec_active_q;
    spec_issue    = issue_e0 && spec_e0;
    spec_last     = spec_issue && head_edge_q.last;
    spec_started  = spec_active_q || spec_done_q || spec_issue;
    spec_complete = spec_done_q || spec_last;

    verdict_valid = (mode_q == MODE_AWAIT) && job_issue_verdict_valid[await_bank_q];
    verdict_pass  = job_issue_verdict_pass[await_bank_q];

    // A stop ends the job's issue once its speculative layer is complete, or
    // at once when that layer has not started.
    flush = (verdict_valid && verdict_pass && (!spec_started || spec_complete))
            || ((mode_q == MODE_STOP) && spec_last);

    // The verdict follows the speculative layer's last edge past E2, so cnu
    // has seen the whole layer when it gets the verdict.
    pulse_fire = pulse_pending_q && !spec_active_q
                 && !(shift_valid_q && edge_e1_q.spec) && !(ctrl_cnu_valid && ctrl_cnu_edge.spec);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q        <= MODE_RUN;
      await_bank_q  <= 1'b0;
      spec_active_q <= 1'b0;
      spec_done_q   <= 1'b0;
    end else begin
      spec_active_q <= (spec_active_q || spec_issue) && !spec_last;
      case (mode_q)
        MODE_RUN: begin
          if (issue_e0 && head_iter_end_q) begin
            mode_q       <= MODE_AWAIT;
            await_bank_q <= head_edge_q.bank;
          end
        end
        MODE_AWAIT: begin
          if (verdict_valid) begin
            spec_done_q <= 1'b0;
            if (verdict_pass && spec_started && !spec_complete) mode_q <= MODE_STOP;
            else mode_q <= MODE_RUN;
          end else if (spec_last) begin
            spec_done_q <= 1'b1;
          end
        end
        MODE_STOP: begin
          if (spec_last) mode_q <= MODE_RUN;
        end
        default: mode_q <= MODE_RUN;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_pending_q <= 1'b0;
      pulse_drop_q    <= 1'b0;
    end else if (verdict_valid && spec_started) begin
      pulse_pending_q <= 1'b1;
      pulse_drop_q    <= verdict_pass;
    end else if (pulse_fire) begin
      pulse_pending_q <= 1'b0;
    end
  end

  assign ctrl_cnu_verdict_valid = pulse_fire;
  assign ctrl_cnu_verdict_drop  = pulse_drop_q;
  assign issue_fetch_flush      = flush;

  // ===========================================================================
  // E0 outputs and delta
  // ===========================================================================

  logic       [  SHIFT_W:0] delta_diff_e0;
  logic       [SHIFT_W-1:0] delta_e0;
  logic       [    Z_W-1:0] z_e0;
  ldpc_edge_t               edge_e0;

  always_comb begin
    z_e0          = job_issue_z[head_edge_q.bank];
    delta_diff_e0 = {1'b0, head_edge_q.shift} - {1'b0, head_rot_q};
    delta_e0      = delta_diff_e0[SHIFT_W-1:0];
    if (delta_diff_e0[SHIFT_W]) delta_e0 = delta_e0 + SHIFT_W'(z_e0);

    edge_e0      = head_edge_q;
    edge_e0.spec = spec_e0;

    ctrl_appmem_rd_valid = issue_e0;
    ctrl_appmem_rd_bank  = head_edge_q.bank;
    ctrl_appmem_rd_col   = head_edge_q.col;

    issue_job_valid      = issue_e0;
    issue_job_bank       = head_edge_q.bank;
    issue_job_first      = head_job_first_q;
    issue_job_last       = head_job_last_q;
    issue_job_layer_last = head_edge_q.last;
    issue_job_flush      = flush;
    issue_job_flush_bank = await_bank_q;
  end

  // ===========================================================================
  // E1 and E2
  // ===========================================================================

  logic                     cnu_valid_q;
  logic       [SHIFT_W-1:0] delta_e1_q;
  logic       [    Z_W-1:0] z_e1_q;
  ldpc_edge_t               edge_e2_q;

  // The shifter has its own copy of the valid, kept apart because its lane
  // masks load it heavily
  (* keep *) logic shift_port_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q      <= 1'b0;
      shift_port_valid_q <= 1'b0;
      cnu_valid_q        <= 1'b0;
    end else begin
      shift_valid_q      <= issue_e0;
      shift_port_valid_q <= issue_e0;
      cnu_valid_q        <= shift_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_e1_q <= '0;
      z_e1_q     <= '0;
      edge_e1_q  <= '0;
    end else if (issue_e0) begin
      delta_e1_q <= delta_e0;
      z_e1_q     <= z_e0;
      edge_e1_q  <= edge_e0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_e2_q <= '0;
    end else if (shift_valid_q) begin
      edge_e2_q <= edge_e1_q;
    end
  end

  assign ctrl_shift_valid     = shift_port_valid_q;
  assign ctrl_shift_delta     = delta_e1_q;
  assign ctrl_shift_z         = z_e1_q;
  assign ctrl_cnu_early_valid = shift_valid_q;
  assign ctrl_cnu_early_edge  = edge_e1_q;
  assign ctrl_cnu_valid       = cnu_valid_q;
  assign ctrl_cnu_edge        = edge_e2_q;

endmodule
