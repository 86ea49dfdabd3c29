// =============================================================================
// dzg_polar_egress_checker.sv : egress stream, buffer and order assertions
// =============================================================================

module dzg_polar_egress_checker
  import dzg_polar_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 hard_rst_n,
    input logic                                 regs_all_soft_reset,
    // tokens and buffers
    input logic                                 sched_egress_token_valid,
    input logic                                 egress_sched_token_ready,
    input polar_token_t                         sched_egress_token,
    input logic                                 egress_sched_tbuf_free_valid,
    input logic          [          TBUF_W-1:0] egress_sched_tbuf_free_index,
    input logic                                 list_egress_result_valid,
    input logic          [          TBUF_W-1:0] list_egress_result_buf,
    // stream
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic          [                63:0] m_axis_tdata,
    input logic                                 m_axis_tlast,
    input logic                                 m_axis_tuser,
    input logic                                 egress_regs_status_valid,
    input polar_status_t                        egress_regs_status,
    input logic                                 egress_regs_out_packet,
    // internals
    input logic          [           TBUFS-1:0] buf_write,
    input logic          [           TBUFS-1:0] buf_read,
    input logic          [           TBUFS-1:0] record_valid_q,
    input logic                                 result_valid_e1,
    input logic          [          TBUF_W-1:0] result_buf_e1,
    input logic          [          HALVES-1:0] half_busy_q,
    input logic                                 half_wr_valid,
    input logic          [         PHALF_W-1:0] half_wr_half,
    input logic                                 trace_start,
    input logic          [             K_W-1:0] trace_k,
    input logic          [$clog2(JOBQ_DEPTH):0] jobq_count_q,
    input logic          [$clog2(JOBQ_DEPTH):0] send_count_q,
    input logic                                 packer_beat_load
);

  // ===========================================================================
  // AXI4-Stream master
  // ===========================================================================

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("egress: m_axis_tvalid dropped before acceptance");

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("egress: m_axis beat changed before acceptance");

  a_tlast_is_tuser :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid |-> (m_axis_tlast == m_axis_tuser))
  else $error("egress: m_axis_tlast differs from m_axis_tuser");

  a_no_tvalid_in_reset :
  assert property (@(negedge clk) !hard_rst_n |-> !m_axis_tvalid)
  else $error("egress: m_axis_tvalid high during reset");

  a_status_pulse :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tuser |=>
      egress_regs_status_valid && (egress_regs_status == $past(
      m_axis_tdata
  )))
  else $error("egress: status beat accepted without its register event");

  a_status_pulse_only :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      !(m_axis_tvalid && m_axis_tready && m_axis_tuser) |=> !egress_regs_status_valid)
  else $error("egress: register event without a status beat");

  a_packet_open :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid |-> egress_regs_out_packet)
  else $error("egress: beat presented outside a packet");

  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation, so these checks start after an edge in reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!hard_rst_n) reset_seen <= 1'b1;
  end

  // The soft-reset request, a hard-reset flop, stops every beat load into
  // the output register a cycle before the datapath reset lands and across
  // the cycle in which it lands, so the packer never samples the datapath then
  a_no_load_in_soft_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) regs_all_soft_reset |-> !packer_beat_load)
  else $error("egress: beat loaded while a soft reset is requested");

  a_stopped_before_clear :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
      $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset)
  else $error("egress: datapath reset fell without beat loads stopped the cycle before");

  a_no_token_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !rst_n |-> !egress_sched_token_ready)
  else $error("egress: token port ready during soft reset");

  // ===========================================================================
  // Status beats in token order
  // ===========================================================================

  // A random start state is not checked before the first reset, because rst_n
  // can read high at the first clock edge, before the synchronizer has cleared.
  logic datapath_reset_seen = 1'b0;
  logic checks_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) datapath_reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && datapath_reset_seen;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [ERR_W-1:0] err;
    logic [A_W-1:0]   a;
  } expect_t;

  polar_status_t status;
  expect_t       expect_queue    [$];
  logic          open_at_reset_q;
  logic          beat_accept;
  int            payload_beats;

  assign status      = polar_status_t'(m_axis_tdata);
  assign beat_accept = m_axis_tvalid && m_axis_tready;

  // The packet open when a soft reset takes effect has no token any more.
  // It ends with its own status beat or with an aborted one.
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      open_at_reset_q <= 1'b0;
      payload_beats   <= 0;
      expect_queue.delete();
    end else begin
      if (beat_accept && !m_axis_tuser) begin
        payload_beats <= payload_beats + 1;
      end else if (beat_accept) begin
        payload_beats <= 0;
      end

      if (beat_accept && m_axis_tuser) begin
        if (status.aborted) begin
          if (!open_at_reset_q) $error("egress: aborted status beat without a soft reset");
          if ((status.err != ERR_ABORTED) || (status.crc_pass != 1'b0) || (status.rank != '0) ||
              (status.list != '0) || (status.metric != '0) || (status.reserved_lo != '0) ||
              (status.reserved_mid != 1'b0) || (status.reserved_hi != '0)) begin
            $error("egress: aborted status beat %h malformed", m_axis_tdata);
          end
          if (payload_beats == 0) $error("egress: aborted status beat after no payload beat");
          open_at_reset_q <= 1'b0;
        end else if (open_at_reset_q) begin
          open_at_reset_q <= 1'b0;
        end else if (expect_queue.size() == 0) begin
          $error("egress: status beat with no token");
        end else begin
          if ((status.tag != expect_queue[0].tag) || (status.err != expect_queue[0].err)) begin
            $error("egress: status beat tag %h err %0d, expected tag %h err %0d", status.tag,
                   status.err, expect_queue[0].tag, expect_queue[0].err);
          end
          if (expect_queue[0].err == ERR_NONE) begin
            if (payload_beats != (int'(expect_queue[0].a) + 63) / 64) begin
              $error("egress: %0d payload beats for A = %0d", payload_beats, expect_queue[0].a);
            end
            if (status.list == '0) $error("egress: decoded status beat with list zero");
          end else if ((payload_beats != 0) || (status.crc_pass != 1'b0) ||
                       (status.rank != '0) || (status.list != '0) || (status.metric != '0)) begin
            $error("egress: status-only beat %h after %0d payload beats", m_axis_tdata,
                   payload_beats);
          end
          void'(expect_queue.pop_front());
        end
      end else if (!rst_n && egress_regs_out_packet) begin
        open_at_reset_q <= 1'b1;
      end

      if (!rst_n) begin
        expect_queue.delete();
      end else if (sched_egress_token_valid && egress_sched_token_ready) begin
        expect_queue.push_back('{tag: sched_egress_token.tag, err: sched_egress_token.err,
                               a: sched_egress_token.a});
      end
    end
  end

  // ===========================================================================
  // Traceback buffers
  // ===========================================================================

  for (genvar b = 0; b < TBUFS; b++) begin : g_buf
    a_one_side :
    assert property (@(posedge clk) disable iff (!checks_live) !(buf_write[b] && buf_read[b]))
    else $error("egress: traceback buffer %0d written and read in one cycle", b);

    a_read_after_record :
    assert property (@(posedge clk) disable iff (!checks_live) buf_read[b] |-> record_valid_q[b])
    else $error("egress: traceback buffer %0d read before its record", b);

    a_write_before_record :
    assert property (@(posedge clk) disable iff (!checks_live)
        buf_write[b] |-> !record_valid_q[b] && !(result_valid_e1 && (result_buf_e1 == TBUF_W'(b))))
    else $error("egress: traceback buffer %0d written after its record", b);

    a_one_record :
    assert property (@(posedge clk) disable iff (!checks_live)
        list_egress_result_valid && (list_egress_result_buf == TBUF_W'(b)) |->
        !record_valid_q[b] && !(result_valid_e1 && (result_buf_e1 == TBUF_W'(b))))
    else $error("egress: second record for traceback buffer %0d before its release", b);

    // The release clears the record, so a second release without a new record fails
    a_free_once :
    assert property (@(posedge clk) disable iff (!checks_live)
        egress_sched_tbuf_free_valid && (egress_sched_tbuf_free_index == TBUF_W'(b)) |->
        record_valid_q[b])
    else $error("egress: traceback buffer %0d released without a record", b);
  end

  a_free_index :
  assert property (@(posedge clk) disable iff (!checks_live)
      egress_sched_tbuf_free_valid |-> int'(egress_sched_tbuf_free_index) < TBUFS)
  else $error("egress: release of traceback buffer %0d", egress_sched_tbuf_free_index);

  // ===========================================================================
  // Traceback and halves
  // ===========================================================================

  a_half_write_busy :
  assert property (@(posedge clk) disable iff (!checks_live)
      half_wr_valid |-> half_busy_q[half_wr_half])
  else $error("egress: write to free payload half %0d", half_wr_half);

  int trace_cycles;
  int trace_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_cycles <= -1;
      trace_limit  <= 0;
    end else if (trace_start) begin
      trace_cycles <= 0;
      trace_limit  <= int'(trace_k) + 8;
    end else if (egress_sched_tbuf_free_valid) begin
      trace_cycles <= -1;
    end else if (trace_cycles >= 0) begin
      trace_cycles <= trace_cycles + 1;
    end
  end

  // A traceback is timed from its start to the release of its buffer. The
  // hand-off to the send queue may wait longer for room, which is not
  // traceback time.
  a_trace_time :
  assert property (@(posedge clk) disable iff (!checks_live)
      trace_cycles >= 0 |-> trace_cycles <= trace_limit)
  else $error("egress: traceback longer than K + 8 cycles");

  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!checks_live) int'(jobq_count_q) <= JOBQ_DEPTH)
  else $error("egress: job queue overflow");

  a_send_bound :
  assert property (@(posedge clk) disable iff (!checks_live) int'(send_count_q) <= JOBQ_DEPTH)
  else $error("egress: send queue overflow");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_backpressure :
  cover property (@(posedge clk) disable iff (!hard_rst_n) m_axis_tvalid && !m_axis_tready);

  c_both_halves :
  cover property (@(posedge clk) disable iff (!checks_live) half_busy_q == '1);

  c_all_records :
  cover property (@(posedge clk) disable iff (!checks_live) record_valid_q == '1);

  c_abort :
  cover property (@(posedge clk) disable iff (!hard_rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tuser && status.aborted);

endmodule

bind dzg_polar_egress dzg_polar_egress_checker u_egress_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .hard_rst_n                  (hard_rst_n),
    .regs_all_soft_reset         (regs_all_soft_reset),
    .sched_egress_token_valid    (sched_egress_token_valid),
    .egress_sched_token_ready    (egress_sched_token_ready),
    .sched_egress_token          (sched_egress_token),
    .egress_sched_tbuf_free_valid(egress_sched_tbuf_free_valid),
    .egress_sched_tbuf_free_index(egress_sched_tbuf_free_index),
    .list_egress_result_valid    (list_egress_result_valid),
    .list_egress_result_buf      (list_egress_result_buf),
    .m_axis_tvalid               (m_axis_tvalid),
    .m_axis_tready               (m_axis_tready),
    .m_axis_tdata                (m_axis_tdata),
    .m_axis_tlast                (m_axis_tlast),
    .m_axis_tuser                (m_axis_tuser),
    .egress_regs_status_valid    (egress_regs_status_valid),
    .egress_regs_status          (egress_regs_status),
    .egress_regs_out_packet      (egress_regs_out_packet),
    .buf_write                   (u_tbufs.buf_write),
    .buf_read                    (u_tbufs.buf_read),
    .record_valid_q              (u_tbufs.record_valid_q),
    .result_valid_e1             (u_tbufs.result_valid_e1),
    .result_buf_e1               (u_tbufs.result_buf_e1),
    .half_busy_q                 (u_trace.half_busy_q),
    .half_wr_valid               (trace_send_half_wr_valid),
    .half_wr_half                (trace_send_half_wr_half),
    .trace_start                 (u_trace.trace_start),
    .trace_k                     (jobq_trace_token.k),
    .jobq_count_q                (jobq_count_q),
    .send_count_q                (u_send.queue_count_q),
    .packer_beat_load            (u_packer.beat_load)
);
