// =============================================================================
// dzg_ldpc_ingress_pack.sv : LLR placement into Z-lane column words
// =============================================================================

module dzg_ldpc_ingress_pack
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          slice_valid_s1,
    input logic [BEAT_LLRS*LLR_IN_W-1:0] slice_llrs_s1,
    input logic [                   4:0] slice_fill_start_s1,
    input logic [                   4:0] slice_fill_end_s1,
    input logic [                   3:0] slice_rot_cur_s1,
    input logic [                   3:0] slice_rot_next_s1,
    input logic [               Z_W-1:0] slice_lane_s1,
    input logic [                   4:0] slice_cur_count_s1,
    input logic [                   4:0] slice_next_count_s1,
    input logic                          stage_sel_s1,

    input logic             col_valid_s1,
    input logic             col_bank_s1,
    input logic [COL_W-1:0] col_index_s1,

    input logic           job_start_s1,
    input logic [Z_W-1:0] job_z_s1,
    input logic           job_commit_s1,

    output logic              ingress_appmem_wr_valid,
    output logic              ingress_appmem_wr_bank,
    output logic [ COL_W-1:0] ingress_appmem_wr_col,
    output logic [WORD_W-1:0] ingress_appmem_wr_data,
    output logic              pack_commit_s4
);

  localparam int ROT_LANES = (Z_MAX < BEAT_LLRS) ? Z_MAX : BEAT_LLRS;
  localparam int GROUP_W = Z_W - 4;
  localparam int WINDOW_W = 2 * BEAT_LLRS;
  localparam logic signed [LLR_IN_W-1:0] LLR_HIGH = LLR_IN_W'(CH_MAX);
  localparam logic signed [LLR_IN_W-1:0] LLR_LOW = LLR_IN_W'(-CH_MAX);

  // ===========================================================================
  // Channel values, rotation and lane enables (S2)
  // ===========================================================================

  logic [BEAT_LLRS-1:0][CH_W-1:0] beat_ch;
  logic [ROT_LANES-1:0][CH_W-1:0] cur_rot;
  logic [ROT_LANES-1:0][CH_W-1:0] next_rot;
  logic [ WINDOW_W-1:0]           cur_window;
  logic [  GROUP_W-1:0]           cur_group;
  logic [    Z_MAX-1:0]           cur_en;
  logic [    Z_MAX-1:0]           next_en;

  always_comb begin
    for (int k = 0; k < BEAT_LLRS; k++) begin
      logic signed [LLR_IN_W-1:0] raw;
      raw = slice_llrs_s1[k*LLR_IN_W+:LLR_IN_W];
      if ((5'(k) >= slice_fill_start_s1) && (5'(k) < slice_fill_end_s1)) begin
        beat_ch[k] = CH_W'(CH_MAX);
      end else if (raw > LLR_HIGH) begin
        beat_ch[k] = CH_W'(CH_MAX);
      end else if (raw < LLR_LOW) begin
        beat_ch[k] = CH_W'(-CH_MAX);
      end else begin
        beat_ch[k] = raw[CH_W-1:0];
      end
    end
  end

  // Lane L of either column takes the rotated LLR of index L mod 16
  always_comb begin
    for (int j = 0; j < ROT_LANES; j++) begin
      cur_rot[j]  = beat_ch[4'(j)+slice_rot_cur_s1];
      next_rot[j] = beat_ch[4'(j)+slice_rot_next_s1];
    end
  end

  // The current column is written from slice_lane_s1 on, in at most two groups of
  // sixteen lanes, and the next column from lane 0 on
  assign cur_window = ((WINDOW_W'(1) << slice_cur_count_s1) - 1'b1) << slice_lane_s1[3:0];
  assign cur_group  = slice_lane_s1[Z_W-1:4];

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      cur_en[lane] = (cur_group == GROUP_W'(lane >> 4)) && cur_window[lane%BEAT_LLRS];
      if ((lane >> 4) > 0) begin
        cur_en[lane] = cur_en[lane] || ((cur_group == GROUP_W'((lane >> 4) - 1))
                                        && cur_window[BEAT_LLRS+lane%BEAT_LLRS]);
      end
      next_en[lane] = (lane < BEAT_LLRS) && (5'(lane) < slice_next_count_s1);
    end
  end

  logic                           slice_valid_s2;
  logic [    Z_MAX-1:0]           stage_a_en_s2;
  logic [    Z_MAX-1:0]           stage_b_en_s2;
  logic [ROT_LANES-1:0][CH_W-1:0] stage_a_llrs_s2;
  logic [ROT_LANES-1:0][CH_W-1:0] stage_b_llrs_s2;
  logic                           col_valid_s2;
  logic                           col_bank_s2;
  logic [    COL_W-1:0]           col_index_s2;
  logic                           col_sel_s2;
  logic                           job_start_s2;
  logic [      Z_W-1:0]           job_z_s2;
  logic                           job_commit_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_s2 <= 1'b0;
      col_valid_s2   <= 1'b0;
      job_start_s2   <= 1'b0;
      job_commit_s2  <= 1'b0;
    end else begin
      slice_valid_s2 <= slice_valid_s1;
      col_valid_s2   <= col_valid_s1;
      job_start_s2   <= job_start_s1;
      job_commit_s2  <= job_commit_s1;
    end
  end

  // stage_sel_s1 names the staging register that holds the current column
  always_ff @(posedge clk) begin
    if (slice_valid_s1) begin
      stage_a_en_s2   <= stage_sel_s1 ? next_en : cur_en;
      stage_b_en_s2   <= stage_sel_s1 ? cur_en : next_en;
      stage_a_llrs_s2 <= stage_sel_s1 ? next_rot : cur_rot;
      stage_b_llrs_s2 <= stage_sel_s1 ? cur_rot : next_rot;
    end
    if (col_valid_s1) begin
      col_bank_s2  <= col_bank_s1;
      col_index_s2 <= col_index_s1;
      col_sel_s2   <= stage_sel_s1;
    end
    if (job_start_s1) begin
      job_z_s2 <= job_z_s1;
    end
  end

  // ===========================================================================
  // Staging registers (S3)
  // ===========================================================================

  logic [Z_MAX-1:0][CH_W-1:0] stage_a_q;
  logic [Z_MAX-1:0][CH_W-1:0] stage_b_q;
  logic [Z_MAX-1:0]           lane_on_q;
  logic                       col_valid_s3;
  logic                       col_bank_s3;
  logic [COL_W-1:0]           col_index_s3;
  logic                       col_sel_s3;
  logic                       job_commit_s3;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      if (slice_valid_s2 && stage_a_en_s2[lane]) begin
        stage_a_q[lane] <= stage_a_llrs_s2[lane%BEAT_LLRS];
      end
      if (slice_valid_s2 && stage_b_en_s2[lane]) begin
        stage_b_q[lane] <= stage_b_llrs_s2[lane%BEAT_LLRS];
      end
    end
  end

  // The lane mask changes only after the last column of the previous job
  // has left this stage, because the job start follows it in the pipeline.
  always_ff @(posedge clk) begin
    if (job_start_s2) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        lane_on_q[lane] <= (Z_W'(lane) < job_z_s2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s3  <= 1'b0;
      job_commit_s3 <= 1'b0;
    end else begin
      col_valid_s3  <= col_valid_s2;
      job_commit_s3 <= job_commit_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (col_valid_s2) begin
      col_bank_s3  <= col_bank_s2;
      col_index_s3 <= col_index_s2;
      col_sel_s3   <= col_sel_s2;
    end
  end

  // ===========================================================================
  // Column write (S4)
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_appmem_wr_valid <= 1'b0;
      pack_commit_s4          <= 1'b0;
    end else begin
      ingress_appmem_wr_valid <= col_valid_s3;
      pack_commit_s4          <= job_commit_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (col_valid_s3) begin
      ingress_appmem_wr_bank <= col_bank_s3;
      ingress_appmem_wr_col  <= col_index_s3;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        logic [CH_W-1:0] value;
        value = col_sel_s3 ? stage_b_q[lane] : stage_a_q[lane];
        if (!lane_on_q[lane]) begin
          ingress_appmem_wr_data[lane*APP_W+:APP_W] <= '0;
        end else begin
          ingress_appmem_wr_data[lane*APP_W+:APP_W] <= {{(APP_W - CH_W) {value[CH_W-1]}}, value};
        end
      end
    end
  end

endmodule
