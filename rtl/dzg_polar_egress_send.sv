// =============================================================================
// dzg_polar_egress_send.sv : payload halves, payload and status beats
// =============================================================================

module dzg_polar_egress_send
  import dzg_polar_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // payload halves
    input  logic                            trace_send_half_wr_valid,
    input  logic              [PHALF_W-1:0] trace_send_half_wr_half,
    input  logic              [    A_W-1:0] trace_send_half_wr_index,
    input  logic                            trace_send_half_wr_bit,
    output logic                            send_trace_half_free_valid,
    output logic              [PHALF_W-1:0] send_trace_half_free_half,
    // jobs, in job order
    input  logic                            trace_send_job_valid,
    input  polar_egress_job_t               trace_send_job,
    output logic                            send_trace_room,
    // beats
    output logic                            send_packer_valid,
    input  logic                            packer_send_ready,
    output logic              [       63:0] send_packer_data,
    output logic                            send_packer_last,
    output logic              [       63:0] send_packer_close_data
);

  localparam int BeatW = 64;
  localparam int PayloadBeats = (A_MAX + BeatW - 1) / BeatW;
  localparam int HalfBits = PayloadBeats * BeatW;
  localparam int BeatIndexW = $clog2(PayloadBeats);
  localparam int BitIndexW = $clog2(BeatW);
  localparam int QueuePtrW = $clog2(JOBQ_DEPTH);

  // ===========================================================================
  // Payload halves
  // ===========================================================================

  logic [HalfBits-1:0] half_q[HALVES];

  always_ff @(posedge clk) begin
    if (trace_send_half_wr_valid) begin
      half_q[trace_send_half_wr_half][trace_send_half_wr_index] <= trace_send_half_wr_bit;
    end
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  polar_egress_job_t                 queue_q        [JOBQ_DEPTH];
  logic              [QueuePtrW-1:0] queue_wr_ptr_q;
  logic              [QueuePtrW-1:0] queue_rd_ptr_q;
  logic              [  QueuePtrW:0] queue_count_q;
  logic                              queue_pop;

  assign send_trace_room = (queue_count_q != (QueuePtrW + 1)'(JOBQ_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      queue_wr_ptr_q <= queue_wr_ptr_q + QueuePtrW'(trace_send_job_valid);
      queue_rd_ptr_q <= queue_rd_ptr_q + QueuePtrW'(queue_pop);
      queue_count_q  <= queue_count_q + (QueuePtrW + 1)'(trace_send_job_valid) -
                        (QueuePtrW + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (trace_send_job_valid) begin
      queue_q[queue_wr_ptr_q] <= trace_send_job;
    end
  end

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================

  typedef enum logic [1:0] {
    SEND_IDLE    = 2'd0,
    SEND_PAYLOAD = 2'd1,
    SEND_STATUS  = 2'd2
  } send_state_e;

  send_state_e                        state_q;
  polar_egress_job_t                  job_q;
  polar_egress_job_t                  queue_head;
  logic              [BeatIndexW-1:0] beat_q;
  logic              [BeatIndexW-1:0] beat_end_q;
  logic              [BeatIndexW-1:0] head_beat_end;
  logic                               beat_take;
  logic                               beat_last;
  logic                               half_free_valid_q;
  logic              [   PHALF_W-1:0] half_free_half_q;

  assign queue_head = queue_q[queue_rd_ptr_q];
  assign head_beat_end = BeatIndexW'((queue_head.a - 1'b1) >> BitIndexW);
  assign beat_take = send_packer_valid && packer_send_ready;
  assign beat_last = (beat_q == beat_end_q);
  assign queue_pop      = ((state_q == SEND_IDLE) || ((state_q == SEND_STATUS) && beat_take)) &&
                          (queue_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEND_IDLE;
    end else begin
      case (state_q)
        SEND_IDLE: begin
          if (queue_pop) state_q <= (queue_head.err == ERR_NONE) ? SEND_PAYLOAD : SEND_STATUS;
        end
        SEND_PAYLOAD: begin
          if (beat_take && beat_last) state_q <= SEND_STATUS;
        end
        SEND_STATUS: begin
          if (queue_pop) state_q <= (queue_head.err == ERR_NONE) ? SEND_PAYLOAD : SEND_STATUS;
          else if (beat_take) state_q <= SEND_IDLE;
        end
        default: state_q <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      job_q      <= queue_head;
      beat_q     <= '0;
      beat_end_q <= head_beat_end;
    end else if ((state_q == SEND_PAYLOAD) && beat_take) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // A half is free once its last beat has gone to the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_free_valid_q <= 1'b0;
    end else begin
      half_free_valid_q <= (state_q == SEND_PAYLOAD) && beat_take && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == SEND_PAYLOAD) && beat_take && beat_last) begin
      half_free_half_q <= job_q.half;
    end
  end

  assign send_trace_half_free_valid = half_free_valid_q;
  assign send_trace_half_free_half  = half_free_half_q;

  // ===========================================================================
  // Beats
  // ===========================================================================

  logic          [         63:0] payload_word;
  logic          [         63:0] tail_mask;
  logic          [BitIndexW-1:0] tail_bits;
  polar_status_t                 status_word;
  polar_status_t                 close_word;

  assign tail_bits = job_q.a[BitIndexW-1:0];

  // Bits past A in the last beat are zero
  always_comb begin
    for (int i = 0; i < BeatW; i++) begin
      tail_mask[i] = !beat_last || (tail_bits == '0) || (BitIndexW'(i) < tail_bits);
    end
    payload_word = half_q[job_q.half][beat_q*BeatW+:BeatW] & tail_mask;
  end

  // A status-only job reports its tag and error code alone
  always_comb begin
    status_word     = '0;
    status_word.tag = job_q.tag;
    status_word.err = job_q.err;
    if (job_q.err == ERR_NONE) begin
      status_word.crc_pass = job_q.crc_pass;
      status_word.rank     = 3'(job_q.rank);
      status_word.list     = 4'(1 << job_q.list_log);
      status_word.metric   = 24'(job_q.metric);
    end

    close_word         = '0;
    close_word.tag     = job_q.tag;
    close_word.aborted = 1'b1;
    close_word.err     = ERR_ABORTED;
  end

  assign send_packer_valid      = (state_q == SEND_PAYLOAD) || (state_q == SEND_STATUS);
  assign send_packer_last       = (state_q == SEND_STATUS);
  assign send_packer_data       = (state_q == SEND_STATUS) ? BeatW'(status_word) : payload_word;
  assign send_packer_close_data = BeatW'(close_word);

endmodule
