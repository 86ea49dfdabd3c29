// =============================================================================
// dzg_xbar_checker.sv : crossbar permutation, fold and latency checks
// =============================================================================

module dzg_xbar_checker
  import dzg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input lanes_t                 qpp_all_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input ext_word_t [    NW-1:0] extmem_xbar_rd_data,
    input ext_word_t [    NW-1:0] xbar_siso_rd_data,
    input lanes_t                 qpp_xbar_wr,
    input ext_word_t [    NW-1:0] siso_xbar_wr_data,
    input logic                   xbar_extmem_wr_valid,
    input logic      [GROUPS-1:0] xbar_extmem_wr_group_en,
    input logic      [ ROW_W-1:0] xbar_extmem_wr_row,
    input ext_word_t [    NW-1:0] xbar_extmem_wr_data
);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  // ===========================================================================
  // Write lanes, structure
  // ===========================================================================

  int   wr_workers;
  int   wr_n_log2;
  logic wr_active_prefix;
  logic wr_lanes_unique;
  logic wr_lanes_in_fold;
  logic wr_lanes_enabled;
  logic wr_groups_in_fold;

  always_comb begin
    wr_workers = 0;
    for (int j = 0; j < NW; j++) begin
      wr_workers += int'(qpp_xbar_wr.active[j]);
    end

    wr_n_log2        = 0;
    wr_active_prefix = 1'b0;
    for (int n = 0; (1 << n) <= NW; n++) begin
      if (qpp_xbar_wr.active == NW'((64'd1 << (1 << n)) - 64'd1)) begin
        wr_active_prefix = 1'b1;
        wr_n_log2        = n;
      end
    end

    wr_lanes_unique  = 1'b1;
    wr_lanes_in_fold = 1'b1;
    wr_lanes_enabled = 1'b1;
    for (int j = 0; j < NW; j++) begin
      if (qpp_xbar_wr.active[j]) begin
        for (int m = j + 1; m < NW; m++) begin
          if (qpp_xbar_wr.active[m] && (qpp_xbar_wr.lane[m] == qpp_xbar_wr.lane[j])) begin
            wr_lanes_unique = 1'b0;
          end
        end
        if ((int'(qpp_xbar_wr.lane[j]) >> wr_n_log2) != int'(qpp_xbar_wr.fold)) begin
          wr_lanes_in_fold = 1'b0;
        end
        if (!qpp_xbar_wr.group_en[int'(qpp_xbar_wr.lane[j])/GROUP_SIZE]) begin
          wr_lanes_enabled = 1'b0;
        end
      end
    end

    // Below GROUP_SIZE workers only group 0 of fold 0 may be enabled
    wr_groups_in_fold = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      if (qpp_xbar_wr.group_en[g]) begin
        if (wr_workers < GROUP_SIZE) begin
          if ((g != 0) || (qpp_xbar_wr.fold != '0)) wr_groups_in_fold = 1'b0;
        end else begin
          for (int k = 0; k < GROUP_SIZE; k++) begin
            if (((g * GROUP_SIZE + k) >> wr_n_log2) != int'(qpp_xbar_wr.fold)) begin
              wr_groups_in_fold = 1'b0;
            end
          end
        end
      end
    end
  end

  a_wr_active_prefix :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_active_prefix)
  else $error("xbar: write active mask %h is not 2^n - 1", qpp_xbar_wr.active);

  a_wr_bijection :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_lanes_unique)
  else $error("xbar: two active workers write the same lane");

  a_wr_lane_fold :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_lanes_in_fold)
  else $error("xbar: a write lane lies outside fold %0d", qpp_xbar_wr.fold);

  a_wr_lane_enabled :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_lanes_enabled)
  else $error("xbar: a write lane lies in a disabled group");

  a_wr_group_fold :
  assert property (@(posedge clk) disable iff (!checks_on) !qpp_xbar_wr.valid || wr_groups_in_fold)
  else $error("xbar: enabled group holds lanes of another fold");

  // ===========================================================================
  // Write path, expected lanes and latency
  // ===========================================================================

  ext_word_t [       NW-1:0]             wr_expect_d0;
  logic      [XBAR_WR_LAT:1]             wr_valid_d;
  ext_word_t [XBAR_WR_LAT:1][    NW-1:0] wr_expect_d;
  logic      [XBAR_WR_LAT:1][ ROW_W-1:0] wr_row_d;
  logic      [XBAR_WR_LAT:1][GROUPS-1:0] wr_group_en_d;
  logic                                  wr_out_match;

  always_comb begin
    wr_expect_d0 = '0;
    for (int j = 0; j < NW; j++) begin
      if (qpp_xbar_wr.active[j]) wr_expect_d0[qpp_xbar_wr.lane[j]] = siso_xbar_wr_data[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_d <= '0;
    end else begin
      wr_valid_d <= {wr_valid_d[XBAR_WR_LAT-1:1], qpp_xbar_wr.valid};
    end
  end

  always_ff @(posedge clk) begin
    wr_expect_d   <= {wr_expect_d[XBAR_WR_LAT-1:1], wr_expect_d0};
    wr_row_d      <= {wr_row_d[XBAR_WR_LAT-1:1], qpp_xbar_wr.row};
    wr_group_en_d <= {wr_group_en_d[XBAR_WR_LAT-1:1], qpp_xbar_wr.group_en};
  end

  assign wr_out_match = (xbar_extmem_wr_row == wr_row_d[XBAR_WR_LAT]) &&
      (xbar_extmem_wr_group_en == wr_group_en_d[XBAR_WR_LAT]) &&
      (xbar_extmem_wr_data == wr_expect_d[XBAR_WR_LAT]);

  a_wr_valid_latency :
  assert property (@(posedge clk) disable iff (!checks_on) (xbar_extmem_wr_valid == wr_valid_d[XBAR_WR_LAT]))
  else $error("xbar: write valid is not XBAR_WR_LAT after the write lanes");

  a_wr_data :
  assert property (@(posedge clk) disable iff (!checks_on) !wr_valid_d[XBAR_WR_LAT] || wr_out_match)
  else $error("xbar: write lanes, row or groups differ from the permuted input");

  // ===========================================================================
  // Read path, expected words and latency
  // ===========================================================================

  logic                                  rd_valid_d1;
  logic      [       NW-1:0]             rd_active_d1;
  logic      [       NW-1:0][LANE_W-1:0] rd_lane_d1;
  ext_word_t [       NW-1:0]             rd_expect_d0;
  logic      [XBAR_RD_LAT:1]             rd_valid_d;
  logic      [XBAR_RD_LAT:1][    NW-1:0] rd_active_d;
  ext_word_t [XBAR_RD_LAT:1][    NW-1:0] rd_expect_d;
  logic                                  rd_out_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_d1 <= 1'b0;
      rd_valid_d  <= '0;
    end else begin
      rd_valid_d1 <= qpp_all_rd.valid;
      rd_valid_d  <= {rd_valid_d[XBAR_RD_LAT-1:1], rd_valid_d1};
    end
  end

  always_ff @(posedge clk) begin
    rd_active_d1 <= qpp_all_rd.active;
    rd_lane_d1   <= qpp_all_rd.lane;
    rd_active_d  <= {rd_active_d[XBAR_RD_LAT-1:1], rd_active_d1};
    rd_expect_d  <= {rd_expect_d[XBAR_RD_LAT-1:1], rd_expect_d0};
  end

  always_comb begin
    for (int i = 0; i < NW; i++) begin
      rd_expect_d0[i] = extmem_xbar_rd_data[rd_lane_d1[i]];
    end
  end

  always_comb begin
    rd_out_match = 1'b1;
    for (int i = 0; i < NW; i++) begin
      if (rd_active_d[XBAR_RD_LAT][i] &&
          (xbar_siso_rd_data[i] != rd_expect_d[XBAR_RD_LAT][i])) begin
        rd_out_match = 1'b0;
      end
    end
  end

  a_rd_data :
  assert property (@(posedge clk) disable iff (!checks_on) !rd_valid_d[XBAR_RD_LAT] || rd_out_match)
  else $error("xbar: an active worker did not get its lane XBAR_RD_LAT after the data");

endmodule

bind dzg_xbar dzg_xbar_checker u_xbar_checker (.*);
