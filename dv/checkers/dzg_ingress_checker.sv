// =============================================================================
// dzg_ingress_checker.sv : ingress handshake, FIFO and packer invariants
// =============================================================================

module dzg_ingress_checker
  import dzg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hard_rst_n,
    input logic                   regs_all_soft_reset,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   llrbuf_ingress_free,
    input logic                   ingress_llrbuf_claim,
    input logic                   ingress_llrbuf_wr_valid,
    input logic  [    LANE_W-1:0] ingress_llrbuf_wr_lane,
    input logic  [LLR_ADDR_W-1:0] ingress_llrbuf_wr_addr,
    input logic                   ingress_llrbuf_tail_valid,
    input logic                   ingress_iterctl_desc_valid,
    input logic                   iterctl_ingress_desc_ready,
    input desc_t                  ingress_iterctl_desc,
    input logic                   fifo_push,
    input logic                   fifo_pop,
    input logic  [           1:0] fifo_count_q,
    input logic                   fifo_head_hdr,
    input logic  [           1:0] parse_state_q,
    input logic                   desc_push,
    input logic                   desc_write,
    input logic  [           1:0] desc_count_q,
    input logic  [           1:0] jobs_written_q,
    input logic                   desc_pop,
    input logic                   pack_active,
    input logic  [           5:0] pack_cnt,
    input logic  [           4:0] pack_word_len,
    input logic                   pack_emit,
    input logic                   pack_data_take,
    input logic  [           5:0] pack_cnt_left,
    input logic                   pack_word_ready,
    input logic  [           5:0] pack_cnt_rest,
    input logic                   pack_room,
    input logic                   pack_room_rest
);

  localparam logic [1:0] ParseIdle = 2'd0;

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic datapath_reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) datapath_reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && datapath_reset_seen;

  // ===========================================================================
  // Stream port
  // ===========================================================================

  a_ready_in_reset :
  assert property (@(posedge clk) datapath_reset_seen && !rst_n |-> !s_axis_tready);

  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation, so the soft-reset checks start after an edge in reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!hard_rst_n) reset_seen <= 1'b1;
  end

  // The soft-reset request, a hard-reset flop, closes the port a cycle before
  // the datapath reset lands and holds it closed across the cycle in which it
  // lands, so the framing and the header pulse never sample the datapath then
  a_ready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) regs_all_soft_reset |-> !s_axis_tready);

  a_closed_before_clear :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
    $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!checks_live)
    ingress_llrbuf_claim |-> llrbuf_ingress_free && s_axis_tvalid && s_axis_tready);

  // ===========================================================================
  // Input FIFO and parse
  // ===========================================================================

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_live) fifo_push |-> (fifo_count_q != 2'd2));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!checks_live) fifo_pop |-> (fifo_count_q != 2'd0));

  a_parse_framed :
  assert property (@(posedge clk) disable iff (!checks_live)
    fifo_pop && !fifo_head_hdr |-> (parse_state_q != ParseIdle));

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  a_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_live)
    (fifo_pop && desc_push) |-> (desc_count_q != 2'd2) || desc_pop);

  // The entry is written before the pop, so a full queue must never see it
  a_desc_write_free :
  assert property (@(posedge clk) disable iff (!checks_live)
    desc_write |-> (desc_count_q != 2'd2) || desc_pop);

  a_jobs_written_bound :
  assert property (@(posedge clk) disable iff (!checks_live) jobs_written_q <= 2'd2);

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!checks_live)
    ingress_iterctl_desc_valid && !iterctl_ingress_desc_ready
    |=> ingress_iterctl_desc_valid && $stable(
      ingress_iterctl_desc
  ));

  // ===========================================================================
  // Packer
  // ===========================================================================

  a_cnt_bound :
  assert property (@(posedge clk) disable iff (!checks_live) pack_cnt <= 6'd32);

  a_emit_full_word :
  assert property (@(posedge clk) disable iff (!checks_live)
    pack_emit |-> pack_active && (pack_cnt >= 6'(pack_word_len)) && (pack_word_len != 5'd0));

  // The word and room flags are registered a cycle ahead of the count
  a_word_ready_ahead :
  assert property (@(posedge clk) disable iff (!checks_live)
    pack_word_ready == (pack_active && (pack_cnt >= 6'(pack_word_len))));

  a_cnt_rest_ahead :
  assert property (@(posedge clk) disable iff (!checks_live)
    pack_cnt_rest == pack_cnt - 6'(pack_word_len));

  a_room_ahead :
  assert property (@(posedge clk) disable iff (!checks_live)
    (pack_room == (pack_cnt <= 6'd16)) && (pack_room_rest == (pack_cnt_rest <= 6'd16)));

  a_take_room :
  assert property (@(posedge clk) disable iff (!checks_live)
      pack_data_take |-> (pack_cnt_left <= 6'd16));

  a_one_output :
  assert property (@(posedge clk) disable iff (!checks_live)
    !(ingress_llrbuf_wr_valid && ingress_llrbuf_tail_valid));

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!checks_live)
    ingress_llrbuf_wr_valid |-> (int'(ingress_llrbuf_wr_lane) < NW)
                                && (int'(ingress_llrbuf_wr_addr) < LLR_WORDS));

endmodule

bind dzg_ingress dzg_ingress_checker u_ingress_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .hard_rst_n                (hard_rst_n),
    .regs_all_soft_reset       (regs_all_soft_reset),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .llrbuf_ingress_free       (llrbuf_ingress_free),
    .ingress_llrbuf_claim      (ingress_llrbuf_claim),
    .ingress_llrbuf_wr_valid   (ingress_llrbuf_wr_valid),
    .ingress_llrbuf_wr_lane    (ingress_llrbuf_wr_lane),
    .ingress_llrbuf_wr_addr    (ingress_llrbuf_wr_addr),
    .ingress_llrbuf_tail_valid (ingress_llrbuf_tail_valid),
    .ingress_iterctl_desc_valid(ingress_iterctl_desc_valid),
    .iterctl_ingress_desc_ready(iterctl_ingress_desc_ready),
    .ingress_iterctl_desc      (ingress_iterctl_desc),
    .fifo_push                 (fifo_push),
    .fifo_pop                  (fifo_pop),
    .fifo_count_q              (fifo_count_q),
    .fifo_head_hdr             (fifo_head.hdr),
    .parse_state_q             (parse_state_q),
    .desc_push                 (desc_push),
    .desc_write                (desc_write),
    .desc_count_q              (desc_count_q),
    .jobs_written_q            (jobs_written_q),
    .desc_pop                  (desc_pop),
    .pack_active               (u_pack.active_q),
    .pack_cnt                  (u_pack.cnt_q),
    .pack_word_len             (u_pack.word_len_q),
    .pack_emit                 (u_pack.emit),
    .pack_data_take            (u_pack.data_take),
    .pack_cnt_left             (u_pack.cnt_left),
    .pack_word_ready           (u_pack.word_ready_q),
    .pack_cnt_rest             (u_pack.cnt_rest_q),
    .pack_room                 (u_pack.room_q),
    .pack_room_rest            (u_pack.room_rest_q)
);
