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
  localparam int LowW = SumW / 2;
  localparam int HighW = SumW - LowW;
  localparam int SplitW = MAG_W / 2;

  // ===========================================================================
  // Negation
  // ===========================================================================

  // Bit i of -x flips x[i] when any lower bit is set
  function automatic logic [LLR_W-1:0] negate(input logic [LLR_W-1:0] value);
    logic [LLR_W-1:0] any_set;
    any_set = value;
    for (int d = 1; d < LLR_W; d *= 2) begin
      for (int i = LLR_W - 1; i >= d; i--) begin
        any_set[i] = any_set[i] | any_set[i-d];
      end
    end
    return value ^ {any_set[LLR_W-2:0], 1'b0};
  endfunction

  // ===========================================================================
  // f: sign product and smaller magnitude
  // ===========================================================================

  // Stage and channel values stay within +-LLR_MAX, so a magnitude fits in
  // MAG_W bits. The compare runs on the one's complement magnitudes, beside
  // the negations, and may pick either input when the magnitudes are equal.
  // With |a| = a_ones + sign(a), a_ones < b_ones decides when b is not
  // negative and a_ones <= b_ones when it is. Synthesis builds a compare as
  // a ripple chain, so the high and low parts are compared apart.
  logic [MAG_W-1:0] a_ones;
  logic [MAG_W-1:0] b_ones;
  logic             high_less;
  logic             high_equal;
  logic             low_not_above;
  logic             a_smaller;
  logic [LLR_W-1:0] a_negated;
  logic [LLR_W-1:0] b_negated;
  logic [LLR_W-1:0] a_mag;
  logic [LLR_W-1:0] b_mag;
  logic [LLR_W-1:0] a_minus_mag;
  logic [LLR_W-1:0] b_minus_mag;
  logic             f_negative;
  logic [LLR_W-1:0] f_llr;
  logic [ SplitW:0] low_sum;

  assign a_ones        = in_a[MAG_W-1:0] ^ {MAG_W{in_a[LLR_W-1]}};
  assign b_ones        = in_b[MAG_W-1:0] ^ {MAG_W{in_b[LLR_W-1]}};
  assign high_less     = a_ones[MAG_W-1:SplitW] < b_ones[MAG_W-1:SplitW];
  assign high_equal    = a_ones[MAG_W-1:SplitW] == b_ones[MAG_W-1:SplitW];
  assign low_sum       = {1'b0, a_ones[SplitW-1:0]} + (SplitW + 1)'(!in_b[LLR_W-1]);
  assign low_not_above = low_sum <= {1'b0, b_ones[SplitW-1:0]};
  assign a_smaller     = high_less || (high_equal && low_not_above);

  assign a_negated     = negate(in_a);
  assign b_negated     = negate(in_b);
  assign a_mag         = in_a[LLR_W-1] ? a_negated : in_a;
  assign b_mag         = in_b[LLR_W-1] ? b_negated : in_b;
  assign a_minus_mag   = in_a[LLR_W-1] ? in_a : a_negated;
  assign b_minus_mag   = in_b[LLR_W-1] ? in_b : b_negated;
  assign f_negative    = in_a[LLR_W-1] ^ in_b[LLR_W-1];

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

  // Carry select: both high halves are formed and saturated while the low
  // half adds, and its carry picks one. The high half holds the sign bits,
  // so saturation needs only the low half's zero flag from below.
  logic [SumW-1:0] a_term;
  logic [SumW-1:0] b_term;
  logic [LowW:0] low_total;
  logic low_zero;
  logic [LLR_W-1:0] g_choice[2];
  logic [LLR_W-1:0] g_llr;

  assign a_term    = {SumW{in_beta}} ^ {in_a[LLR_W-1], in_a};
  assign b_term    = {in_b[LLR_W-1], in_b};
  assign low_total = {1'b0, b_term[LowW-1:0]} + {1'b0, a_term[LowW-1:0]} + (LowW + 1)'(in_beta);
  assign low_zero  = low_total[LowW-1:0] == '0;

  for (genvar carry = 0; carry < 2; carry++) begin : gen_high
    logic [HighW-1:0] high_total;
    logic             high_over;
    logic             low_over;

    assign high_total = b_term[SumW-1:LowW] + a_term[SumW-1:LowW] + HighW'(carry);
    assign high_over = !high_total[HighW-1] && high_total[HighW-2];
    assign low_over   = high_total[HighW-1]
        && (!high_total[HighW-2] || ((high_total[HighW-3:0] == '0) && low_zero));

    always_comb begin
      case ({
        high_over, low_over
      })
        2'b10:   g_choice[carry] = LLR_W'(LLR_MAX);
        2'b01:   g_choice[carry] = LLR_W'(-LLR_MAX);
        default: g_choice[carry] = {high_total[HighW-2:0], low_total[LowW-1:0]};
      endcase
    end
  end

  assign g_llr   = low_total[LowW] ? g_choice[1] : g_choice[0];

  assign out_llr = in_g ? g_llr : f_llr;

endmodule
