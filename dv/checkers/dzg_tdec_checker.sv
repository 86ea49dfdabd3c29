// =============================================================================
// dzg_tdec_checker.sv : half-iteration length and sequence checks
// =============================================================================

module dzg_tdec_checker
  import dzg_pkg::*;
#(
  parameter int TARGET_SLACK = 48
) (
  input logic    aclk,
  input logic    aresetn,
  input logic    iterctl_all_hi_pre,
  input hi_cfg_t iterctl_all_hi_cfg
);

  localparam int N_MAX = (NW < 32) ? NW : 32;

  // ===========================================================================
  // Measurement state
  // ===========================================================================

  longint      cycle;
  bit          have_previous;
  longint      previous_cycle;
  geom_t       previous_geom;
  logic        previous_code;
  alg_e        previous_alg;
  logic        previous_llr_half;
  logic        previous_hb_half;
  int          halves_in_job;

  int unsigned measured;
  int unsigned pulses;
  int unsigned jobs;
  longint      worst_length;
  int          worst_w;
  longint      worst_excess;
  int          worst_excess_w;

  initial begin
    cycle          = 0;
    measured       = 0;
    pulses         = 0;
    jobs           = 0;
    worst_length   = 0;
    worst_w        = 0;
    worst_excess   = -1000000;
    worst_excess_w = 0;
  end

  // ===========================================================================
  // Geometry of a configuration
  // ===========================================================================

  function automatic string geometry_problem(input geom_t geom);
    int w;
    int n;
    int k;
    w = int'(geom.w);
    n = 1 << geom.n_log2;
    k = w * n;
    if (n > N_MAX) return $sformatf("N %0d above %0d", n, N_MAX);
    if ((k < K_MIN) || (k > K_MAX) || ((k % 8) != 0)) return $sformatf("K = W N = %0d is not legal", k);
    if (w < 32) return $sformatf("W %0d below 32", w);
    if ((2 * n <= N_MAX) && ((w % 2) == 0) && (w >= 64)) return $sformatf("N %0d is not the largest for K %0d", n, k);
    if (int'(geom.s0) != (w + 1) / 2) return $sformatf("S0 %0d for W %0d", geom.s0, w);
    if (int'(geom.s1) != w / 2) return $sformatf("S1 %0d for W %0d", geom.s1, w);
    return "";
  endfunction

  // ===========================================================================
  // Per pulse
  // ===========================================================================

  wire hi_pre = iterctl_all_hi_pre;
  wire hi_cfg_t cfg = iterctl_all_hi_cfg;
  wire logic signed [63:0] length = cycle - previous_cycle;
  wire logic signed [63:0] target = longint'(previous_geom.w) + longint'(TARGET_SLACK);
  wire logic signed [63:0] excess = length - longint'(previous_geom.w);
  wire measure = hi_pre && !cfg.first_of_job && have_previous;

  always @(posedge aclk) cycle <= cycle + 1;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      have_previous <= 1'b0;
      halves_in_job <= 0;
    end else if (hi_pre) begin
      have_previous     <= 1'b1;
      previous_cycle    <= cycle;
      previous_geom     <= cfg.geom;
      previous_code     <= cfg.code;
      previous_alg      <= cfg.alg;
      previous_llr_half <= cfg.llr_half;
      previous_hb_half  <= cfg.hb_half;
      pulses            <= pulses + 1;
      jobs              <= jobs + (cfg.first_of_job ? 1 : 0);
      halves_in_job     <= cfg.first_of_job ? 1 : halves_in_job + 1;
      if (measure) begin
        measured <= measured + 1;
        if (length > worst_length) begin
          worst_length <= length;
          worst_w      <= int'(previous_geom.w);
        end
        if (excess > worst_excess) begin
          worst_excess   <= excess;
          worst_excess_w <= int'(previous_geom.w);
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge aclk) begin
    if (aresetn && hi_pre) begin
      string problem;
      if ($isunknown(cfg)) dzg_tb_pkg::report_error("tdec_checker: half-iteration configuration unknown at the pulse");

      problem = geometry_problem(cfg.geom);
      if (problem != "") dzg_tb_pkg::report_error({"tdec_checker: geometry: ", problem});

      if (cfg.first_of_job) begin
        if ((cfg.code != 1'b0) || !cfg.first_of_code) begin
          dzg_tb_pkg::report_error("tdec_checker: first half-iteration of a job is not a first D1");
        end
      end else if (!have_previous) begin
        dzg_tb_pkg::report_error("tdec_checker: half-iteration without a first one in its job");
      end else begin
        if (halves_in_job >= 30) begin
          dzg_tb_pkg::report_error($sformatf("tdec_checker: half-iteration %0d in one job", halves_in_job + 1));
        end
        if (cfg.code == previous_code) dzg_tb_pkg::report_error("tdec_checker: decoders do not alternate");
        if (cfg.first_of_code != (halves_in_job == 1)) begin
          dzg_tb_pkg::report_error($sformatf("tdec_checker: first_of_code %0b at half-iteration %0d",
                                             cfg.first_of_code, halves_in_job + 1));
        end
        if ((cfg.geom != previous_geom) || (cfg.alg != previous_alg) || (cfg.llr_half != previous_llr_half) ||
            (cfg.hb_half != previous_hb_half)) begin
          dzg_tb_pkg::report_error("tdec_checker: geometry, algorithm or buffer half changed inside a job");
        end
        if (length > target) begin
          dzg_tb_pkg::report_error($sformatf("tdec_checker: half-iteration of %0d cycles at W %0d N %0d, target %0d",
                                             length, previous_geom.w, 1 << previous_geom.n_log2, target));
        end
      end
    end
  end

  a_pulse : assert property (@(posedge aclk) disable iff (!aresetn) iterctl_all_hi_pre |=> !iterctl_all_hi_pre)
  else dzg_tb_pkg::report_error("tdec_checker: half-iteration pulse longer than one cycle");

  // ===========================================================================
  // Summary
  // ===========================================================================

  final begin
    if (measured == 0) begin
      $display("HALFITER %0d pulses, %0d jobs, no half-iteration measured", pulses, jobs);
    end else begin
      $display("HALFITER %0d pulses, %0d jobs, %0d measured, longest %0d cycles at W %0d, worst excess over W %0d at W %0d (target %0d)",
               pulses, jobs, measured, worst_length, worst_w, worst_excess, worst_excess_w, TARGET_SLACK);
    end
  end

endmodule
