// =============================================================================
// dzg_polar_chmem_checker.sv : polar channel bank writes and read rows
// =============================================================================

module dzg_polar_chmem_checker
  import dzg_polar_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ingress_chmem_wr_valid,
    input logic                      ingress_chmem_wr_bank,
    input logic                      ingress_chmem_wr_half,
    input logic [       HBEAT_W-1:0] ingress_chmem_wr_beat,
    input logic [BEAT_LLRS*CH_W-1:0] ingress_chmem_wr_data,
    input logic                      sched_chmem_rd_bank,
    input logic [         ROW_W-1:0] sched_chmem_rd_row,
    input logic [        P*CH_W-1:0] chmem_pe_rd_a,
    input logic [        P*CH_W-1:0] chmem_pe_rd_b
);

  localparam int ROW_LANES = (HALF_VALUES < P) ? HALF_VALUES : P;

  // A random start state is not checked before the first reset
  bit   reset_seen;
  logic checks_live;

  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_live = rst_n && reset_seen;

  // ===========================================================================
  // Writes
  // ===========================================================================

  a_write_known :
  assert property (@(posedge clk) disable iff (!checks_live) !$isunknown(ingress_chmem_wr_valid))
  else $error("polar chmem: write valid unknown");

  a_write_range :
  assert property (@(posedge clk) disable iff (!checks_live) ingress_chmem_wr_valid |-> !$isunknown(
      {ingress_chmem_wr_bank, ingress_chmem_wr_half, ingress_chmem_wr_beat}
  ) && (int'(ingress_chmem_wr_beat) < HALF_BEATS))
  else $error("polar chmem: write address out of range");

  a_write_values :
  assert property (@(posedge clk) disable iff (!checks_live) ingress_chmem_wr_valid |-> !$isunknown(
      ingress_chmem_wr_data
  ))
  else $error("polar chmem: write data unknown");

  // ===========================================================================
  // Shadow copy and read rows
  // ===========================================================================

  // Each lane of a registered row must equal the value last written to its
  // place, read in the cycle before. Places never written are not compared.
  logic [CH_W-1:0] shadow       [ BANKS][HALVES] [HALF_VALUES];
  bit              shadow_set   [ BANKS][HALVES] [HALF_VALUES];
  logic [CH_W-1:0] expected_q   [HALVES][     P];
  bit              compare_q    [HALVES][     P];
  bit              read_known_q;

  initial begin
    foreach (shadow_set[b, h, v]) shadow_set[b][h][v] = 1'b0;
    foreach (compare_q[h, k]) compare_q[h][k] = 1'b0;
    read_known_q = 1'b0;
  end

  always @(posedge clk) begin
    read_known_q <= !$isunknown(
        {sched_chmem_rd_bank, sched_chmem_rd_row}
    ) && (int'(sched_chmem_rd_row) < ROWS_MAX);
    for (int h = 0; h < HALVES; h++) begin
      for (int k = 0; k < P; k++) begin
        int place;
        place = int'(sched_chmem_rd_row) * P + k;
        compare_q[h][k] <= 1'b0;
        if ((k < ROW_LANES) && (place < HALF_VALUES) && !$isunknown(sched_chmem_rd_bank)) begin
          compare_q[h][k]  <= shadow_set[sched_chmem_rd_bank][h][place];
          expected_q[h][k] <= shadow[sched_chmem_rd_bank][h][place];
        end
      end
    end

    if (ingress_chmem_wr_valid && !$isunknown(
            {ingress_chmem_wr_bank, ingress_chmem_wr_half, ingress_chmem_wr_beat}
        ) && (int'(ingress_chmem_wr_beat) < HALF_BEATS)) begin
      for (int k = 0; k < BEAT_LLRS; k++) begin
        int place;
        place = int'(ingress_chmem_wr_beat) * BEAT_LLRS + k;
        shadow[ingress_chmem_wr_bank][ingress_chmem_wr_half][place] <=
            ingress_chmem_wr_data[k*CH_W+:CH_W];
        shadow_set[ingress_chmem_wr_bank][ingress_chmem_wr_half][place] <= 1'b1;
      end
    end
  end

  for (genvar k = 0; k < P; k++) begin : g_lane
    a_read_a :
    assert property (@(posedge clk)
        read_known_q && compare_q[0][k] |-> (chmem_pe_rd_a[k*CH_W+:CH_W] == expected_q[0][k]))
    else $error("polar chmem: half 0 lane %0d does not hold the value written", k);

    a_read_b :
    assert property (@(posedge clk)
        read_known_q && compare_q[1][k] |-> (chmem_pe_rd_b[k*CH_W+:CH_W] == expected_q[1][k]))
    else $error("polar chmem: half 1 lane %0d does not hold the value written", k);
  end

endmodule

bind dzg_polar_chmem dzg_polar_chmem_checker u_chmem_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ingress_chmem_wr_valid(ingress_chmem_wr_valid),
    .ingress_chmem_wr_bank (ingress_chmem_wr_bank),
    .ingress_chmem_wr_half (ingress_chmem_wr_half),
    .ingress_chmem_wr_beat (ingress_chmem_wr_beat),
    .ingress_chmem_wr_data (ingress_chmem_wr_data),
    .sched_chmem_rd_bank   (sched_chmem_rd_bank),
    .sched_chmem_rd_row    (sched_chmem_rd_row),
    .chmem_pe_rd_a         (chmem_pe_rd_a),
    .chmem_pe_rd_b         (chmem_pe_rd_b)
);
