// =============================================================================
// dzg_egress_checker.sv : egress stream, half and order assertions
// =============================================================================

module dzg_egress_checker
  import dzg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              hard_rst_n,
    input logic              regs_all_soft_reset,
    // stream
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic  [63:0]      m_axis_tdata,
    input logic              m_axis_tlast,
    input logic              m_axis_tuser,
    // halves
    input logic  [ 1:0][1:0] half_state_q,
    input logic              hb_wr_valid_s1_q,
    input logic              hb_wr_half_s1_q,
    input logic              egress_iterctl_hb_free,
    input logic              egress_iterctl_hb_half,
    input logic              iterctl_egress_hb_claim,
    input logic              iterctl_egress_done,
    input done_t             iterctl_egress_job,
    input logic              out_pack_release,
    input logic              out_pack_release_half,
    // engine
    input logic  [ 1:0]      order_count_q,
    input logic              chunk_valid_s2_q,
    input logic              chunk_last_s2_q,
    input logic  [ 5:0]      crc_fill_q,
    input logic  [ 1:0]      pack_out_push,
    input logic  [ 3:0]      out_pack_count,
    input logic  [ 2:0]      crc_build_step_q,
    input logic              crc_block_valid_x1_q,
    input logic              crc_term_valid_x2_q,
    // registers
    input logic              egress_regs_status_valid,
    input logic              egress_regs_out_packet,
    // output register
    input logic              fifo_pop
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] CLAIMED = 2'd1;
  localparam logic [1:0] DONE = 2'd2;
  localparam logic [1:0] DRAINING = 2'd3;

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic datapath_reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) datapath_reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && datapath_reset_seen;

  // ===========================================================================
  // AXI4-Stream master
  // ===========================================================================

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis_tvalid dropped before acceptance");

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("m_axis beat changed before acceptance");

  a_tlast_is_tuser :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid |-> (m_axis_tlast == m_axis_tuser))
  else $error("m_axis_tlast differs from m_axis_tuser");

  a_status_pulse :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tuser |=> egress_regs_status_valid)
  else $error("status beat accepted without a register pulse");

  a_packet_open :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid |-> egress_regs_out_packet)
  else $error("beat presented outside a packet");

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation, so these checks start after an edge in reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!hard_rst_n) reset_seen <= 1'b1;
  end

  // The soft-reset request, a hard-reset flop, stops every load from the
  // beat FIFO a cycle before the datapath reset lands and across the cycle
  // in which it lands, so the output register never samples the FIFO then
  a_no_pop_in_soft_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) regs_all_soft_reset |-> !fifo_pop)
  else $error("beat loaded from the FIFO while a soft reset is requested");

  a_stopped_before_clear :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
    $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset)
  else $error("datapath reset fell without FIFO loads stopped the cycle before");

  // ===========================================================================
  // Halves
  // ===========================================================================

  a_claim_free :
  assert property (@(posedge clk) disable iff (!checks_live)
    iterctl_egress_hb_claim |-> egress_iterctl_hb_free)
  else $error("half claimed while none is free");

  a_done_claimed :
  assert property (@(posedge clk) disable iff (!checks_live)
    iterctl_egress_done |-> (half_state_q[iterctl_egress_job.hb_half] == CLAIMED) ||
                            (iterctl_egress_hb_claim &&
                             (egress_iterctl_hb_half == iterctl_egress_job.hb_half)))
  else $error("done for a half that is not claimed");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!checks_live)
    hb_wr_valid_s1_q |-> (half_state_q[hb_wr_half_s1_q] == CLAIMED) ||
                         (half_state_q[hb_wr_half_s1_q] == DONE))
  else $error("hard-bit write into a free or draining half");

  a_release_draining :
  assert property (@(posedge clk) disable iff (!checks_live)
    out_pack_release |-> (half_state_q[out_pack_release_half] == DRAINING))
  else $error("release of a half that is not draining");

  a_order_bound :
  assert property (@(posedge clk) disable iff (!checks_live) order_count_q <= 2'd2)
  else $error("more than two jobs waiting");

  // Status beats that free a half leave in the order of the done pulses
  logic [TAG_W-1:0] done_tags[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_tags.delete();
    end else begin
      if (datapath_reset_seen && out_pack_release) begin
        if (done_tags.size() == 0) begin
          $error("status beat with no job done");
        end else begin
          if (m_axis_tdata[TAG_W-1:0] != done_tags[0]) begin
            $error("status beat tag %h out of order, expected %h", m_axis_tdata[TAG_W-1:0],
                   done_tags[0]);
          end
          done_tags.pop_front();
        end
      end
      if (iterctl_egress_done) done_tags.push_back(iterctl_egress_job.tag);
    end
  end

  // ===========================================================================
  // Packing and CRC
  // ===========================================================================

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!checks_live) out_pack_count <= 4'd8)
  else $error("beat FIFO overflow");

  a_push_order :
  assert property (@(posedge clk) disable iff (!checks_live) pack_out_push[1] |-> pack_out_push[0])
  else $error("second beat pushed without the first");

  a_crc_block_end :
  assert property (@(posedge clk) disable iff (!checks_live)
    chunk_valid_s2_q && chunk_last_s2_q |=> (crc_fill_q == '0))
  else $error("CRC blocks do not end on the last output bit");

  a_crc_table_x1 :
  assert property (@(posedge clk) disable iff (!checks_live)
    crc_block_valid_x1_q |-> (crc_build_step_q >= 3'd3))
  else $error("CRC block term used before its table columns exist");

  a_crc_table_x2 :
  assert property (@(posedge clk) disable iff (!checks_live)
    crc_term_valid_x2_q |-> (crc_build_step_q == 3'd4))
  else $error("CRC remainder step used before the table is complete");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_two_beats :
  cover property (@(posedge clk) disable iff (!checks_live) pack_out_push == 2'b11);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!hard_rst_n) m_axis_tvalid && !m_axis_tready);

  c_both_done :
  cover property (@(posedge clk) disable iff (!checks_live)
    (half_state_q[0] == DONE) && (half_state_q[1] == DONE));

endmodule

bind dzg_egress dzg_egress_checker u_egress_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hard_rst_n              (hard_rst_n),
    .regs_all_soft_reset     (regs_all_soft_reset),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tlast            (m_axis_tlast),
    .m_axis_tuser            (m_axis_tuser),
    .half_state_q            (half_state_q),
    .hb_wr_valid_s1_q        (hb_wr_valid_s1_q),
    .hb_wr_half_s1_q         (hb_wr_half_s1_q),
    .egress_iterctl_hb_free  (egress_iterctl_hb_free),
    .egress_iterctl_hb_half  (egress_iterctl_hb_half),
    .iterctl_egress_hb_claim (iterctl_egress_hb_claim),
    .iterctl_egress_done     (iterctl_egress_done),
    .iterctl_egress_job      (iterctl_egress_job),
    .out_pack_release        (out_pack_release),
    .out_pack_release_half   (out_pack_release_half),
    .order_count_q           (order_count_q),
    .chunk_valid_s2_q        (chunk_valid_s2_q),
    .chunk_last_s2_q         (chunk_last_s2_q),
    .crc_fill_q              (crc_fill_q),
    .pack_out_push           (pack_out_push),
    .out_pack_count          (out_pack_count),
    .crc_build_step_q        (u_crc.build_step_q),
    .crc_block_valid_x1_q    (u_crc.block_valid_x1_q),
    .crc_term_valid_x2_q     (u_crc.term_valid_x2_q),
    .egress_regs_status_valid(egress_regs_status_valid),
    .egress_regs_out_packet  (egress_regs_out_packet),
    .fifo_pop                (u_out.fifo_pop)
);
