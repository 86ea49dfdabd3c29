// =============================================================================
// dzg_ldpc_egress_checker.sv : egress stream, bank and half assertions
// =============================================================================

module dzg_ldpc_egress_checker
  import dzg_ldpc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           hard_rst_n,
    input logic                           regs_all_soft_reset,
    // job records
    input logic                           ctrl_egress_valid,
    input logic                           egress_ctrl_ready,
    input ldpc_job_end_t                  ctrl_egress_job,
    // bank readout
    input logic                           egress_appmem_rd_valid,
    input logic                           egress_appmem_rd_bank,
    input logic          [COL_W-1:0]      egress_appmem_rd_col,
    input logic                           egress_ingress_bank_free,
    // stream
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic          [     63:0]      m_axis_tdata,
    input logic                           m_axis_tlast,
    input logic                           m_axis_tuser,
    input logic                           egress_regs_status_valid,
    input logic                           egress_regs_out_packet,
    // halves
    input logic          [      1:0][1:0] half_state_q,
    input logic                           hb_wr_en,
    input logic          [      5:0]      hb_wr_addr,
    input logic                           hb_rd_en,
    input logic          [      5:0]      hb_rd_addr,
    input logic                           shift_valid_s2_q,
    input logic                           shift_out_valid,
    // queues
    input logic          [      2:0]      job_count_q,
    input logic          [      2:0]      beat_count_q,
    input logic                           info_push,
    input logic                           info_pop,
    input logic                           beat_pop,
    input logic          [      2:0]      pack_state_q,
    input logic                           chunk_cross_s1_q,
    input logic                           chunk_valid_s1_q
);

  localparam logic [1:0] HalfFill  = 2'd1;
  localparam logic [1:0] HalfFull  = 2'd2;
  localparam logic [2:0] PackFlush = 3'd3;
  localparam int         OutDepth  = 4;
  localparam int         InfoDepth = 2;
  localparam int         Jobs      = 4;

  // ===========================================================================
  // AXI4-Stream master
  // ===========================================================================

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis_tvalid dropped before acceptance");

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
  else $error("m_axis beat changed before acceptance");

  a_tlast_is_tuser :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid |-> (m_axis_tlast == m_axis_tuser))
  else $error("m_axis_tlast differs from m_axis_tuser");

  a_status_pulse :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tuser |=> egress_regs_status_valid)
  else $error("status beat accepted without a register pulse");

  a_status_pulse_only :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    !(m_axis_tvalid && m_axis_tready && m_axis_tuser) |=> !egress_regs_status_valid)
  else $error("register pulse without a status beat");

  a_packet_open :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid |-> egress_regs_out_packet)
  else $error("beat presented outside a packet");

  // A beat first presented a cycle or more into a soft reset closes a packet
  a_reset_abort_only :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !rst_n && !$past(
      rst_n
  ) && m_axis_tvalid && !$past(
      m_axis_tvalid && !m_axis_tready
  ) |-> m_axis_tuser && m_axis_tdata[23] && (m_axis_tdata[27:24] == ERR_ABORTED))
  else $error("beat other than an aborted status presented during soft reset");

  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation, so these checks start after an edge in reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!hard_rst_n) reset_seen <= 1'b1;
  end

  // The soft-reset request, a hard-reset flop, stops every load from the
  // beat FIFO a cycle before the datapath reset lands and across the cycle
  // in which it lands, so the output register never samples the FIFOs then
  a_no_pop_in_soft_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) regs_all_soft_reset |-> !beat_pop)
  else $error("beat loaded from the FIFO while a soft reset is requested");

  a_stopped_before_clear :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
    $fell(rst_n) |-> $past(regs_all_soft_reset) && regs_all_soft_reset)
  else $error("datapath reset fell without FIFO loads stopped the cycle before");

  a_no_record_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !rst_n |-> !egress_ctrl_ready)
  else $error("job record port ready during soft reset");

  // ===========================================================================
  // Status beats, one per job record in order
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
  } status_expect_t;

  status_expect_t status_queue    [$];
  logic           open_at_reset_q;
  logic           status_accept;
  logic           status_aborted;

  assign status_accept  = m_axis_tvalid && m_axis_tready && m_axis_tuser;
  assign status_aborted = m_axis_tdata[23];

  // The status beat that ends a packet open across a soft reset has no record
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      open_at_reset_q <= 1'b0;
      status_queue.delete();
    end else begin
      if (status_accept) begin
        if (open_at_reset_q) begin
          open_at_reset_q <= 1'b0;
        end else if (status_aborted) begin
          $error("aborted status beat without a soft reset");
        end else if (status_queue.size() == 0) begin
          $error("status beat with no job record");
        end else begin
          if ((m_axis_tdata[TAG_W-1:0] != status_queue[0].tag) ||
              (m_axis_tdata[27:24] != status_queue[0].err)) begin
            $error("status beat tag %h err %0d, expected tag %h err %0d", m_axis_tdata[TAG_W-1:0],
                   m_axis_tdata[27:24], status_queue[0].tag, status_queue[0].err);
          end
          void'(status_queue.pop_front());
        end
      end else if (!rst_n && egress_regs_out_packet) begin
        open_at_reset_q <= 1'b1;
      end

      if (!rst_n) begin
        status_queue.delete();
      end else if (ctrl_egress_valid && egress_ctrl_ready) begin
        status_queue.push_back('{tag: ctrl_egress_job.tag, err: ctrl_egress_job.err});
      end
    end
  end

  // ===========================================================================
  // Bank readout and release
  // ===========================================================================

  typedef struct packed {
    logic       bank;
    logic [4:0] kb;
  } bank_expect_t;

  bank_expect_t read_queue   [$];
  int           read_count;
  int           free_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      read_count   <= 0;
      free_pending <= 0;
    end else begin
      automatic int pending = free_pending;

      if (datapath_reset_seen && egress_ingress_bank_free) begin
        if (pending == 0) $error("bank freed with no bank fully read");
        else pending--;
      end

      if (datapath_reset_seen && egress_appmem_rd_valid) begin
        if (read_queue.size() == 0) begin
          $error("bank read with no decoded job");
        end else begin
          if (egress_appmem_rd_bank != read_queue[0].bank) begin
            $error("bank %0d read for a job of bank %0d", egress_appmem_rd_bank,
                   read_queue[0].bank);
          end
          if (egress_appmem_rd_col >= COL_W'(read_queue[0].kb)) begin
            $error("column %0d read at or above kb %0d", egress_appmem_rd_col, read_queue[0].kb);
          end
          if (egress_appmem_rd_col != COL_W'(read_count)) begin
            $error("column %0d read out of order, expected %0d", egress_appmem_rd_col, read_count);
          end
          if (read_count + 1 == int'(read_queue[0].kb)) begin
            void'(read_queue.pop_front());
            read_count <= 0;
            pending++;
          end else begin
            read_count <= read_count + 1;
          end
        end
      end

      free_pending <= pending;

      if (ctrl_egress_valid && egress_ctrl_ready && (ctrl_egress_job.err == ERR_NONE)) begin
        read_queue.push_back('{bank: ctrl_egress_job.bank,
                             kb: ctrl_egress_job.bg ? 5'(KB_BG2) : 5'(KB_BG1)});
      end
    end
  end

  // ===========================================================================
  // Halves and queues
  // ===========================================================================

  a_half_write_filling :
  assert property (@(posedge clk) disable iff (!checks_live)
    hb_wr_en |-> (half_state_q[hb_wr_addr[5]] == HalfFill) && (hb_wr_addr[4:0] < 5'(HB_ROWS)))
  else $error("hard-bit write outside a filling half");

  a_half_read_full :
  assert property (@(posedge clk) disable iff (!checks_live)
    hb_rd_en |-> (half_state_q[hb_rd_addr[5]] == HalfFull) && (hb_rd_addr[4:0] < 5'(HB_ROWS)))
  else $error("hard-bit read outside a full half");

  a_shift_in_step :
  assert property (@(posedge clk) disable iff (!checks_live) ##1 (shift_out_valid == $past(
      shift_valid_s2_q
  )))
  else $error("rotator output out of step with the readout");

  a_job_queue_bound :
  assert property (@(posedge clk) disable iff (!checks_live) job_count_q <= 3'(Jobs))
  else $error("job queue overflow");

  a_beat_fifo_bound :
  assert property (@(posedge clk) disable iff (!checks_live) beat_count_q <= 3'(OutDepth))
  else $error("beat FIFO overflow");

  int info_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_count <= 0;
    end else begin
      info_count <= info_count + int'(info_push) - int'(info_pop);
      if (datapath_reset_seen && (info_count + int'(info_push) - int'(info_pop) > InfoDepth)) begin
        $error("packet FIFO overflow");
      end
    end
  end

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_backpressure :
  cover property (@(posedge clk) disable iff (!hard_rst_n) m_axis_tvalid && !m_axis_tready);

  c_both_full :
  cover property (@(posedge clk) disable iff (!checks_live)
    (half_state_q[0] == HalfFull) && (half_state_q[1] == HalfFull));

  c_row_cross :
  cover property (@(posedge clk) disable iff (!checks_live) chunk_valid_s1_q && chunk_cross_s1_q);

  c_flush :
  cover property (@(posedge clk) disable iff (!checks_live) pack_state_q == PackFlush);

  c_abort :
  cover property (@(posedge clk) disable iff (!hard_rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tuser && m_axis_tdata[23]);

endmodule

bind dzg_ldpc_egress dzg_ldpc_egress_checker u_egress_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hard_rst_n              (hard_rst_n),
    .regs_all_soft_reset     (regs_all_soft_reset),
    .ctrl_egress_valid       (ctrl_egress_valid),
    .egress_ctrl_ready       (egress_ctrl_ready),
    .ctrl_egress_job         (ctrl_egress_job),
    .egress_appmem_rd_valid  (egress_appmem_rd_valid),
    .egress_appmem_rd_bank   (egress_appmem_rd_bank),
    .egress_appmem_rd_col    (egress_appmem_rd_col),
    .egress_ingress_bank_free(egress_ingress_bank_free),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tlast            (m_axis_tlast),
    .m_axis_tuser            (m_axis_tuser),
    .egress_regs_status_valid(egress_regs_status_valid),
    .egress_regs_out_packet  (egress_regs_out_packet),
    .half_state_q            (u_read.half_state_q),
    .hb_wr_en                (read_hb_wr_en),
    .hb_wr_addr              (read_hb_wr_addr),
    .hb_rd_en                (pack_hb_rd_en),
    .hb_rd_addr              (pack_hb_rd_addr),
    .shift_valid_s2_q        (u_read.shift_valid_s2_q),
    .shift_out_valid         (u_read.shift_out_valid),
    .job_count_q             (u_pack.job_count_q),
    .beat_count_q            (u_out.beat_count_q),
    .info_push               (u_out.info_push),
    .info_pop                (u_out.info_pop),
    .beat_pop                (u_out.beat_pop),
    .pack_state_q            (u_pack.pack_state_q),
    .chunk_cross_s1_q        (u_pack.cross_s1_q),
    .chunk_valid_s1_q        (u_pack.chunk_valid_s1_q)
);
