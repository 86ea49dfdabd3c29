// =============================================================================
// dzg_ldpc_egress_pack.sv : job queue, hard-bit packer, status beats
// =============================================================================

module dzg_ldpc_egress_pack
  import dzg_ldpc_pkg::*;
#(
    parameter  int OUT_DEPTH = 4,
    parameter  int HB_ADDR_W = 6,
    localparam int COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // job records, in job order
    input  logic                          read_pack_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ldpc_job_end_t                 ctrl_egress_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          read_pack_half,
    output logic                          pack_read_room,
    // halves
    input  logic          [          1:0] read_pack_full,
    output logic                          pack_read_release,
    output logic                          pack_read_release_half,
    output logic                          pack_hb_rd_en,
    output logic          [HB_ADDR_W-1:0] pack_hb_rd_addr,
    input  logic          [    Z_MAX-1:0] hb_pack_rd_data,
    // beats
    output logic                          pack_out_push,
    output logic          [         63:0] pack_out_data,
    output logic                          pack_out_status,
    output logic                          pack_out_first,
    output logic          [    TAG_W-1:0] pack_out_tag,
    output logic          [  FIELD_W-1:0] pack_out_z_field,
    output logic          [  FIELD_W-1:0] pack_out_f_field,
    input  logic          [  COUNT_W-1:0] out_pack_count
);

  localparam int BEAT_W    = 64;
  localparam int LEN_W     = $clog2(BEAT_W + 1);
  localparam int FILL_W    = $clog2(BEAT_W);
  localparam int ROW_W     = HB_ADDR_W - 1;
  localparam int SEGS      = (Z_MAX + BEAT_W - 1) / BEAT_W;
  localparam int ROW_PAD_W = SEGS * BEAT_W + BEAT_W;
  localparam int SEG_SEL_W = Z_W - FILL_W;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  localparam int JOBS      = 4;
  localparam int JOB_PTR_W = $clog2(JOBS);

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] z_field;
    logic [FIELD_W-1:0] f_field;
    logic [ERR_W-1:0]   err;
    logic               bg;
    logic [Z_W-1:0]     z;
    logic [K_W-1:0]     k_prime;
    logic [ITER_W-1:0]  iterations;
    logic               converged;
    logic [1:0]         crc_sel;
    logic               half;
  } pack_job_t;

  pack_job_t                 job_fifo_q       [JOBS];
  logic      [JOB_PTR_W-1:0] job_wr_ptr_q;
  logic      [JOB_PTR_W-1:0] job_rd_ptr_q;
  logic      [  JOB_PTR_W:0] job_count_q;
  pack_job_t                 job_head;
  logic                      job_head_decoded;
  logic                      job_pop;

  assign job_head         = job_fifo_q[job_rd_ptr_q];
  assign job_head_decoded = (job_head.err == ERR_NONE);
  assign pack_read_room   = (job_count_q != (JOB_PTR_W + 1)'(JOBS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
      job_count_q  <= '0;
    end else begin
      job_wr_ptr_q <= job_wr_ptr_q + JOB_PTR_W'(read_pack_push);
      job_rd_ptr_q <= job_rd_ptr_q + JOB_PTR_W'(job_pop);
      job_count_q  <= job_count_q + (JOB_PTR_W + 1)'(read_pack_push) - (JOB_PTR_W + 1)'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pack_push) begin
      job_fifo_q[job_wr_ptr_q] <= '{
          tag: ctrl_egress_job.tag,
          z_field: ctrl_egress_job.z_field,
          f_field: ctrl_egress_job.f_field,
          err: ctrl_egress_job.err,
          bg: ctrl_egress_job.bg,
          z: ctrl_egress_job.z,
          k_prime: ctrl_egress_job.k_prime,
          iterations: ctrl_egress_job.iterations,
          converged: ctrl_egress_job.converged,
          crc_sel: ctrl_egress_job.crc_sel,
          half: read_pack_half
      };
    end
  end

  // ===========================================================================
  // Job sequencing
  // ===========================================================================

  typedef enum logic [2:0] {
    PACK_IDLE   = 3'd0,
    PACK_PRIME  = 3'd1,
    PACK_WALK   = 3'd2,
    PACK_FLUSH  = 3'd3,
    PACK_STATUS = 3'd4
  } pack_state_e;

  pack_state_e pack_state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  pack_job_t   job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        chunk_valid_s1_q;
  logic        chunk_valid_s2_q;
  logic        crc_pack_busy;
  logic        crc_pack_zero;
  logic        credit;
  logic        issue;
  logic        status_push;
  logic        walk_last;
  logic        walk_flush;

  // Every chunk in flight may push one beat
  assign credit = (LEN_W'(out_pack_count) + LEN_W'(chunk_valid_s1_q) + LEN_W'(chunk_valid_s2_q)) <
                  LEN_W'(OUT_DEPTH);

  assign job_pop     = (pack_state_q == PACK_IDLE) && (job_count_q != '0) &&
                       (!job_head_decoded || read_pack_full[job_head.half]);
  assign issue       = ((pack_state_q == PACK_WALK) || (pack_state_q == PACK_FLUSH)) && credit;
  assign status_push = (pack_state_q == PACK_STATUS) && !chunk_valid_s1_q && !chunk_valid_s2_q &&
                       !crc_pack_busy && (out_pack_count < COUNT_W'(OUT_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_state_q <= PACK_IDLE;
    end else begin
      case (pack_state_q)
        PACK_IDLE: begin
          if (job_pop) pack_state_q <= job_head_decoded ? PACK_PRIME : PACK_STATUS;
        end
        PACK_PRIME: pack_state_q <= PACK_WALK;
        PACK_WALK: begin
          if (issue && walk_last) pack_state_q <= walk_flush ? PACK_FLUSH : PACK_STATUS;
        end
        PACK_FLUSH: begin
          if (issue) pack_state_q <= PACK_STATUS;
        end
        PACK_STATUS: begin
          if (status_push) pack_state_q <= PACK_IDLE;
        end
        default: pack_state_q <= PACK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) job_q <= job_head;
  end

  // ===========================================================================
  // Natural-order walk
  // ===========================================================================

  // Row r holds bits r Z to r Z + Z - 1. At Z of 64 and above a chunk is the
  // next 64 bits, the end of one row and the start of the next at most, so
  // the accumulator stays empty. Below 64 a chunk is one whole row.
  logic [ ROW_W-1:0] walk_row_q;
  logic [   Z_W-1:0] walk_pos_q;
  logic [   K_W-1:0] walk_left_q;
  logic [FILL_W-1:0] walk_fill_q;
  logic              walk_wide_q;
  logic [ Z_MAX-1:0] row_cur_q;

  logic [ LEN_W-1:0] walk_len;
  logic [ LEN_W-1:0] walk_take;
  logic [     Z_W:0] walk_pos_end;
  logic              walk_advance;
  logic              walk_cross;
  logic [FILL_W-1:0] walk_cross_shift;
  logic [   LEN_W:0] walk_sum;
  logic              walk_emit;
  logic [   ROW_W:0] walk_prefetch_row;
  logic              walk_prefetch;
  logic [   ROW_W:0] job_kb;

  assign job_kb           = job_q.bg ? (ROW_W + 1)'(KB_BG2) : (ROW_W + 1)'(KB_BG1);
  assign walk_len         = walk_wide_q ? LEN_W'(BEAT_W) : LEN_W'(job_q.z);
  assign walk_last        = (pack_state_q == PACK_WALK) && (walk_left_q <= K_W'(walk_len));
  assign walk_take        = walk_last ? LEN_W'(walk_left_q) : walk_len;
  assign walk_pos_end     = (Z_W + 1)'(walk_pos_q) + (Z_W + 1)'(walk_len);
  assign walk_advance     = walk_pos_end >= (Z_W + 1)'(job_q.z);
  assign walk_cross       = walk_wide_q && (walk_pos_end > (Z_W + 1)'(job_q.z));
  assign walk_cross_shift = FILL_W'(job_q.z - walk_pos_q);
  assign walk_sum         = (LEN_W + 1)'(walk_fill_q) + (LEN_W + 1)'(walk_take);
  assign walk_emit        = (walk_sum >= (LEN_W + 1)'(BEAT_W)) || walk_last;
  assign walk_flush       = walk_last && (walk_sum > (LEN_W + 1)'(BEAT_W));

  // Rows are read ahead while the job still needs them
  assign walk_prefetch_row = (ROW_W + 1)'(walk_row_q) + (ROW_W + 1)'(2);
  assign walk_prefetch     = (pack_state_q == PACK_WALK) && issue && walk_advance && !walk_last &&
                             (walk_prefetch_row < job_kb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row_q  <= '0;
      walk_pos_q  <= '0;
      walk_left_q <= '0;
      walk_fill_q <= '0;
      walk_wide_q <= 1'b0;
    end else if (job_pop) begin
      walk_row_q  <= '0;
      walk_pos_q  <= '0;
      walk_left_q <= job_head.k_prime;
      walk_fill_q <= '0;
      walk_wide_q <= (job_head.z >= Z_W'(BEAT_W));
    end else if (issue && (pack_state_q == PACK_WALK)) begin
      walk_left_q <= walk_left_q - K_W'(walk_take);
      walk_fill_q <= FILL_W'(walk_sum);
      if (walk_advance) begin
        walk_row_q <= walk_row_q + 1'b1;
        walk_pos_q <= Z_W'(walk_pos_end - (Z_W + 1)'(job_q.z));
      end else begin
        walk_pos_q <= Z_W'(walk_pos_end);
      end
    end
  end

  // Current row. The RAM output holds the next one until the next read.
  always_ff @(posedge clk) begin
    if ((pack_state_q == PACK_PRIME) || ((pack_state_q == PACK_WALK) && issue && walk_advance)) begin
      row_cur_q <= hb_pack_rd_data;
    end
  end

  always_comb begin
    pack_hb_rd_en   = 1'b0;
    pack_hb_rd_addr = {job_q.half, ROW_W'(1)};
    if (job_pop && job_head_decoded) begin
      pack_hb_rd_en   = 1'b1;
      pack_hb_rd_addr = {job_head.half, ROW_W'(0)};
    end else if (pack_state_q == PACK_PRIME) begin
      pack_hb_rd_en = 1'b1;
    end else if (walk_prefetch) begin
      pack_hb_rd_en   = 1'b1;
      pack_hb_rd_addr = {job_q.half, ROW_W'(walk_prefetch_row)};
    end
  end

  assign pack_read_release      = issue && walk_last;
  assign pack_read_release_half = job_q.half;

  // ===========================================================================
  // Chunk extraction
  // ===========================================================================

  logic [ROW_PAD_W-1:0] row_pad;
  logic [   BEAT_W-1:0] next_low;
  logic [ 2*BEAT_W-1:0] seg_s0;
  logic [ 2*BEAT_W-1:0] seg_s1_q;
  logic [   BEAT_W-1:0] next_s1_q;
  logic [   FILL_W-1:0] shift_s1_q;
  logic                 cross_s1_q;
  logic [   FILL_W-1:0] cross_shift_s1_q;
  logic [    LEN_W-1:0] take_s1_q;
  logic [   FILL_W-1:0] fill_s1_q;
  logic                 emit_s1_q;

  assign row_pad = ROW_PAD_W'(row_cur_q);

  if (Z_MAX >= BEAT_W) begin : g_next_wide
    assign next_low = hb_pack_rd_data[BEAT_W-1:0];
  end else begin : g_next_narrow
    assign next_low = BEAT_W'(hb_pack_rd_data);
  end

  // 128-bit segment at the 64-bit word of the position
  always_comb begin
    seg_s0 = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (walk_pos_q[Z_W-1:FILL_W] == SEG_SEL_W'(s)) seg_s0 = row_pad[s*BEAT_W+:2*BEAT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chunk_valid_s1_q <= 1'b0;
    else chunk_valid_s1_q <= issue;
  end

  // A flush chunk takes no bits and pushes what the accumulator holds
  always_ff @(posedge clk) begin
    if (issue) begin
      seg_s1_q         <= seg_s0;
      next_s1_q        <= next_low;
      shift_s1_q       <= walk_pos_q[FILL_W-1:0];
      cross_s1_q       <= walk_cross && (pack_state_q == PACK_WALK);
      cross_shift_s1_q <= walk_cross_shift;
      take_s1_q        <= (pack_state_q == PACK_WALK) ? walk_take : '0;
      fill_s1_q        <= walk_fill_q;
      emit_s1_q        <= walk_emit || (pack_state_q == PACK_FLUSH);
    end
  end

  // Window shift, next-row part and length mask
  logic [BEAT_W-1:0] seg_shifted_s1;
  logic [BEAT_W-1:0] next_part_s1;
  logic [BEAT_W-1:0] take_mask_s1;
  logic [BEAT_W-1:0] bits_s2_q;
  logic [FILL_W-1:0] fill_s2_q;
  logic              emit_s2_q;

  always_comb begin
    seg_shifted_s1 = BEAT_W'(seg_s1_q >> shift_s1_q);
    next_part_s1   = cross_s1_q ? (next_s1_q << cross_shift_s1_q) : '0;
    for (int i = 0; i < BEAT_W; i++) take_mask_s1[i] = (LEN_W'(i) < take_s1_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chunk_valid_s2_q <= 1'b0;
    else chunk_valid_s2_q <= chunk_valid_s1_q;
  end

  always_ff @(posedge clk) begin
    if (chunk_valid_s1_q) begin
      bits_s2_q <= (seg_shifted_s1 | next_part_s1) & take_mask_s1;
      fill_s2_q <= fill_s1_q;
      emit_s2_q <= emit_s1_q;
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic [  BEAT_W-2:0] acc_q;
  logic [2*BEAT_W-2:0] acc_wide;
  logic                beat_push;
  logic                first_pending_q;

  assign acc_wide  = {{BEAT_W{1'b0}}, acc_q} | ({{(BEAT_W - 1) {1'b0}}, bits_s2_q} << fill_s2_q);
  assign beat_push = chunk_valid_s2_q && emit_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (chunk_valid_s2_q) begin
      acc_q <= emit_s2_q ? acc_wide[2*BEAT_W-2:BEAT_W] : acc_wide[BEAT_W-2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_pending_q <= 1'b0;
    else if (job_pop) first_pending_q <= job_head_decoded;
    else if (beat_push) first_pending_q <= 1'b0;
  end

  // ===========================================================================
  // CRC and status
  // ===========================================================================

  logic         job_decoded;
  ldpc_status_t status_word;

  assign job_decoded = (job_q.err == ERR_NONE);

  dzg_ldpc_egress_crc u_crc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pack_crc_start      (job_pop && job_head_decoded),
      .pack_crc_sel        (job_head.crc_sel),
      .pack_crc_block_valid(beat_push),
      .pack_crc_block      (acc_wide[BEAT_W-1:0]),
      .crc_pack_busy       (crc_pack_busy),
      .crc_pack_zero       (crc_pack_zero)
  );

  // Rejected jobs report no iterations and no CRC verdict
  always_comb begin
    status_word         = '0;
    status_word.tag     = job_q.tag;
    status_word.err     = job_q.err;
    status_word.z_field = job_q.z_field;
    status_word.f_field = job_q.f_field;
    if (job_decoded) begin
      status_word.iterations  = job_q.iterations;
      status_word.converged   = job_q.converged;
      status_word.crc_checked = (job_q.crc_sel != CRC_NONE);
      status_word.crc_pass    = status_word.crc_checked && crc_pack_zero;
    end
  end

  assign pack_out_push    = beat_push || status_push;
  assign pack_out_data    = status_push ? BEAT_W'(status_word) : acc_wide[BEAT_W-1:0];
  assign pack_out_status  = status_push;
  assign pack_out_first   = beat_push && first_pending_q;
  assign pack_out_tag     = job_q.tag;
  assign pack_out_z_field = job_q.z_field;
  assign pack_out_f_field = job_q.f_field;

endmodule
