// =============================================================================
// dzg_siso_llr.sv : six-stage LLR, extrinsic and hard decision
// =============================================================================

module dzg_siso_llr
  import dzg_pkg::*;
#(
    parameter int BM_W = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  alg_e                               cfg_alg,
    input  logic                               llr_in_valid,
    input  logic                               llr_in_down,
    input  logic        [STATES-1:1][SM_W-1:0] llr_in_stream,
    input  sm_vec_t                            llr_in_window,
    input  logic signed [  BM_W-1:0]           llr_in_bm_sys,
    input  logic signed [ LLR_W-1:0]           llr_in_par,
    input  logic signed [ LLR_W-1:0]           llr_in_sys,
    input  logic                               llr_in_hard_prev,
    output logic                               llr_out_valid,
    output ext_word_t                          llr_out_word,
    output logic                               llr_out_agree
);

  // Terms reach +-(2 * 511 + 31) and the tree adds at most 9
  localparam int TermW = SM_W + 2;
  localparam int LeW = TermW + 1;
  localparam int ScaleW = LeW + 2;
  localparam int Stages = 6;

  typedef logic signed [SM_W-1:0] norm_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [LeW-1:0] le_t;

  typedef struct packed {
    logic signed [BM_W-1:0]  bm_sys;
    logic signed [LLR_W-1:0] sys;
    logic                    hard_prev;
  } side_t;

  // ===========================================================================
  // Trellis and max*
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

  function automatic term_t max_star(input term_t a, input term_t b, input alg_e alg);
    logic signed [TermW:0] diff;
    logic        [TermW:0] magnitude;
    term_t                 larger;
    logic        [    1:0] correction;
    diff      = {a[TermW-1], a} - {b[TermW-1], b};
    magnitude = diff[TermW] ? -diff : diff;
    larger    = diff[TermW] ? b : a;
    if (alg == ALG_MAX_LOG) correction = 2'd0;
    else if (magnitude == 0) correction = 2'd3;
    else if (magnitude <= 3) correction = 2'd2;
    else if (magnitude <= 8) correction = 2'd1;
    else correction = 2'd0;
    return larger + term_t'(correction);
  endfunction

  // ===========================================================================
  // Side data pipeline
  // ===========================================================================

  logic  [Stages:2] valid_l;
  side_t [Stages:2] side_l;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l <= '0;
    end else begin
      valid_l <= {valid_l[Stages-1:2], llr_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (llr_in_valid) begin
      side_l[2] <= '{bm_sys: llr_in_bm_sys, sys: llr_in_sys, hard_prev: llr_in_hard_prev};
    end
    for (int stage = 3; stage <= Stages; stage++) begin
      if (valid_l[stage-1]) begin
        side_l[stage] <= side_l[stage-1];
      end
    end
  end

  // ===========================================================================
  // L1: normalize and add the sixteen terms
  // ===========================================================================

  norm_t [STATES-1:0]             stream_norm_l1;
  norm_t [STATES-1:0]             window_norm_l1;
  norm_t [STATES-1:0]             alpha_norm_l1;
  norm_t [STATES-1:0]             beta_norm_l1;
  term_t [       1:0][STATES-1:0] term_l1;
  term_t [       1:0][STATES-1:0] term_l2;

  always_comb begin
    stream_norm_l1[0] = '0;
    window_norm_l1[0] = '0;
    for (int s = 1; s < STATES; s++) begin
      stream_norm_l1[s] = llr_in_stream[s];
      window_norm_l1[s] = llr_in_window[s] - llr_in_window[0];
    end

    // segment 0 pops beta(k + 1) and runs alpha(k) in the window pass
    alpha_norm_l1 = llr_in_down ? window_norm_l1 : stream_norm_l1;
    beta_norm_l1  = llr_in_down ? stream_norm_l1 : window_norm_l1;

    for (int u = 0; u < 2; u++) begin
      for (int s = 0; s < STATES; s++) begin
        term_l1[u][s] = term_t'(alpha_norm_l1[s]) + term_t'(beta_norm_l1[next_of(s, u)]);
        if (parity_of(s, u) == 0) begin
          term_l1[u][s] = term_l1[u][s] + term_t'(llr_in_par);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (llr_in_valid) begin
      term_l2 <= term_l1;
    end
  end

  // ===========================================================================
  // L2 to L4: max* tree ((t0, t1), (t2, t3)), ((t4, t5), (t6, t7))
  // ===========================================================================

  term_t [1:0][3:0] pair_l2;
  term_t [1:0][3:0] pair_l3;
  term_t [1:0][1:0] quad_l3;
  term_t [1:0][1:0] quad_l4;
  term_t [1:0]      metric_l4;
  term_t [1:0]      metric_l5;

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      for (int i = 0; i < 4; i++) begin
        pair_l2[u][i] = max_star(term_l2[u][2*i], term_l2[u][2*i+1], cfg_alg);
      end
      for (int i = 0; i < 2; i++) begin
        quad_l3[u][i] = max_star(pair_l3[u][2*i], pair_l3[u][2*i+1], cfg_alg);
      end
      metric_l4[u] = max_star(quad_l4[u][0], quad_l4[u][1], cfg_alg);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l[2]) begin
      pair_l3 <= pair_l2;
    end
    if (valid_l[3]) begin
      quad_l4 <= quad_l3;
    end
    if (valid_l[4]) begin
      metric_l5 <= metric_l4;
    end
  end

  // ===========================================================================
  // L5: raw extrinsic and hard decision
  // ===========================================================================

  le_t                 le_l5;
  logic signed [LeW:0] app_l5;
  le_t                 le_l6;
  logic                hard_l6;

  always_comb begin
    le_l5  = le_t'(metric_l5[0]) - le_t'(metric_l5[1]);
    app_l5 = (LeW + 1)'(le_l5) + (LeW + 1)'(side_l[5].bm_sys);
  end

  always_ff @(posedge clk) begin
    if (valid_l[5]) begin
      le_l6   <= le_l5;
      hard_l6 <= app_l5[LeW];
    end
  end

  // ===========================================================================
  // L6: scale and saturate
  // ===========================================================================

  logic signed [ScaleW-1:0] scaled_l6;
  logic signed [ EXT_W-1:0] ext_l6;

  always_comb begin
    if (cfg_alg == ALG_MAX_LOG) begin
      // floor((3 Le + 2) / 4)
      scaled_l6 = ((ScaleW'(le_l6) <<< 1) + ScaleW'(le_l6) + ScaleW'(2)) >>> 2;
    end else begin
      scaled_l6 = ScaleW'(le_l6);
    end
    if (scaled_l6 > ScaleW'(EXT_MAX)) ext_l6 = EXT_W'(EXT_MAX);
    else if (scaled_l6 < -ScaleW'(EXT_MAX)) ext_l6 = EXT_W'(-EXT_MAX);
    else ext_l6 = EXT_W'(scaled_l6);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_out_valid <= 1'b0;
    end else begin
      llr_out_valid <= valid_l[Stages];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l[Stages]) begin
      llr_out_word  <= '{hard: hard_l6, sys: side_l[Stages].sys, ext: ext_l6};
      llr_out_agree <= (hard_l6 == side_l[Stages].hard_prev);
    end
  end

endmodule
