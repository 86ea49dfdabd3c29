// =============================================================================
// dzg_xbar.sv : pipelined read and write permutation crossbar
// =============================================================================

module dzg_xbar
  import dzg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lanes_t                 qpp_all_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ext_word_t [    NW-1:0] extmem_xbar_rd_data,
    output ext_word_t [    NW-1:0] xbar_siso_rd_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lanes_t                 qpp_xbar_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ext_word_t [    NW-1:0] siso_xbar_wr_data,
    output logic                   xbar_extmem_wr_valid,
    output logic      [GROUPS-1:0] xbar_extmem_wr_group_en,
    output logic      [ ROW_W-1:0] xbar_extmem_wr_row,
    output ext_word_t [    NW-1:0] xbar_extmem_wr_data
);

  // Both paths split the NW:1 selection at the lane groups: the first stage
  // picks within a group of GROUP_SIZE, the second picks the group.
  localparam int GroupW = $clog2(GROUP_SIZE);

  typedef logic [EXT_WORD_W-1:0] word_bits_t;

  // ===========================================================================
  // Read path, select decode (cycle of qpp_all_rd)
  // ===========================================================================

  logic [NW-1:0][GROUP_SIZE-1:0] rd_member_sel_r0;
  logic [NW-1:0][    GROUPS-1:0] rd_group_sel_r0;
  logic                          rd_valid_r1;
  logic [NW-1:0][GROUP_SIZE-1:0] rd_member_sel_r1;
  logic [NW-1:0][    GROUPS-1:0] rd_group_sel_r1;

  // Inactive workers get no select and read zero
  always_comb begin
    for (int i = 0; i < NW; i++) begin
      for (int k = 0; k < GROUP_SIZE; k++) begin
        rd_member_sel_r0[i][k] = qpp_all_rd.active[i] &&
            ((int'(qpp_all_rd.lane[i]) & (GROUP_SIZE - 1)) == k);
      end
      for (int g = 0; g < GROUPS; g++) begin
        rd_group_sel_r0[i][g] = ((int'(qpp_all_rd.lane[i]) >> GroupW) == g);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_r1 <= 1'b0;
    end else begin
      rd_valid_r1 <= qpp_all_rd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qpp_all_rd.valid) begin
      rd_member_sel_r1 <= rd_member_sel_r0;
      rd_group_sel_r1  <= rd_group_sel_r0;
    end
  end

  // ===========================================================================
  // Read path, select within each lane group (data cycle)
  // ===========================================================================

  logic [NW-1:0][GROUPS-1:0][EXT_WORD_W-1:0] rd_partial_r1;
  logic                                      rd_valid_r2;
  logic [NW-1:0][GROUPS-1:0][EXT_WORD_W-1:0] rd_partial_r2;
  logic [NW-1:0][GROUPS-1:0]                 rd_group_sel_r2;

  always_comb begin
    for (int i = 0; i < NW; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        rd_partial_r1[i][g] = '0;
        for (int k = 0; k < GROUP_SIZE; k++) begin
          rd_partial_r1[i][g] |= word_bits_t'(extmem_xbar_rd_data[g*GROUP_SIZE+k]) &
              {EXT_WORD_W{rd_member_sel_r1[i][k]}};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_r2 <= 1'b0;
    end else begin
      rd_valid_r2 <= rd_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_r1) begin
      rd_partial_r2   <= rd_partial_r1;
      rd_group_sel_r2 <= rd_group_sel_r1;
    end
  end

  // ===========================================================================
  // Read path, select the group
  // ===========================================================================

  logic [NW-1:0][EXT_WORD_W-1:0] rd_word_r2;

  always_comb begin
    for (int i = 0; i < NW; i++) begin
      rd_word_r2[i] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        rd_word_r2[i] |= rd_partial_r2[i][g] & {EXT_WORD_W{rd_group_sel_r2[i][g]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_r2) begin
      for (int i = 0; i < NW; i++) begin
        xbar_siso_rd_data[i] <= ext_word_t'(rd_word_r2[i]);
      end
    end
  end

  // ===========================================================================
  // Write path, inverse match and per-worker-group merge
  // ===========================================================================

  logic [    NW-1:0][    NW-1:0]                 wr_match_w0;
  logic [    NW-1:0][GROUPS-1:0][EXT_WORD_W-1:0] wr_partial_w0;
  logic                                          wr_valid_w1;
  logic [GROUPS-1:0]                             wr_group_en_w1;
  logic [ ROW_W-1:0]                             wr_row_w1;
  logic [    NW-1:0][GROUPS-1:0][EXT_WORD_W-1:0] wr_partial_w1;

  // wr_match_w0[l][j]: active worker j writes lane l
  always_comb begin
    for (int l = 0; l < NW; l++) begin
      for (int j = 0; j < NW; j++) begin
        wr_match_w0[l][j] = qpp_xbar_wr.active[j] && (int'(qpp_xbar_wr.lane[j]) == l);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NW; l++) begin
      for (int h = 0; h < GROUPS; h++) begin
        wr_partial_w0[l][h] = '0;
        for (int k = 0; k < GROUP_SIZE; k++) begin
          wr_partial_w0[l][h] |= word_bits_t'(siso_xbar_wr_data[h*GROUP_SIZE+k]) &
              {EXT_WORD_W{wr_match_w0[l][h*GROUP_SIZE+k]}};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_w1 <= 1'b0;
    end else begin
      wr_valid_w1 <= qpp_xbar_wr.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qpp_xbar_wr.valid) begin
      wr_group_en_w1 <= qpp_xbar_wr.group_en;
      wr_row_w1      <= qpp_xbar_wr.row;
      wr_partial_w1  <= wr_partial_w0;
    end
  end

  // ===========================================================================
  // Write path, merge the worker groups
  // ===========================================================================

  logic [NW-1:0][EXT_WORD_W-1:0] wr_word_w1;

  always_comb begin
    for (int l = 0; l < NW; l++) begin
      wr_word_w1[l] = '0;
      for (int h = 0; h < GROUPS; h++) begin
        wr_word_w1[l] |= wr_partial_w1[l][h];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_extmem_wr_valid <= 1'b0;
    end else begin
      xbar_extmem_wr_valid <= wr_valid_w1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_w1) begin
      xbar_extmem_wr_group_en <= wr_group_en_w1;
      xbar_extmem_wr_row      <= wr_row_w1;
      for (int l = 0; l < NW; l++) begin
        xbar_extmem_wr_data[l] <= ext_word_t'(wr_word_w1[l]);
      end
    end
  end

endmodule
