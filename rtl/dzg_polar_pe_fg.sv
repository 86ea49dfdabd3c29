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
  // MAG_W bits.
  logic [MAG_W-1:0] a_mag;
  logic [MAG_W-1:0] b_mag;
  logic [MAG_W-1:0] min_mag;
  logic             f_negative;
  logic [LLR_W-1:0] f_llr;

  assign a_mag      = in_a[LLR_W-1] ? (~in_a[MAG_W-1:0] + MAG_W'(1)) : in_a[MAG_W-1:0];
  assign b_mag      = in_b[LLR_W-1] ? (~in_b[MAG_W-1:0] + MAG_W'(1)) : in_b[MAG_W-1:0];
  assign min_mag    = (a_mag < b_mag) ? a_mag : b_mag;
  assign f_negative = in_a[LLR_W-1] ^ in_b[LLR_W-1];
  assign f_llr      = f_negative ? (~{1'b0, min_mag} + LLR_W'(1)) : {1'b0, min_mag};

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
