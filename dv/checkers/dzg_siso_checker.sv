// =============================================================================
// dzg_siso_checker.sv : worker metric, LIFO and pipeline checks
// =============================================================================

module dzg_siso_checker
  import dzg_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 iterctl_all_hi_pre,
    input logic                                 cfg_take,
    input logic                                 worker_active_q,
    input step_t                                sched_all_step,
    input logic                                 stream_valid_out,
    input sm_vec_t                              stream_metric_out,
    input logic                                 stream_end_capture,
    input logic                                 stream_end_seg,
    input logic                                 acq_valid_out,
    input sm_vec_t                              acq_metric_out,
    input logic                                 window_valid_out,
    input sm_vec_t                              window_metric_out,
    input logic                                 pop_valid_l1,
    input logic                                 pop_seg_l1,
    input logic                                 pop_first_l1,
    input logic                                 pop_last_win_l1,
    input logic                                 llr_valid,
    input logic                                 lifo_push,
    input logic                                 lifo_push_seg,
    input logic                                 lifo_push_win_last,
    input logic    [$clog2(4*WIN_LEN)-1:0]      lifo_push_addr,
    input logic                                 lifo_pop,
    input logic                                 lifo_pop_seg,
    input logic                                 lifo_pop_start,
    input logic    [$clog2(4*WIN_LEN)-1:0]      lifo_pop_addr,
    input logic    [                  1:0]      lifo_pop_now,
    input logic    [            SEG_W-1:0]      cfg_s0,
    input logic    [            SEG_W-1:0]      cfg_s1,
    input logic    [                  1:0]      start_issue,
    input logic    [                  1:0]      start_dummy_begin,
    input logic                                 start_valid_out,
    input sm_vec_t                              start_metric_out,
    input logic                                 start_in_valid,
    input logic                                 start_in_seg,
    input logic    [                  3:0]      start_read_count,
    input logic    [                  1:0]      start_dummy_issue,
    input logic    [                  1:0][2:0] start_dummy_entry,
    input logic    [                  1:0][2:0] start_fix_entry,
    input logic                                 side_write,
    input logic                                 side_write_seg,
    input logic    [                  3:0]      side_write_index,
    input logic                                 side_read,
    input logic                                 side_read_seg,
    input logic    [                  3:0]      side_read_index,
    input logic                                 edge_write,
    input logic                                 edge_write_seg
);

  localparam int LifoDepth = 4 * WIN_LEN;
  localparam int LlrLat = 6;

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

  int stream_spread;
  int acq_spread;
  int window_spread;
  int start_spread;

  always_comb begin
    stream_spread = spread_of(stream_metric_out);
    acq_spread    = spread_of(acq_metric_out);
    window_spread = spread_of(window_metric_out);
    start_spread  = spread_of(start_metric_out);
  end

  a_stream_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    stream_valid_out && worker_active_q |-> stream_spread < (1 << (SM_W - 1)))
  else $error("stream metric spread %0d", stream_spread);

  a_acq_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    acq_valid_out && worker_active_q |-> acq_spread < (1 << (SM_W - 1)))
  else $error("acquisition metric spread %0d", acq_spread);

  a_window_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    window_valid_out && worker_active_q |-> window_spread < (1 << (SM_W - 1)))
  else $error("window pass metric spread %0d", window_spread);

  a_start_spread :
  assert property (@(posedge clk) disable iff (!checks_on)
    start_valid_out && worker_active_q |-> start_spread < (1 << (SM_W - 1)))
  else $error("dummy or fix-up metric spread %0d", start_spread);

  // ===========================================================================
  // Stream metric LIFO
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

  // Segment 0 pushes beta(k + 1) and pops in ascending step order, segment 1
  // pushes alpha(k) and pops in descending order
  a_lifo_down_pushed_before_pop :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_pop && !lifo_pop_seg |-> lifo_full[lifo_pop_addr])
  else $error("segment 0 LIFO entry %0d popped before it was pushed", lifo_pop_addr);

  a_lifo_up_pushed_before_pop :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_pop && lifo_pop_seg |-> lifo_full[lifo_pop_addr])
  else $error("segment 1 LIFO entry %0d popped before it was pushed", lifo_pop_addr);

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
  // LIFO step order
  // ===========================================================================

  // The step of every push is kept beside the entry. A window pass starts
  // with the window's last read step and then moves one step a pop, up in
  // segment 0 and down in segment 1.
  localparam int PushLat = IN_LAT + 1;

  logic [PushLat:1][K_W-1:0] push_step_d;
  logic [K_W-1:0] entry_step[LifoDepth];
  logic [1:0][K_W-1:0] last_read_step;
  logic [1:0][K_W-1:0] popped_step;
  logic [K_W-1:0] pop_step;
  logic [K_W-1:0] pop_step_expected;

  always_ff @(posedge clk) begin
    push_step_d[1] <= sched_all_step.step;
    for (int stage = 2; stage <= PushLat; stage++) begin
      push_step_d[stage] <= push_step_d[stage-1];
    end
    if (lifo_push) begin
      entry_step[lifo_push_addr] <= push_step_d[PushLat];
      if (lifo_push_win_last) last_read_step[lifo_push_seg] <= push_step_d[PushLat];
    end
    if (lifo_pop) begin
      popped_step[lifo_pop_seg] <= pop_step;
    end
  end

  always_comb begin
    pop_step = entry_step[lifo_pop_addr];
    if (lifo_pop_start) pop_step_expected = last_read_step[lifo_pop_seg];
    else if (!lifo_pop_seg) pop_step_expected = popped_step[0] + K_W'(1);
    else pop_step_expected = popped_step[1] - K_W'(1);
  end

  a_lifo_step_order :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_pop && lifo_full[lifo_pop_addr] |-> pop_step == pop_step_expected)
  else
    $error(
        "segment %0d pops step %0d, expected %0d",
        $sampled(
            lifo_pop_seg
        ),
        $sampled(
            pop_step
        ),
        $sampled(
            pop_step_expected
        )
    );

  // ===========================================================================
  // Neighbour vectors
  // ===========================================================================

  // The workers run in lock step, so a neighbour captures its stream ends in
  // the same cycles as this worker. The last window of a segment must start
  // after the opposite segment's stream end has been captured.
  logic [1:0] end_captured;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_captured <= '0;
    end else if (cfg_take) begin
      end_captured <= '0;
    end else if (stream_end_capture) begin
      end_captured[stream_end_seg] <= 1'b1;
    end
  end

  a_edge_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
    pop_valid_l1 && pop_first_l1 && pop_last_win_l1 |-> end_captured[!pop_seg_l1])
  else
    $error("segment %0d starts its last window before the neighbour vector", $sampled(pop_seg_l1));

  // ===========================================================================
  // Acquired stream starts
  // ===========================================================================

  localparam int FixLen = 9;
  localparam int BufLen = FixLen - 1;

  // Every buffer entry and stored start is written at most once per
  // half-iteration, and these flags clear when the next one takes its
  // configuration.
  logic                   buf_write;
  logic [2:0]             buf_write_entry;
  logic                   buf_read;
  logic                   buf_read_seg;
  logic [2:0]             buf_read_entry;
  logic                   issue_seg;
  logic [1:0][BufLen-1:0] buf_written;
  logic [1:0][FixLen-1:0] side_written;
  logic [1:0]             dummy_begun;
  logic [1:0]             edge_written;
  logic                   half_seen;

  // a segment's first reads are buffered, then read back by the dummy pass of
  // the other segment and by its own fix-up
  always_comb begin
    buf_write       = start_in_valid && (start_read_count < 4'(BufLen));
    buf_write_entry = start_read_count[2:0];
    issue_seg       = start_issue[1];
    buf_read        = (|start_issue) && !start_dummy_begin[issue_seg];
    buf_read_seg    = issue_seg ^ start_dummy_issue[issue_seg];
    if (start_dummy_issue[issue_seg]) buf_read_entry = start_dummy_entry[issue_seg];
    else buf_read_entry = start_fix_entry[issue_seg];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_written  <= '0;
      side_written <= '0;
      dummy_begun  <= '0;
      edge_written <= '0;
      half_seen    <= 1'b0;
    end else if (cfg_take) begin
      buf_written  <= '0;
      side_written <= '0;
      dummy_begun  <= '0;
      edge_written <= '0;
      half_seen    <= 1'b1;
    end else begin
      if (buf_write) buf_written[start_in_seg][buf_write_entry] <= 1'b1;
      if (side_write) side_written[side_write_seg][side_write_index] <= 1'b1;
      dummy_begun <= dummy_begun | start_dummy_begin;
      if (edge_write) edge_written[edge_write_seg] <= 1'b1;
    end
  end

  a_start_one_issue :
  assert property (@(posedge clk) disable iff (!checks_on) start_issue != 2'b11)
  else $error("both segments issue a dummy or fix-up step in one cycle");

  a_buf_written_before_read :
  assert property (@(posedge clk) disable iff (!checks_on)
    buf_read |-> buf_written[buf_read_seg][buf_read_entry])
  else
    $error(
        "step input %0d of segment %0d read before it was written", buf_read_entry, buf_read_seg
    );

  a_buf_written_once :
  assert property (@(posedge clk) disable iff (!checks_on)
    buf_write |-> !buf_written[start_in_seg][buf_write_entry])
  else $error("step input %0d of segment %0d written twice", buf_write_entry, start_in_seg);

  a_side_written_once :
  assert property (@(posedge clk) disable iff (!checks_on)
    side_write |-> !side_written[side_write_seg][side_write_index])
  else $error("side entry %0d of segment %0d written twice", side_write_index, side_write_seg);

  a_side_written_before_read :
  assert property (@(posedge clk) disable iff (!checks_on)
    side_read |-> side_written[side_read_seg][side_read_index])
  else
    $error(
        "side entry %0d of segment %0d read before it was written", side_read_index, side_read_seg
    );

  a_fixup_done_before_use :
  assert property (@(posedge clk) disable iff (!checks_on)
    side_read |-> &side_written[side_read_seg])
  else $error("segment %0d uses its fix-up before all of it is written", side_read_seg);

  // alpha(S0 - 6) and beta(S0 + 6) of a decoder are read when the dummy pass
  // of the segment begins and rewritten later in the same half-iteration
  a_edge_read_before_write :
  assert property (@(posedge clk) disable iff (!checks_on)
    edge_write |-> dummy_begun[edge_write_seg])
  else $error("start of the segment %0d dummy pass rewritten before it was read", edge_write_seg);

  a_edge_written_once :
  assert property (@(posedge clk) disable iff (!checks_on)
    edge_write |-> !edge_written[edge_write_seg])
  else $error("start of the segment %0d dummy pass written twice", edge_write_seg);

  a_start_complete :
  assert property (@(posedge clk) disable iff (!checks_on)
    cfg_take && half_seen |-> (&side_written) && (&edge_written) && (&dummy_begun))
  else $error("half-iteration ends with the fix-up or the stored starts incomplete");

  // The popped step's read index j decides, from the geometry alone, whether
  // the LLR unit takes the fixed-up metric: j below 9 and not in a first
  // window shorter than 16 steps.
  int   pop_index;
  int   seg_len;
  int   first_len;
  logic pop_fixed;

  always_comb begin
    if (lifo_pop_seg) begin
      pop_index = int'(pop_step) - int'(cfg_s0);
      seg_len   = int'(cfg_s1);
    end else begin
      pop_index = int'(cfg_s0) - 1 - int'(pop_step);
      seg_len   = int'(cfg_s0);
    end
    first_len = seg_len - WIN_LEN * ((seg_len + WIN_LEN - 1) / WIN_LEN - 1);
    pop_fixed = (pop_index < FixLen) && !(first_len < WIN_LEN && pop_index < first_len);
  end

  a_side_rule :
  assert property (@(posedge clk) disable iff (!checks_on)
    lifo_pop && lifo_full[lifo_pop_addr] |-> side_read == pop_fixed)
  else
    $error(
        "segment %0d step %0d (read index %0d): fix-up use %0d, expected %0d",
        $sampled(
            lifo_pop_seg
        ),
        $sampled(
            pop_step
        ),
        $sampled(
            pop_index
        ),
        $sampled(
            side_read
        ),
        $sampled(
            pop_fixed
        )
    );

  a_side_index :
  assert property (@(posedge clk) disable iff (!checks_on)
    side_read && lifo_full[lifo_pop_addr] |-> side_read_seg == lifo_pop_seg &&
        int'(side_read_index) == pop_index)
  else $error("side entry %0d read for read index %0d", side_read_index, pop_index);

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
  else $error("window pass starts without its acquisition step");

  a_window_follows_pop :
  assert property (@(posedge clk) disable iff (!checks_on) window_valid_out |-> $past(
      pop_valid_l1, 2
  ))
  else $error("window pass result without a pop");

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
    .sched_all_step    (sched_all_step),
    .stream_valid_out  (stream_valid_out),
    .stream_metric_out (stream_metric_out),
    .stream_end_capture(stream_end_d[2] && stream_valid_out),
    .stream_end_seg    (stream_end_seg_d[2]),
    .acq_valid_out     (acq_valid_out),
    .acq_metric_out    (acq_metric_out),
    .window_valid_out  (window_valid_out),
    .window_metric_out (window_metric_out),
    .pop_valid_l1      (pop_valid_l1),
    .pop_seg_l1        (pop_seg_l1),
    .pop_first_l1      (pop_first_l1),
    .pop_last_win_l1   (pop_last_win_l1),
    .llr_valid         (llr_valid),
    .lifo_push         (u_lifo.lifo_push_valid),
    .lifo_push_seg     (u_lifo.lifo_push_seg),
    .lifo_push_win_last(u_lifo.lifo_push_win_last),
    .lifo_push_addr    ({u_lifo.lifo_push_seg, u_lifo.push_bank, u_lifo.push_pos}),
    .lifo_pop          (u_lifo.rd_en),
    .lifo_pop_seg      (u_lifo.rd_seg),
    .lifo_pop_start    (u_lifo.pop_start[u_lifo.rd_seg]),
    .lifo_pop_addr     (u_lifo.rd_addr),
    .lifo_pop_now      (u_lifo.pop_now),
    .cfg_s0            (cfg_q.geom.s0),
    .cfg_s1            (cfg_q.geom.s1),
    .start_issue       (u_start.issue),
    .start_dummy_begin (u_start.trigger),
    .start_valid_out   (u_start.acs_valid_out),
    .start_metric_out  (u_start.acs_metric_out),
    .start_in_valid    (u_start.start_in_valid),
    .start_in_seg      (u_start.start_in_seg),
    .start_read_count  (u_start.read_count),
    .start_dummy_issue (u_start.dummy_issue),
    .start_dummy_entry (u_start.dummy_entry),
    .start_fix_entry   (u_start.fix_entry),
    .side_write        (u_start.tag_d[3].valid && u_start.acs_valid_out),
    .side_write_seg    (u_start.tag_d[3].seg),
    .side_write_index  (u_start.tag_d[3].index),
    .side_read         (u_start.rd_use),
    .side_read_seg     (u_start.start_rd_seg),
    .side_read_index   (u_start.rd_index[3:0]),
    .edge_write        (window_acq_d[2] && window_valid_out),
    .edge_write_seg    (!window_seg_d[2])
);
