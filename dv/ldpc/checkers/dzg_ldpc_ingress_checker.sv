// =============================================================================
// dzg_ldpc_ingress_checker.sv : input stream, descriptor queue and bank loads
// =============================================================================

module dzg_ldpc_ingress_checker
  import dzg_ldpc_pkg::*;
#(
    parameter int DESC_SLOTS = 4,
    parameter int BUF_SLOTS  = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        hard_rst_n,
    input logic                        regs_all_soft_reset,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic       [         127:0] s_axis_tdata,
    input logic                        s_axis_tlast,
    input logic                        ingress_appmem_wr_valid,
    input logic                        ingress_appmem_wr_bank,
    input logic       [     COL_W-1:0] ingress_appmem_wr_col,
    input logic                        ingress_ctrl_desc_valid,
    input logic                        ctrl_ingress_desc_ready,
    input ldpc_desc_t                  ingress_ctrl_desc,
    input logic                        egress_ingress_bank_free,
    input logic                        hdr_take,
    input logic                        pack_commit,
    input ldpc_desc_t [DESC_SLOTS-1:0] desc_q,
    input logic       [           2:0] desc_reserved_q,
    input logic       [           2:0] desc_ready_count_q,
    input logic       [           1:0] bank_credit_q,
    input logic       [           2:0] buf_count_q,
    input logic       [           2:0] held_count_q
);

  localparam int PTR_W = $clog2(DESC_SLOTS);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic         datapath_reset_seen = 1'b0;
  logic         checks_on = 1'b0;
  logic         stream_on;
  logic [  1:0] ready_age_q;
  logic [128:0] source_beat;

  assign source_beat = {s_axis_tlast, s_axis_tdata};

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      stream_on <= 1'b0;
    end else begin
      stream_on <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datapath_reset_seen  <= 1'b1;
      checks_on   <= 1'b0;
      ready_age_q <= '0;
    end else begin
      checks_on <= datapath_reset_seen;
      if (ready_age_q != 2'd2) ready_age_q <= ready_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Input stream
  // ===========================================================================

  // Flops that start in reset without an edge on it keep their start value
  // until the first clock edge, so the first edge is not checked.
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // ready_age_q is cleared by the reset itself, so this also holds in reset
  a_ready_after_reset :
  assert property (@(posedge clk) clocked && s_axis_tready |-> (ready_age_q == 2'd2));

  // The soft-reset request, a hard-reset flop, closes the port a cycle before
  // the datapath reset lands and holds it closed across the cycle in which it
  // lands, so the framing and the header pulse never sample the datapath then
  a_ready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!stream_on) regs_all_soft_reset |-> !s_axis_tready);

  a_closed_before_clear :
  assert property (@(posedge clk) disable iff (!stream_on || !clocked)
    $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!stream_on) !$isunknown(s_axis_tready));

  a_source_holds :
  assert property (@(posedge clk) disable iff (!stream_on)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      source_beat
  ));

  a_header_room :
  assert property (@(posedge clk) disable iff (!checks_on)
    hdr_take |-> (bank_credit_q != 2'd0) && (int'(desc_reserved_q) < DESC_SLOTS));

  // ===========================================================================
  // Queues and credits
  // ===========================================================================

  // The port register and the buffer hold at most BUF_SLOTS beats together
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!checks_on)
    (int'(held_count_q) <= BUF_SLOTS) && (buf_count_q <= held_count_q));

  a_desc_bound :
  assert property (@(posedge clk) disable iff (!checks_on)
    (int'(desc_reserved_q) <= DESC_SLOTS) && (desc_ready_count_q <= desc_reserved_q));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!checks_on) bank_credit_q <= 2'd2);

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_ctrl_desc_valid && !ctrl_ingress_desc_ready |=> ingress_ctrl_desc_valid && $stable(
      ingress_ctrl_desc
  ));

  // ===========================================================================
  // Column writes of each job
  // ===========================================================================

  // Between two descriptor commits the writes belong to one job. A good job
  // must have written columns 2 to kb + M - 1 of its bank exactly once, in a
  // bank that egress has given back, with the banks taken in turn. The
  // punctured columns 0 and 1 are never written.
  logic       [ COLS-1:0] seen_q;
  logic                   seen_any_q;
  logic                   seen_bank_q;
  logic       [PTR_W-1:0] commit_ptr_q;
  logic       [      1:0] held_q;
  logic                   free_ptr_q;
  logic                   next_bank_q;
  logic       [ COLS-1:0] write_bit;
  logic       [ COLS-1:0] seen_now;
  logic       [ COLS-1:0] expected;
  // verilator lint_off UNUSEDSIGNAL
  ldpc_desc_t             commit_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                   commit_good;

  assign write_bit = ingress_appmem_wr_valid ? (COLS'(1) << ingress_appmem_wr_col) : '0;
  assign seen_now = seen_q | write_bit;
  assign commit_desc = desc_q[commit_ptr_q];
  assign commit_good = pack_commit && (commit_desc.err == ERR_NONE);
  assign expected = ((COLS'(1) << ((commit_desc.bg ? KB_BG2 : KB_BG1) + int'(commit_desc.m))) - 1'b1)
                  & ~COLS'(3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= '0;
      seen_any_q   <= 1'b0;
      seen_bank_q  <= 1'b0;
      commit_ptr_q <= '0;
      held_q       <= '0;
      free_ptr_q   <= 1'b0;
      next_bank_q  <= 1'b0;
    end else begin
      if (pack_commit) begin
        seen_q       <= '0;
        seen_any_q   <= 1'b0;
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end else if (ingress_appmem_wr_valid) begin
        seen_q      <= seen_now;
        seen_any_q  <= 1'b1;
        seen_bank_q <= ingress_appmem_wr_bank;
      end
      if (commit_good) begin
        held_q[commit_desc.bank] <= 1'b1;
        next_bank_q              <= !next_bank_q;
      end
      if (egress_ingress_bank_free) begin
        held_q[free_ptr_q] <= 1'b0;
        free_ptr_q         <= !free_ptr_q;
      end
    end
  end

  a_write_col_range :
  assert property (@(posedge clk) disable iff (!checks_on) ingress_appmem_wr_valid |-> !$isunknown(
      {ingress_appmem_wr_bank, ingress_appmem_wr_col}
  ) && (int'(ingress_appmem_wr_col) >= 2) && (int'(ingress_appmem_wr_col) < COLS));

  a_write_once :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_appmem_wr_valid |-> !seen_q[ingress_appmem_wr_col]);

  a_write_one_bank :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_appmem_wr_valid && seen_any_q |-> (ingress_appmem_wr_bank == seen_bank_q));

  a_write_bank_free :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_appmem_wr_valid |-> !held_q[ingress_appmem_wr_bank]);

  a_commit_in_queue :
  assert property (@(posedge clk) disable iff (!checks_on)
    pack_commit |-> (desc_ready_count_q < desc_reserved_q));

  a_good_job_columns :
  assert property (@(posedge clk) disable iff (!checks_on) commit_good |-> (seen_now == expected));

  a_good_job_bank :
  assert property (@(posedge clk) disable iff (!checks_on)
    commit_good |-> (commit_desc.bank == next_bank_q) && !held_q[commit_desc.bank]
                    && (!ingress_appmem_wr_valid || (ingress_appmem_wr_bank == commit_desc.bank))
                    && (!seen_any_q || (seen_bank_q == commit_desc.bank)));

  a_free_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    egress_ingress_bank_free |-> held_q[free_ptr_q]);

endmodule

bind dzg_ldpc_ingress dzg_ldpc_ingress_checker u_ingress_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hard_rst_n              (hard_rst_n),
    .regs_all_soft_reset     (regs_all_soft_reset),
    .s_axis_tvalid           (s_axis_tvalid),
    .s_axis_tready           (s_axis_tready),
    .s_axis_tdata            (s_axis_tdata),
    .s_axis_tlast            (s_axis_tlast),
    .ingress_appmem_wr_valid (ingress_appmem_wr_valid),
    .ingress_appmem_wr_bank  (ingress_appmem_wr_bank),
    .ingress_appmem_wr_col   (ingress_appmem_wr_col),
    .ingress_ctrl_desc_valid (ingress_ctrl_desc_valid),
    .ctrl_ingress_desc_ready (ctrl_ingress_desc_ready),
    .ingress_ctrl_desc       (ingress_ctrl_desc),
    .egress_ingress_bank_free(egress_ingress_bank_free),
    .hdr_take                (hdr_take),
    .pack_commit             (pack_commit_s4),
    .desc_q                  (desc_q),
    .desc_reserved_q         (desc_reserved_q),
    .desc_ready_count_q      (desc_ready_count_q),
    .bank_credit_q           (bank_credit_q),
    .buf_count_q             (buf_count_q),
    .held_count_q            (held_count_q)
);
