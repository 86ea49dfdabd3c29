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
  // Parallel-prefix helpers
  // ===========================================================================

  // Written as prefix networks, because a plain + or < is built as a ripple
  // chain of full adders that does not fit the row element path.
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

  function automatic logic [SumW-1:0] add(input logic [SumW-1:0] x, input logic [SumW-1:0] y,
                                          input logic carry_in);
    logic [SumW-1:0] generate_bits;
    logic [SumW-1:0] propagate_bits;
    generate_bits    = x & y;
    propagate_bits   = x ^ y;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int d = 1; d < SumW; d *= 2) begin
      for (int i = SumW - 1; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-d];
      end
    end
    return x ^ y ^ {generate_bits[SumW-2:0], carry_in};
  endfunction

  // x < y, as no carry out of x + ~y + 1
  function automatic logic less(input logic [MAG_W-1:0] x, input logic [MAG_W-1:0] y);
    logic [MAG_W-1:0] generate_bits;
    logic [MAG_W-1:0] propagate_bits;
    generate_bits    = x & ~y;
    propagate_bits   = x ^ ~y;
    generate_bits[0] = generate_bits[0] | propagate_bits[0];
    for (int d = 1; d < MAG_W; d *= 2) begin
      for (int i = MAG_W - 1; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-d];
      end
    end
    return !generate_bits[MAG_W-1];
  endfunction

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

  assign a_negated   = negate(in_a);
  assign b_negated   = negate(in_b);
  assign a_mag       = in_a[LLR_W-1] ? a_negated : in_a;
  assign b_mag       = in_b[LLR_W-1] ? b_negated : in_b;
  assign a_minus_mag = in_a[LLR_W-1] ? in_a : a_negated;
  assign b_minus_mag = in_b[LLR_W-1] ? in_b : b_negated;
  assign a_smaller   = less(a_mag[MAG_W-1:0], b_mag[MAG_W-1:0]);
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

  logic [ SumW-1:0] a_term;
  logic [ SumW-1:0] g_sum;
  logic             g_high;
  logic             g_low;
  logic [LLR_W-1:0] g_llr;

  assign a_term = {SumW{in_beta}} ^ {in_a[LLR_W-1], in_a};
  assign g_sum  = add({in_b[LLR_W-1], in_b}, a_term, in_beta);
  assign g_high = !g_sum[SumW-1] && g_sum[LLR_W-1];
  assign g_low  = g_sum[SumW-1] && (!g_sum[LLR_W-1] || (g_sum[MAG_W-1:0] == '0));

  always_comb begin
    case ({
      g_high, g_low
    })
      2'b10:   g_llr = LLR_W'(LLR_MAX);
      2'b01:   g_llr = LLR_W'(-LLR_MAX);
      default: g_llr = g_sum[LLR_W-1:0];
    endcase
  end

  assign out_llr = in_g ? g_llr : f_llr;

endmodule
