// =============================================================================
// dzg_polar_pe_fg.sv : one f or g processing element
// =============================================================================

module dzg_polar_pe_fg
  import dzg_polar_pkg::*;
(
    input  logic             in_g,
    input  logic             in_beta,
    input  logic [LLR_W-1:0] in_a,
    input  logic [LLR_W-1:0] in_b,
    output logic [LLR_W-1:0] out_llr
);

  localparam int SumW = LLR_W + 1;

  // ===========================================================================
  // f: sign product and smaller magnitude
  // ===========================================================================

  // Stage and channel values stay within +-LLR_MAX, so a magnitude fits in
  // MAG_W bits. Both signs of each magnitude are formed ahead of the compare,
  // which then only picks one of four values.
  logic [LLR_W-1:0] a_negated;
  logic [LLR_W-1:0] b_negated;
  logic [LLR_W-1:0] a_mag;
  logic [LLR_W-1:0] b_mag;
  logic [LLR_W-1:0] a_minus_mag;
  logic [LLR_W-1:0] b_minus_mag;
  logic             a_smaller;
  logic             f_negative;
  logic [LLR_W-1:0] f_llr;

  assign a_negated   = ~in_a + LLR_W'(1);
  assign b_negated   = ~in_b + LLR_W'(1);
  assign a_mag       = in_a[LLR_W-1] ? a_negated : in_a;
  assign b_mag       = in_b[LLR_W-1] ? b_negated : in_b;
  assign a_minus_mag = in_a[LLR_W-1] ? in_a : a_negated;
  assign b_minus_mag = in_b[LLR_W-1] ? in_b : b_negated;
  assign a_smaller   = a_mag[MAG_W-1:0] < b_mag[MAG_W-1:0];
  assign f_negative  = in_a[LLR_W-1] ^ in_b[LLR_W-1];

  always_comb begin
    case ({
      a_smaller, f_negative
    })
      2'b11:   f_llr = a_minus_mag;
      2'b10:   f_llr = a_mag;
      2'b01:   f_llr = b_minus_mag;
      default: f_llr = b_mag;
    endcase
  end

  // ===========================================================================
  // g: b plus or minus a, saturated
  // ===========================================================================

  logic [ SumW-1:0] a_wide;
  logic [ SumW-1:0] b_wide;
  logic [ SumW-1:0] g_sum;
  logic [LLR_W-1:0] g_llr;

  assign a_wide = {in_a[LLR_W-1], in_a};
  assign b_wide = {in_b[LLR_W-1], in_b};
  assign g_sum  = in_beta ? (b_wide + ~a_wide + SumW'(1)) : (b_wide + a_wide);

  always_comb begin
    if (!g_sum[SumW-1] && (g_sum > SumW'(LLR_MAX))) begin
      g_llr = LLR_W'(LLR_MAX);
    end else if (g_sum[SumW-1] && (g_sum < SumW'(-LLR_MAX))) begin
      g_llr = LLR_W'(-LLR_MAX);
    end else begin
      g_llr = g_sum[LLR_W-1:0];
    end
  end

  assign out_llr = in_g ? g_llr : f_llr;

endmodule
