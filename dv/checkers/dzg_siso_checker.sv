// =============================================================================
// dzg_siso_checker.sv : worker metric, LIFO and pipeline checks
// =============================================================================

module dzg_siso_checker
  import dzg_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            iterctl_all_hi_pre,
    input logic                            cfg_take,
    input logic                            worker_active_q,
    input logic                            fwd_valid_out,
    input sm_vec_t                         fwd_metric_out,
    input logic                            acq_valid_out,
    input sm_vec_t                         acq_metric_out,
    input logic                            bwd_valid_out,
    input sm_vec_t                         bwd_metric_out,
    input logic                            pop_valid_l1,
    input logic                            pop_first_l1,
    input logic                            pop_last_win_l1,
    input logic                            llr_valid,
    input logic                            lifo_push,
    input logic    [$clog2(4*WIN_LEN)-1:0] lifo_push_addr,
    input logic                            lifo_pop,
    input logic    [$clog2(4*WIN_LEN)-1:0] lifo_pop_addr,
    input logic    [                  1:0] lifo_pop_now
);

  localparam int LifoDepth = 4 * WIN_LEN;
  localparam int LlrLat = 6;

  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // ===========================================================================
  // State-metric spread
  // ===========================================================================

  // Modulo comparisons hold while a vector spans less than half the range
  function automatic int spread_of(input sm_vec_t metric);
    int diff;
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int s = 1; s < STATES; s++) begin
      diff = int'($signed(metric[s] - metric[0]));
      if (diff < low) low = diff;
      if (diff > high) high = diff;
    end
    return high - low;
  endfunction

  int fwd_spread;
  int acq_spread;
  int bwd_spread;

  always_comb begin
    fwd_spread = spread_of(fwd_metric_out);
    acq_spread = spread_of(acq_metric_out);
    bwd_spread = spread_of(bwd_metric_out);
  end

  a_fwd_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    fwd_valid_out && worker_active_q |-> fwd_spread < (1 << (SM_W - 1)))
  else $error("forward metric spread %0d", fwd_spread);

  a_acq_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    acq_valid_out && worker_active_q |-> acq_spread < (1 << (SM_W - 1)))
  else $error("acquisition metric spread %0d", acq_spread);

  a_bwd_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    bwd_valid_out && worker_active_q |-> bwd_spread < (1 << (SM_W - 1)))
  else $error("backward metric spread %0d", bwd_spread);

  // ===========================================================================
  // Alpha LIFO
  // ===========================================================================

  // An entry is full from its push to its pop. A push into a full entry is an
  // overflow, a pop of an empty one an underflow.
  logic [LifoDepth-1:0] lifo_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lifo_full <= '0;
    end else begin
      if (lifo_pop) lifo_full[lifo_pop_addr] <= 1'b0;
      if (lifo_push) lifo_full[lifo_push_addr] <= 1'b1;
    end
  end

  a_lifo_pushed_before_pop :
  assert property (@(posedge clk) disable iff (!checks_on) lifo_pop |-> lifo_full[lifo_pop_addr])
  else $error("LIFO entry %0d popped before it was pushed", lifo_pop_addr);

  a_lifo_no_overwrite :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_push |-> !lifo_full[lifo_push_addr] || (lifo_pop && lifo_pop_addr == lifo_push_addr))
  else $error("LIFO entry %0d overwritten before it was popped", lifo_push_addr);

  a_lifo_no_collision :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_push && lifo_pop |-> lifo_push_addr != lifo_pop_addr)
  else $error("LIFO read and write of entry %0d in one cycle", lifo_pop_addr);

  a_lifo_one_segment :
  assert property (@(posedge clk) disable iff (!checks_on) lifo_pop_now != 2'b11)
  else $error("both segments pop in one cycle");

  // ===========================================================================
  // Step pipeline
  // ===========================================================================

  // Every pushed step leaves exactly once, and a half-iteration has drained
  // before the next one takes its configuration
  int in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(lifo_push) - int'(llr_valid);
    end
  end

  a_flight_bounds :
  assert property (@(posedge clk) disable iff (!checks_on)
    in_flight >= 0 && in_flight <= 2 * 2 * WIN_LEN + 2 * LlrLat)
  else $error("%0d steps in flight", in_flight);

  a_drained :
  assert property (@(posedge clk) disable iff (!checks_on) cfg_take |-> in_flight == 0)
  else $error("half-iteration starts with %0d steps in flight", in_flight);

  a_llr_latency :
  assert property (@(posedge clk) disable iff (!checks_on) pop_valid_l1 |-> ##LlrLat llr_valid)
  else $error("popped step has no output");

  a_llr_source :
  assert property (@(posedge clk) disable iff (!checks_on) llr_valid |-> $past(
      pop_valid_l1, LlrLat
  ))
  else $error("output without a popped step");

  a_acq_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
    pop_valid_l1 && pop_first_l1 && !pop_last_win_l1 |-> acq_valid_out)
  else $error("backward window starts without its acquisition step");

  a_bwd_follows_pop :
  assert property (@(posedge clk) disable iff (!checks_on) bwd_valid_out |-> $past(pop_valid_l1, 2))
  else $error("backward result without a pop");

  // the first step input follows an announcement
  logic announced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced <= 1'b0;
    end else if (iterctl_all_hi_pre) begin
      announced <= 1'b1;
    end else if (cfg_take) begin
      announced <= 1'b0;
    end
  end

  a_cfg_announced :
  assert property (@(posedge clk) disable iff (!checks_on) cfg_take |-> announced)
  else $error("half-iteration starts without an announcement");

endmodule

bind dzg_siso dzg_siso_checker u_siso_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .iterctl_all_hi_pre(iterctl_all_hi_pre),
    .cfg_take          (cfg_take),
    .worker_active_q   (worker_active_q),
    .fwd_valid_out     (fwd_valid_out),
    .fwd_metric_out    (fwd_metric_out),
    .acq_valid_out     (acq_valid_out),
    .acq_metric_out    (acq_metric_out),
    .bwd_valid_out     (bwd_valid_out),
    .bwd_metric_out    (bwd_metric_out),
    .pop_valid_l1      (pop_valid_l1),
    .pop_first_l1      (pop_first_l1),
    .pop_last_win_l1   (pop_last_win_l1),
    .llr_valid         (llr_valid),
    .lifo_push         (u_lifo.lifo_push_valid),
    .lifo_push_addr    ({u_lifo.lifo_push_seg, u_lifo.push_bank, u_lifo.push_pos}),
    .lifo_pop          (u_lifo.rd_en),
    .lifo_pop_addr     (u_lifo.rd_addr),
    .lifo_pop_now      (u_lifo.pop_now)
);
