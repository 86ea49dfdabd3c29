// =============================================================================
// dzg_ldpc_shift_checker.sv : rotator input range, latency and result checks
// =============================================================================

module dzg_ldpc_shift_checker
  import dzg_ldpc_pkg::*;
#(
    parameter int LANES     = Z_MAX,
    parameter int LANE_BITS = APP_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic [        SHIFT_W-1:0] in_delta,
    input logic [            Z_W-1:0] in_z,
    input logic [LANES*LANE_BITS-1:0] in_data,
    input logic                       out_valid,
    input logic [LANES*LANE_BITS-1:0] out_data
);

  typedef logic [LANES-1:0][LANE_BITS-1:0] word_t;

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
  // Input range
  // ===========================================================================

  a_z_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      in_valid |-> (in_z >= 1) && (int'(in_z) <= LANES))
  else $error("shift: z %0d outside 1..%0d", in_z, LANES);

  a_delta_range :
  assert property (@(posedge clk) disable iff (!checks_on) in_valid |-> in_delta < in_z)
  else $error("shift: delta %0d not below z %0d", in_delta, in_z);

  // ===========================================================================
  // Expected word and latency
  // ===========================================================================

  word_t               expect_word;
  logic  [SHIFT_LAT:1] valid_d;
  word_t [SHIFT_LAT:1] expect_d;

  always_comb begin
    word_t source;
    int    from;
    source = word_t'(in_data);
    for (int i = 0; i < LANES; i++) begin
      expect_word[i] = '0;
      if (i < int'(in_z)) begin
        from = i + int'(in_delta);
        if (from >= int'(in_z)) from -= int'(in_z);
        if (from < LANES) expect_word[i] = source[from];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[SHIFT_LAT-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_d <= {expect_d[SHIFT_LAT-1:1], expect_word};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!checks_on) out_valid == valid_d[SHIFT_LAT])
  else $error("shift: out_valid %b, expected %b", out_valid, valid_d[SHIFT_LAT]);

  a_result :
  assert property (@(posedge clk) disable iff (!checks_on)
      out_valid |-> out_data == expect_d[SHIFT_LAT])
  else $error("shift: rotated word differs from the expected word");

endmodule

bind dzg_ldpc_shift dzg_ldpc_shift_checker #(
    .LANES    (LANES),
    .LANE_BITS(LANE_BITS)
) u_shift_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_delta (in_delta),
    .in_z     (in_z),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
