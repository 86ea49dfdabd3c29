// =============================================================================
// dzg_ldpc_shift.sv : cyclic lane rotator over the first z lanes
// =============================================================================

module dzg_ldpc_shift
  import dzg_ldpc_pkg::*;
#(
    parameter int LANES     = Z_MAX,
    parameter int LANE_BITS = APP_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    // Builds of 256 lanes or fewer leave the top delta bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        SHIFT_W-1:0] in_delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            Z_W-1:0] in_z,
    input  logic [LANES*LANE_BITS-1:0] in_data,
    output logic                       out_valid,
    output logic [LANES*LANE_BITS-1:0] out_data
);

  // The rotation is the merge of a down shift by delta (lanes below z - delta)
  // and an up shift by z - delta (lanes from z - delta to z - 1). Input lanes
  // at or above z never reach the output.
  localparam int Levels = $clog2(LANES);
  localparam int LevelW = (Levels > 0) ? Levels : 1;

  typedef logic [LANES-1:0][LANE_BITS-1:0] word_t;

  // ===========================================================================
  // Stage 1, word as read and lane masks
  // ===========================================================================

  // The word is only registered here, because it comes late from the APP
  // macros. Both shifts and the merge fit in the second cycle.
  logic  [   Z_W-1:0] wrap_shift;
  logic  [ LANES-1:0] head_mask;
  logic  [ LANES-1:0] lane_mask;

  logic               valid_q;
  word_t              word_q;
  logic  [LevelW-1:0] delta_q;
  logic  [LevelW-1:0] wrap_shift_q;
  logic  [ LANES-1:0] head_mask_q;
  logic  [ LANES-1:0] lane_mask_q;

  assign wrap_shift = in_z - in_delta;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      head_mask[i] = (Z_W'(i) < wrap_shift);
      lane_mask[i] = (Z_W'(i) < in_z);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  // The cut wrap shift is wrong only for delta = 0, where no lane takes the wrap
  always_ff @(posedge clk) begin
    if (in_valid) begin
      word_q       <= word_t'(in_data);
      delta_q      <= LevelW'(in_delta);
      wrap_shift_q <= LevelW'(wrap_shift);
      head_mask_q  <= head_mask;
      lane_mask_q  <= lane_mask;
    end
  end

  // ===========================================================================
  // Stage 2, both shifts and the merge
  // ===========================================================================

  word_t head_word;
  word_t wrap_word;
  word_t merged_word;

  always_comb begin
    head_word = word_q;
    wrap_word = word_q;
    for (int k = 0; k < Levels; k++) begin
      if (delta_q[k]) begin
        head_word = head_word >> ((1 << k) * LANE_BITS);
      end
      if (wrap_shift_q[k]) begin
        wrap_word = wrap_word << ((1 << k) * LANE_BITS);
      end
    end

    for (int i = 0; i < LANES; i++) begin
      if (head_mask_q[i]) begin
        merged_word[i] = head_word[i];
      end else if (lane_mask_q[i]) begin
        merged_word[i] = wrap_word[i];
      end else begin
        merged_word[i] = '0;
      end
    end
  end

  logic  out_valid_q;
  word_t out_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      out_word_q <= merged_word;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_word_q;

endmodule
