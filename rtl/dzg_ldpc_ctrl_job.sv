// =============================================================================
// dzg_ldpc_ctrl_job.sv : descriptors, bank slots, verdicts and job end
// =============================================================================

module dzg_ldpc_ctrl_job
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       ingress_ctrl_desc_valid,
    output logic       ctrl_ingress_desc_ready,
    input  ldpc_desc_t ingress_ctrl_desc,

    output logic [1:0]              job_fetch_waiting,
    output logic                    job_fetch_start_valid,
    output logic                    job_fetch_start_bank,
    output logic [1:0]              job_fetch_bg,
    output logic [1:0][  SET_W-1:0] job_fetch_set,
    output logic [1:0][    Z_W-1:0] job_fetch_z,
    output logic [1:0][LAYER_W-1:0] job_fetch_m,
    output logic [1:0][ ITER_W-1:0] job_fetch_max_iter,
    output logic [1:0]              job_fetch_stop,

    output logic                           job_issue_clear_valid,
    output logic                           job_issue_clear_bank,
    output logic [1:0][           Z_W-1:0] job_issue_z,
    output logic [1:0]                     job_issue_verdict_valid,
    output logic [1:0]                     job_issue_verdict_pass,
    input  logic                           issue_job_valid,
    input  logic                           issue_job_bank,
    input  logic                           issue_job_first,
    input  logic                           issue_job_last,
    input  logic                           issue_job_layer_last,
    input  logic                           issue_job_flush,
    input  logic                           issue_job_flush_bank,
    input  logic [1:0]                     issue_job_idle,
    input  logic [1:0][KB_MAX*SHIFT_W-1:0] issue_job_rot,

    output ldpc_ctx_t       ctrl_cnu_ctx        [2],
    input  logic            cnu_ctrl_write_valid,
    input  logic            cnu_ctrl_write_bank,
    input  logic            cnu_ctrl_layer_valid,
    input  ldpc_layer_evt_t cnu_ctrl_layer,

    output logic          ctrl_egress_valid,
    input  logic          egress_ctrl_ready,
    output ldpc_job_end_t ctrl_egress_job,

    output logic ctrl_regs_busy
);

  // Two banks and rejected jobs between them
  localparam int OrderDepth  = 4;
  localparam int OrderPtrW   = $clog2(OrderDepth);
  localparam int OrderCountW = $clog2(OrderDepth + 1);
  localparam int EdgeCountW  = $clog2(EDGES_INFLIGHT + 1);
  localparam int LayerCountW = $clog2(LAYERS_INFLIGHT + 1);

  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_WAIT  = 3'd1,
    SLOT_RUN   = 3'd2,
    SLOT_DRAIN = 3'd3,
    SLOT_DONE  = 3'd4
  } slot_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] z_field;
    logic [FIELD_W-1:0] f_field;
    logic [ERR_W-1:0]   err;
    logic               bank;
    logic               bg;
    logic [Z_W-1:0]     z;
    logic [K_W-1:0]     k_prime;
    logic [1:0]         crc_sel;
  } order_entry_t;

  // ===========================================================================
  // Descriptor intake
  // ===========================================================================

  logic                   order_push;
  logic                   order_pop;
  logic                   accept_good;
  logic [OrderCountW-1:0] order_count_q;
  logic [OrderCountW-1:0] order_count_next;
  logic                   order_room_q;

  // ingress loads a bank only after egress frees it, so the slot named by a
  // good descriptor is always free here.
  always_comb begin
    ctrl_ingress_desc_ready = order_room_q;
    order_push              = ingress_ctrl_desc_valid && ctrl_ingress_desc_ready;
    accept_good             = order_push && (ingress_ctrl_desc.err == ERR_NONE);

    job_fetch_start_valid = accept_good;
    job_fetch_start_bank  = ingress_ctrl_desc.bank;
    job_issue_clear_valid = accept_good;
    job_issue_clear_bank  = ingress_ctrl_desc.bank;
  end

  // ===========================================================================
  // Bank slots
  // ===========================================================================

  slot_state_e  [1:0]              slot_state_q;
  logic         [1:0]              slot_bg_q;
  logic         [1:0][  SET_W-1:0] slot_set_q;
  logic         [1:0][    Z_W-1:0] slot_z_q;
  logic         [1:0][LAYER_W-1:0] slot_m_q;
  logic         [1:0][ ITER_W-1:0] slot_max_iter_q;
  logic         [1:0][ALPHA_W-1:0] slot_alpha_q;
  logic         [1:0][ BETA_W-1:0] slot_beta_q;
  logic         [1:0]              slot_stop_q;

  logic         [1:0]              slot_accept;
  logic         [1:0]              slot_start;
  logic         [1:0]              slot_issued;
  logic         [1:0]              slot_finish;
  logic         [1:0]              slot_handoff;
  order_entry_t                    order_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bg_q       <= '0;
      slot_set_q      <= '0;
      slot_z_q        <= '0;
      slot_m_q        <= '0;
      slot_max_iter_q <= '0;
      slot_alpha_q    <= '0;
      slot_beta_q     <= '0;
      slot_stop_q     <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (slot_accept[b]) begin
          slot_bg_q[b]       <= ingress_ctrl_desc.bg;
          slot_set_q[b]      <= ingress_ctrl_desc.set;
          slot_z_q[b]        <= ingress_ctrl_desc.z;
          slot_m_q[b]        <= ingress_ctrl_desc.m;
          slot_max_iter_q[b] <= ingress_ctrl_desc.max_iter;
          slot_alpha_q[b]    <= ingress_ctrl_desc.alpha;
          slot_beta_q[b]     <= ingress_ctrl_desc.beta;
          slot_stop_q[b]     <= ingress_ctrl_desc.stop;
        end
      end
    end
  end

  // ===========================================================================
  // Outstanding work per bank
  // ===========================================================================

  logic [1:0][ EdgeCountW-1:0] edges_out_q;
  logic [1:0][LayerCountW-1:0] layers_out_q;
  logic [1:0]                  bank_issue;
  logic [1:0]                  bank_layer_issue;
  logic [1:0]                  bank_write;
  logic [1:0]                  bank_layer;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_issue[b]       = issue_job_valid && (issue_job_bank == 1'(b));
      bank_layer_issue[b] = bank_issue[b] && issue_job_layer_last;
      bank_write[b]       = cnu_ctrl_write_valid && (cnu_ctrl_write_bank == 1'(b));
      bank_layer[b]       = cnu_ctrl_layer_valid && (cnu_ctrl_layer.bank == 1'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_out_q  <= '0;
      layers_out_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        edges_out_q[b]  <= edges_out_q[b] + EdgeCountW'(bank_issue[b]) - EdgeCountW'(bank_write[b]);
        layers_out_q[b] <= layers_out_q[b] + LayerCountW'(bank_layer_issue[b])
                           - LayerCountW'(bank_layer[b]);
      end
    end
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  // Dropped layer events belong to a speculative layer that was cancelled and
  // take no part in any verdict.
  logic [1:0][LAYER_W-1:0] layer_count_q;
  logic [1:0]              layer_ok_q;
  logic [1:0][ ITER_W-1:0] verdict_iter_q;
  logic [1:0]              verdict_pass_q;
  logic [1:0]              verdict_valid_q;
  logic [1:0]              layer_counted;
  logic [1:0]              layer_iter_end;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      layer_counted[b]  = bank_layer[b] && !cnu_ctrl_layer.dropped;
      layer_iter_end[b] = layer_counted[b] && (layer_count_q[b] == slot_m_q[b] - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_count_q   <= '0;
      layer_ok_q      <= '0;
      verdict_iter_q  <= '0;
      verdict_pass_q  <= '0;
      verdict_valid_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        verdict_valid_q[b] <= layer_iter_end[b];
        if (slot_accept[b]) begin
          layer_count_q[b]  <= '0;
          layer_ok_q[b]     <= 1'b1;
          verdict_iter_q[b] <= '0;
          verdict_pass_q[b] <= 1'b0;
        end else if (layer_iter_end[b]) begin
          layer_count_q[b]  <= '0;
          layer_ok_q[b]     <= 1'b1;
          verdict_iter_q[b] <= verdict_iter_q[b] + 1'b1;
          verdict_pass_q[b] <= layer_ok_q[b] && cnu_ctrl_layer.ok;
        end else if (layer_counted[b]) begin
          layer_count_q[b] <= layer_count_q[b] + 1'b1;
          layer_ok_q[b]    <= layer_ok_q[b] && cnu_ctrl_layer.ok;
        end
      end
    end
  end

  // ===========================================================================
  // Slot states
  // ===========================================================================

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      slot_accept[b]  = accept_good && (ingress_ctrl_desc.bank == 1'(b));
      slot_start[b]   = bank_issue[b] && issue_job_first;
      slot_issued[b]  = (bank_issue[b] && issue_job_last)
                        || (issue_job_flush && (issue_job_flush_bank == 1'(b)));
      slot_finish[b]  = (edges_out_q[b] == '0) && (layers_out_q[b] == '0) && issue_job_idle[b];
      slot_handoff[b] = order_pop && (order_head.err == ERR_NONE) && (order_head.bank == 1'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) slot_state_q[b] <= SLOT_FREE;
    end else begin
      for (int b = 0; b < 2; b++) begin
        case (slot_state_q[b])
          SLOT_FREE:  if (slot_accept[b]) slot_state_q[b] <= SLOT_WAIT;
          SLOT_WAIT:  if (slot_start[b]) slot_state_q[b] <= SLOT_RUN;
          SLOT_RUN:   if (slot_issued[b]) slot_state_q[b] <= SLOT_DRAIN;
          SLOT_DRAIN: if (slot_finish[b]) slot_state_q[b] <= SLOT_DONE;
          SLOT_DONE:  if (slot_handoff[b]) slot_state_q[b] <= SLOT_FREE;
          default:    slot_state_q[b] <= SLOT_FREE;
        endcase
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      job_fetch_waiting[b]       = slot_state_q[b] == SLOT_WAIT;
      job_fetch_bg[b]            = slot_bg_q[b];
      job_fetch_set[b]           = slot_set_q[b];
      job_fetch_z[b]             = slot_z_q[b];
      job_fetch_m[b]             = slot_m_q[b];
      job_fetch_max_iter[b]      = slot_max_iter_q[b];
      job_fetch_stop[b]          = slot_stop_q[b];
      job_issue_z[b]             = slot_z_q[b];
      job_issue_verdict_valid[b] = verdict_valid_q[b];
      job_issue_verdict_pass[b]  = verdict_pass_q[b];
      ctrl_cnu_ctx[b].z          = slot_z_q[b];
      ctrl_cnu_ctx[b].alpha      = slot_alpha_q[b];
      ctrl_cnu_ctx[b].beta       = slot_beta_q[b];
    end
  end

  // ===========================================================================
  // Job order to egress
  // ===========================================================================

  order_entry_t [OrderDepth-1:0] order_q;
  logic         [ OrderPtrW-1:0] order_wr_ptr_q;
  logic         [ OrderPtrW-1:0] order_rd_ptr_q;
  order_entry_t                  order_entry;
  logic                          order_good;

  always_comb begin
    order_entry.tag     = ingress_ctrl_desc.tag;
    order_entry.z_field = ingress_ctrl_desc.z_field;
    order_entry.f_field = ingress_ctrl_desc.f_field;
    order_entry.err     = ingress_ctrl_desc.err;
    order_entry.bank    = ingress_ctrl_desc.bank;
    order_entry.bg      = ingress_ctrl_desc.bg;
    order_entry.z       = ingress_ctrl_desc.z;
    order_entry.k_prime = ingress_ctrl_desc.k_prime;
    order_entry.crc_sel = ingress_ctrl_desc.crc_sel;
  end

  always_ff @(posedge clk) begin
    if (order_push) order_q[order_wr_ptr_q] <= order_entry;
  end

  assign order_count_next = order_count_q + OrderCountW'(order_push) - OrderCountW'(order_pop);

  // ready is low in reset and right after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_ptr_q <= '0;
      order_rd_ptr_q <= '0;
      order_count_q  <= '0;
      order_room_q   <= 1'b0;
    end else begin
      if (order_push) order_wr_ptr_q <= order_wr_ptr_q + 1'b1;
      if (order_pop) order_rd_ptr_q <= order_rd_ptr_q + 1'b1;
      order_count_q <= order_count_next;
      order_room_q  <= order_count_next != OrderCountW'(OrderDepth);
    end
  end

  // A rejected job is ready as soon as it reaches the head.
  always_comb begin
    order_head        = order_q[order_rd_ptr_q];
    order_good        = order_head.err == ERR_NONE;
    ctrl_egress_valid = (order_count_q != '0)
                        && (!order_good || (slot_state_q[order_head.bank] == SLOT_DONE));
    order_pop         = ctrl_egress_valid && egress_ctrl_ready;

    ctrl_egress_job         = '0;
    ctrl_egress_job.tag     = order_head.tag;
    ctrl_egress_job.z_field = order_head.z_field;
    ctrl_egress_job.f_field = order_head.f_field;
    ctrl_egress_job.err     = order_head.err;
    ctrl_egress_job.bank    = order_head.bank;
    ctrl_egress_job.bg      = order_head.bg;
    ctrl_egress_job.z       = order_head.z;
    ctrl_egress_job.k_prime = order_head.k_prime;
    ctrl_egress_job.crc_sel = order_head.crc_sel;
    if (order_good) begin
      ctrl_egress_job.iterations = verdict_iter_q[order_head.bank];
      ctrl_egress_job.converged  = verdict_pass_q[order_head.bank];
      ctrl_egress_job.rot        = issue_job_rot[order_head.bank];
    end

    ctrl_regs_busy = order_count_q != '0;
  end

endmodule
