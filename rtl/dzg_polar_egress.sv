// =============================================================================
// dzg_polar_egress.sv : traceback buffers, traceback, payload and status beats
// =============================================================================

module dzg_polar_egress
  import dzg_polar_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         hard_rst_n,
    input  logic                         regs_all_soft_reset,
    // job tokens
    input  logic                         sched_egress_token_valid,
    output logic                         egress_sched_token_ready,
    input  polar_token_t                 sched_egress_token,
    output logic                         egress_sched_tbuf_free_valid,
    output logic          [  TBUF_W-1:0] egress_sched_tbuf_free_index,
    // traceback rows and records
    input  logic                         list_egress_tb_wr_valid,
    input  logic          [  TBUF_W-1:0] list_egress_tb_wr_buf,
    input  logic          [     K_W-1:0] list_egress_tb_wr_row,
    input  logic          [TB_ROW_W-1:0] list_egress_tb_wr_data,
    input  logic                         list_egress_result_valid,
    input  logic          [  TBUF_W-1:0] list_egress_result_buf,
    input  polar_result_t                list_egress_result,
    // output stream
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic          [        63:0] m_axis_tdata,
    output logic                         m_axis_tlast,
    output logic                         m_axis_tuser,
    // registers
    output logic                         egress_regs_status_valid,
    output polar_status_t                egress_regs_status,
    output logic                         egress_regs_out_packet
);

  localparam int JobPtrW = $clog2(JOBQ_DEPTH);

  // ===========================================================================
  // Job queue
  // ===========================================================================

  polar_token_t               jobq_q           [JOBQ_DEPTH];
  logic         [JobPtrW-1:0] jobq_wr_ptr_q;
  logic         [JobPtrW-1:0] jobq_rd_ptr_q;
  logic         [  JobPtrW:0] jobq_count_q;
  logic                       jobq_push;
  logic                       jobq_trace_valid;
  polar_token_t               jobq_trace_token;
  logic                       trace_jobq_pop;

  logic                       datapath_alive_q;

  assign egress_sched_token_ready = datapath_alive_q && (jobq_count_q != (JobPtrW + 1)'(JOBQ_DEPTH));
  assign jobq_push = sched_egress_token_valid && egress_sched_token_ready;
  assign jobq_trace_valid = (jobq_count_q != '0);
  assign jobq_trace_token = jobq_q[jobq_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datapath_alive_q <= 1'b0;
    end else begin
      datapath_alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobq_wr_ptr_q <= '0;
      jobq_rd_ptr_q <= '0;
      jobq_count_q  <= '0;
    end else begin
      jobq_wr_ptr_q <= jobq_wr_ptr_q + JobPtrW'(jobq_push);
      jobq_rd_ptr_q <= jobq_rd_ptr_q + JobPtrW'(trace_jobq_pop);
      jobq_count_q  <= jobq_count_q + (JobPtrW + 1)'(jobq_push) - (JobPtrW + 1)'(trace_jobq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (jobq_push) begin
      jobq_q[jobq_wr_ptr_q] <= sched_egress_token;
    end
  end

  // ===========================================================================
  // Traceback buffers
  // ===========================================================================

  logic                         trace_tbufs_rd_valid;
  logic          [  TBUF_W-1:0] trace_tbufs_rd_buf;
  logic          [     K_W-1:0] trace_tbufs_rd_row;
  logic          [TB_ROW_W-1:0] tbufs_trace_rd_data;
  logic                         trace_tbufs_free_valid;
  logic          [  TBUF_W-1:0] trace_tbufs_free_buf;
  logic          [   TBUFS-1:0] tbufs_trace_record_valid;
  polar_result_t                tbufs_trace_record       [TBUFS];

  dzg_polar_egress_tbufs u_tbufs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .list_egress_tb_wr_valid (list_egress_tb_wr_valid),
      .list_egress_tb_wr_buf   (list_egress_tb_wr_buf),
      .list_egress_tb_wr_row   (list_egress_tb_wr_row),
      .list_egress_tb_wr_data  (list_egress_tb_wr_data),
      .list_egress_result_valid(list_egress_result_valid),
      .list_egress_result_buf  (list_egress_result_buf),
      .list_egress_result      (list_egress_result),
      .trace_tbufs_rd_valid    (trace_tbufs_rd_valid),
      .trace_tbufs_rd_buf      (trace_tbufs_rd_buf),
      .trace_tbufs_rd_row      (trace_tbufs_rd_row),
      .tbufs_trace_rd_data     (tbufs_trace_rd_data),
      .trace_tbufs_free_valid  (trace_tbufs_free_valid),
      .trace_tbufs_free_buf    (trace_tbufs_free_buf),
      .tbufs_trace_record_valid(tbufs_trace_record_valid),
      .tbufs_trace_record      (tbufs_trace_record)
  );

  assign egress_sched_tbuf_free_valid = trace_tbufs_free_valid;
  assign egress_sched_tbuf_free_index = trace_tbufs_free_buf;

  // ===========================================================================
  // Traceback
  // ===========================================================================

  logic                            trace_send_half_wr_valid;
  logic              [PHALF_W-1:0] trace_send_half_wr_half;
  logic              [    A_W-1:0] trace_send_half_wr_index;
  logic                            trace_send_half_wr_bit;
  logic                            send_trace_half_free_valid;
  logic              [PHALF_W-1:0] send_trace_half_free_half;
  logic                            trace_send_job_valid;
  polar_egress_job_t               trace_send_job;
  logic                            send_trace_room;

  dzg_polar_egress_trace u_trace (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobq_trace_valid          (jobq_trace_valid),
      .jobq_trace_token          (jobq_trace_token),
      .trace_jobq_pop            (trace_jobq_pop),
      .tbufs_trace_record_valid  (tbufs_trace_record_valid),
      .tbufs_trace_record        (tbufs_trace_record),
      .trace_tbufs_rd_valid      (trace_tbufs_rd_valid),
      .trace_tbufs_rd_buf        (trace_tbufs_rd_buf),
      .trace_tbufs_rd_row        (trace_tbufs_rd_row),
      .tbufs_trace_rd_data       (tbufs_trace_rd_data),
      .trace_tbufs_free_valid    (trace_tbufs_free_valid),
      .trace_tbufs_free_buf      (trace_tbufs_free_buf),
      .trace_send_half_wr_valid  (trace_send_half_wr_valid),
      .trace_send_half_wr_half   (trace_send_half_wr_half),
      .trace_send_half_wr_index  (trace_send_half_wr_index),
      .trace_send_half_wr_bit    (trace_send_half_wr_bit),
      .send_trace_half_free_valid(send_trace_half_free_valid),
      .send_trace_half_free_half (send_trace_half_free_half),
      .trace_send_job_valid      (trace_send_job_valid),
      .trace_send_job            (trace_send_job),
      .send_trace_room           (send_trace_room)
  );

  // ===========================================================================
  // Payload and status beats
  // ===========================================================================

  logic        send_packer_valid;
  logic        packer_send_ready;
  logic [63:0] send_packer_data;
  logic        send_packer_last;
  logic [63:0] send_packer_close_data;

  dzg_polar_egress_send u_send (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .trace_send_half_wr_valid  (trace_send_half_wr_valid),
      .trace_send_half_wr_half   (trace_send_half_wr_half),
      .trace_send_half_wr_index  (trace_send_half_wr_index),
      .trace_send_half_wr_bit    (trace_send_half_wr_bit),
      .send_trace_half_free_valid(send_trace_half_free_valid),
      .send_trace_half_free_half (send_trace_half_free_half),
      .trace_send_job_valid      (trace_send_job_valid),
      .trace_send_job            (trace_send_job),
      .send_trace_room           (send_trace_room),
      .send_packer_valid         (send_packer_valid),
      .packer_send_ready         (packer_send_ready),
      .send_packer_data          (send_packer_data),
      .send_packer_last          (send_packer_last),
      .send_packer_close_data    (send_packer_close_data)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  // The output register and the register events sit on the hard reset, so a
  // beat held when the soft reset takes effect survives it. The packer is
  // flushed by the soft-reset request, which starts a cycle before the
  // datapath reset lands, so it never samples the datapath while it clears.
  dzg_beat_packer #(
      .WIDTH     (64),
      .CLOSE_USER(1'b1)
  ) u_packer (
      .clk          (clk),
      .rst_n        (hard_rst_n),
      .in_valid     (send_packer_valid),
      .in_ready     (packer_send_ready),
      .in_data      (send_packer_data),
      .in_last      (send_packer_last),
      .in_user      (send_packer_last),
      .in_close_data(send_packer_close_data),
      .in_flush     (regs_all_soft_reset),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .out_packet   (egress_regs_out_packet)
  );

  // ===========================================================================
  // Register events
  // ===========================================================================

  logic status_accept;

  assign status_accept = m_axis_tvalid && m_axis_tready && m_axis_tuser;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      egress_regs_status_valid <= 1'b0;
      egress_regs_status       <= '0;
    end else begin
      egress_regs_status_valid <= status_accept;
      if (status_accept) begin
        egress_regs_status <= polar_status_t'(m_axis_tdata);
      end
    end
  end

endmodule
