// =============================================================================
// dzg_siso_acs.sv : two-stage add-compare-select-offset, eight states
// =============================================================================

module dzg_siso_acs
  import dzg_pkg::*;
#(
    parameter int BM_W = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  alg_e                   cfg_alg,
    input  logic                   acs_in_valid,
    input  logic                   acs_in_backward,
    input  sm_vec_t                acs_in_metric,
    input  logic signed [BM_W-1:0] acs_in_bm_sys,
    input  logic signed [BM_W-1:0] acs_in_bm_par,
    input  logic signed [BM_W-1:0] acs_in_bm_both,
    output logic                   acs_out_valid,
    output sm_vec_t                acs_out_metric
);

  typedef logic [SM_W-1:0] metric_t;

  // ===========================================================================
  // Trellis
  // ===========================================================================

  function automatic int feedback_of(input int state, input int bit_u);
    return bit_u ^ ((state >> 1) & 1) ^ (state & 1);
  endfunction

  function automatic int next_of(input int state, input int bit_u);
    return (feedback_of(state, bit_u) << 2) | (state >> 1);
  endfunction

  function automatic int parity_of(input int state, input int bit_u);
    return feedback_of(state, bit_u) ^ ((state >> 2) & 1) ^ (state & 1);
  endfunction

  // gamma(s, u) picks one of the four sums of Ls + La and Lp
  function automatic metric_t gamma_of(
      input int state, input int bit_u, input logic signed [BM_W-1:0] bm_sys,
      input logic signed [BM_W-1:0] bm_par, input logic signed [BM_W-1:0] bm_both);
    logic signed [SM_W-1:0] gamma;
    if (bit_u == 0) begin
      gamma = (parity_of(state, bit_u) == 0) ? SM_W'(bm_both) : SM_W'(bm_sys);
    end else begin
      gamma = (parity_of(state, bit_u) == 0) ? SM_W'(bm_par) : '0;
    end
    return metric_t'(gamma);
  endfunction

  // Log-MAP correction of a modulo difference, T(|d|) of the spec table
  function automatic logic [1:0] correction_of(input metric_t diff);
    metric_t    magnitude;
    logic [1:0] correction;
    magnitude = diff[SM_W-1] ? metric_t'(-diff) : diff;
    if (magnitude == 0) correction = 2'd3;
    else if (magnitude <= 3) correction = 2'd2;
    else if (magnitude <= 8) correction = 2'd1;
    else correction = 2'd0;
    return correction;
  endfunction

  // ===========================================================================
  // Stage 1: add both candidates and their difference
  // ===========================================================================

  // The direction changes from cycle to cycle, so only the metric and branch
  // operands of each adder are selected and the adders are shared.
  metric_t [STATES-1:0] source0_s1;
  metric_t [STATES-1:0] source1_s1;
  metric_t [STATES-1:0] gamma0_s1;
  metric_t [STATES-1:0] gamma1_s1;
  metric_t [STATES-1:0] cand0_s1;
  metric_t [STATES-1:0] cand1_s1;
  metric_t [STATES-1:0] diff_s1;
  metric_t [STATES-1:0] cand0_s2;
  metric_t [STATES-1:0] cand1_s2;
  metric_t [STATES-1:0] diff_s2;
  logic                 valid_s2;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      if (acs_in_backward) begin
        source0_s1[s] = acs_in_metric[next_of(s, 0)];
        source1_s1[s] = acs_in_metric[next_of(s, 1)];
        gamma0_s1[s]  = gamma_of(s, 0, acs_in_bm_sys, acs_in_bm_par, acs_in_bm_both);
        gamma1_s1[s]  = gamma_of(s, 1, acs_in_bm_sys, acs_in_bm_par, acs_in_bm_both);
      end else begin
        // predecessors of s are 2 (s mod 4) and 2 (s mod 4) + 1
        source0_s1[s] = acs_in_metric[2*(s&3)];
        source1_s1[s] = acs_in_metric[2*(s&3)+1];
        gamma0_s1[s] =
            gamma_of(2 * (s & 3), (s >> 2) ^ (s & 1), acs_in_bm_sys, acs_in_bm_par, acs_in_bm_both);
        gamma1_s1[s] = gamma_of(2 * (s & 3) + 1, (s >> 2) ^ (s & 1) ^ 1, acs_in_bm_sys,
                                acs_in_bm_par, acs_in_bm_both);
      end
      cand0_s1[s] = source0_s1[s] + gamma0_s1[s];
      cand1_s1[s] = source1_s1[s] + gamma1_s1[s];
      diff_s1[s]  = cand0_s1[s] - cand1_s1[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= acs_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_in_valid) begin
      cand0_s2 <= cand0_s1;
      cand1_s2 <= cand1_s1;
      diff_s2  <= diff_s1;
    end
  end

  // ===========================================================================
  // Stage 2: select and offset
  // ===========================================================================

  sm_vec_t metric_s2;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      metric_s2[s] = diff_s2[s][SM_W-1] ? cand1_s2[s] : cand0_s2[s];
      if (cfg_alg == ALG_LOG_MAP) begin
        metric_s2[s] = metric_s2[s] + metric_t'(correction_of(diff_s2[s]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_out_valid <= 1'b0;
    end else begin
      acs_out_valid <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      acs_out_metric <= metric_s2;
    end
  end

endmodule
