// =============================================================================
// dzg_polar_egress_trace.sv : traceback of the chosen path into a half
// =============================================================================

module dzg_polar_egress_trace
  import dzg_polar_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // job queue head
    input  logic                             jobq_trace_valid,
    input  polar_token_t                     jobq_trace_token,
    output logic                             trace_jobq_pop,
    // traceback buffers
    input  logic              [   TBUFS-1:0] tbufs_trace_record_valid,
    input  polar_result_t                    tbufs_trace_record        [TBUFS],
    output logic                             trace_tbufs_rd_valid,
    output logic              [  TBUF_W-1:0] trace_tbufs_rd_buf,
    output logic              [     K_W-1:0] trace_tbufs_rd_row,
    input  logic              [TB_ROW_W-1:0] tbufs_trace_rd_data,
    output logic                             trace_tbufs_free_valid,
    output logic              [  TBUF_W-1:0] trace_tbufs_free_buf,
    // payload halves
    output logic                             trace_send_half_wr_valid,
    output logic              [ PHALF_W-1:0] trace_send_half_wr_half,
    output logic              [     A_W-1:0] trace_send_half_wr_index,
    output logic                             trace_send_half_wr_bit,
    input  logic                             send_trace_half_free_valid,
    input  logic              [ PHALF_W-1:0] send_trace_half_free_half,
    // jobs to send, in job order
    output logic                             trace_send_job_valid,
    output polar_egress_job_t                trace_send_job,
    input  logic                             send_trace_room
);

  // ===========================================================================
  // Job start
  // ===========================================================================

  typedef enum logic [1:0] {
    TRACE_IDLE  = 2'd0,
    TRACE_READ  = 2'd1,
    TRACE_DRAIN = 2'd2,
    TRACE_DONE  = 2'd3
  } trace_state_e;

  trace_state_e                state_q;
  logic          [ HALVES-1:0] half_busy_q;
  logic          [PHALF_W-1:0] half_next_q;
  logic                        head_decoded;
  polar_result_t               head_record;
  logic                        head_record_valid;
  logic                        status_pass;
  logic                        trace_start;

  assign head_decoded = (jobq_trace_token.err == ERR_NONE);

  always_comb begin
    head_record       = '0;
    head_record_valid = 1'b0;
    for (int b = 0; b < TBUFS; b++) begin
      if (jobq_trace_token.tbuf == TBUF_W'(b)) begin
        head_record       = tbufs_trace_record[b];
        head_record_valid = tbufs_trace_record_valid[b];
      end
    end
  end

  // A status-only token passes straight to the send queue
  assign status_pass = (state_q == TRACE_IDLE) && jobq_trace_valid && !head_decoded &&
                       send_trace_room;
  assign trace_start = (state_q == TRACE_IDLE) && jobq_trace_valid && head_decoded &&
                       head_record_valid && !half_busy_q[half_next_q];

  assign trace_jobq_pop = status_pass || trace_start;

  // ===========================================================================
  // Row reads
  // ===========================================================================

  polar_egress_job_t              job_q;
  logic              [TBUF_W-1:0] job_tbuf_q;
  logic              [   K_W-1:0] row_q;
  logic                           read_last;
  logic                           rd_valid_e1;
  logic              [   K_W-1:0] rd_row_e1;
  logic                           drain_last;
  logic                           job_push;

  assign read_last  = (row_q == '0);
  assign drain_last = rd_valid_e1 && (rd_row_e1 == '0);
  assign job_push   = (state_q == TRACE_DONE) && send_trace_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRACE_IDLE;
    end else begin
      case (state_q)
        TRACE_IDLE: begin
          if (trace_start) state_q <= TRACE_READ;
        end
        TRACE_READ: begin
          if (read_last) state_q <= TRACE_DRAIN;
        end
        TRACE_DRAIN: begin
          if (drain_last) state_q <= TRACE_DONE;
        end
        TRACE_DONE: begin
          if (job_push) state_q <= TRACE_IDLE;
        end
        default: state_q <= TRACE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (trace_start) begin
      job_q.tag      <= jobq_trace_token.tag;
      job_q.err      <= ERR_NONE;
      job_q.a        <= jobq_trace_token.a;
      job_q.list_log <= jobq_trace_token.list_log;
      job_q.half     <= half_next_q;
      job_q.crc_pass <= head_record.crc_pass;
      job_q.rank     <= head_record.rank;
      job_q.metric   <= head_record.metric;
      job_tbuf_q     <= jobq_trace_token.tbuf;
      row_q          <= jobq_trace_token.k - 1'b1;
    end else if (state_q == TRACE_READ) begin
      row_q <= row_q - 1'b1;
    end
  end

  assign trace_tbufs_rd_valid = (state_q == TRACE_READ);
  assign trace_tbufs_rd_buf   = job_tbuf_q;
  assign trace_tbufs_rd_row   = row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_e1 <= 1'b0;
    end else begin
      rd_valid_e1 <= trace_tbufs_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_tbufs_rd_valid) begin
      rd_row_e1 <= row_q;
    end
  end

  // ===========================================================================
  // Path walk
  // ===========================================================================

  // The entry of the current slot gives the bit of this row and the slot of
  // the row below, so the slot register closes a loop through the RAM output
  logic            [ SLOT_W-1:0] slot_q;
  polar_tb_entry_t               entry_e1;
  logic                          bit_valid_e2;
  logic            [PHALF_W-1:0] bit_half_e2;
  logic            [    A_W-1:0] bit_index_e2;
  logic                          bit_value_e2;

  always_comb begin
    entry_e1 = '0;
    for (int s = 0; s < L_MAX; s++) begin
      if (slot_q == SLOT_W'(s)) begin
        entry_e1 = tbufs_trace_rd_data[s*TB_ENTRY_W+:TB_ENTRY_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trace_start) begin
      slot_q <= head_record.slot;
    end else if (rd_valid_e1) begin
      slot_q <= entry_e1.parent;
    end
  end

  // Rows at and above A hold the CRC bits, which are not sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_valid_e2 <= 1'b0;
    end else begin
      bit_valid_e2 <= rd_valid_e1 && (rd_row_e1 < K_W'(job_q.a));
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_e1) begin
      bit_half_e2  <= job_q.half;
      bit_index_e2 <= A_W'(rd_row_e1);
      bit_value_e2 <= entry_e1.bit_value;
    end
  end

  assign trace_send_half_wr_valid = bit_valid_e2;
  assign trace_send_half_wr_half  = bit_half_e2;
  assign trace_send_half_wr_index = bit_index_e2;
  assign trace_send_half_wr_bit   = bit_value_e2;

  // ===========================================================================
  // Buffer release and hand-off
  // ===========================================================================

  logic              free_valid_q;
  logic [TBUF_W-1:0] free_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= drain_last;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_last) begin
      free_buf_q <= job_tbuf_q;
    end
  end

  assign trace_tbufs_free_valid = free_valid_q;
  assign trace_tbufs_free_buf   = free_buf_q;

  // Halves are taken round robin and freed in the same order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_busy_q <= '0;
      half_next_q <= '0;
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        if (trace_start && (half_next_q == PHALF_W'(h))) begin
          half_busy_q[h] <= 1'b1;
        end else if (send_trace_half_free_valid && (send_trace_half_free_half == PHALF_W'(h))) begin
          half_busy_q[h] <= 1'b0;
        end
      end
      if (trace_start) begin
        half_next_q <= (half_next_q == PHALF_W'(HALVES - 1)) ? '0 : half_next_q + 1'b1;
      end
    end
  end

  always_comb begin
    trace_send_job_valid = status_pass || job_push;
    trace_send_job       = job_q;
    if (status_pass) begin
      trace_send_job     = '0;
      trace_send_job.tag = jobq_trace_token.tag;
      trace_send_job.err = jobq_trace_token.err;
    end
  end

endmodule
