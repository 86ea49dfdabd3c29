// =============================================================================
// dzg_polar_release_formal.sv : traceback buffer and payload half free bounds
// =============================================================================

module dzg_polar_release_formal
  import dzg_polar_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                free_job_valid,
    input polar_desc_t         free_job,
    input leaf_type_e          free_leaf_type,
    input logic                free_rate0,
    input logic                free_load_valid,
    input logic [   ERR_W-1:0] free_load_err,
    input logic [  SLOT_W-1:0] free_result_slot,
    input logic [TB_ROW_W-1:0] free_row_data
);

  // Cycles from the trace start to the traceback buffer free beyond K, and
  // from the first payload beat to the payload half free beyond ceil(A / 64)
  localparam int TraceSlack   = 2;
  localparam int PayloadSlack = 0;
  localparam int CountW       = K_W + 1;

  // ===========================================================================
  // Order harness, output always ready
  // ===========================================================================

  dzg_polar_order_formal u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_job_valid  (free_job_valid),
      .free_job        (free_job),
      .free_leaf_type  (free_leaf_type),
      .free_rate0      (free_rate0),
      .free_load_valid (free_load_valid),
      .free_load_err   (free_load_err),
      .free_result_slot(free_result_slot),
      .free_row_data   (free_row_data),
      .free_tready     (1'b1)
  );

  // ===========================================================================
  // Traceback buffer held since the trace start
  // ===========================================================================

  logic              trace_start;
  logic              tbuf_free;
  logic              trace_held_q;
  logic [CountW-1:0] trace_count_q;
  logic [   K_W-1:0] trace_k_q;

  assign trace_start = u_order.u_egress.u_trace.trace_start;
  assign tbuf_free   = u_order.tbuf_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_held_q  <= 1'b0;
      trace_count_q <= '0;
      trace_k_q     <= '0;
    end else begin
      if (trace_start) begin
        trace_held_q  <= 1'b1;
        trace_count_q <= CountW'(1);
        trace_k_q     <= u_order.u_egress.jobq_trace_token.k;
      end else if (tbuf_free) begin
        trace_held_q  <= 1'b0;
        trace_count_q <= '0;
      end else if (trace_held_q) begin
        trace_count_q <= trace_count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Payload half held since the first payload beat
  // ===========================================================================

  logic              payload_first;
  logic              half_free;
  logic              payload_held_q;
  logic [       4:0] payload_count_q;
  logic [       4:0] payload_beats;

  assign payload_first = u_order.u_egress.u_send.queue_pop
                         && (u_order.u_egress.u_send.queue_head.err == ERR_NONE);
  assign half_free     = u_order.u_egress.u_send.half_free_valid_q;
  assign payload_beats = 5'((32'(u_order.u_egress.u_send.job_q.a) + 63) / 64);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_held_q  <= 1'b0;
      payload_count_q <= '0;
    end else begin
      if (payload_first) begin
        payload_held_q  <= 1'b1;
        payload_count_q <= '0;
      end else if (half_free) begin
        payload_held_q  <= 1'b0;
        payload_count_q <= '0;
      end else if (payload_held_q) begin
        payload_count_q <= payload_count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic trace_bound_ok;
  logic payload_bound_ok;

  always_comb begin
    trace_bound_ok   = !trace_held_q || (32'(trace_count_q) <= 32'(trace_k_q) + TraceSlack);
    payload_bound_ok = !payload_held_q || (32'(payload_count_q) <= 32'(payload_beats) + PayloadSlack);
  end

  // ===========================================================================
  // Helpers for the induction
  // ===========================================================================

  logic [1:0] trace_state;
  logic [1:0] send_state;
  logic       release_ok;

  always_comb begin
    trace_state = u_order.u_egress.u_trace.state_q;
    send_state  = u_order.u_egress.u_send.state_q;
    release_ok  = (trace_held_q == ((trace_state == 2'd1) || (trace_state == 2'd2)
                                    || u_order.u_egress.u_trace.free_valid_q))
                  && (!trace_held_q || ((trace_k_q != '0) && (32'(trace_k_q) <= N_MAX)));
    if (trace_state == 2'd1) begin
      release_ok = release_ok && (u_order.u_egress.u_trace.row_q < trace_k_q)
                   && (trace_count_q + CountW'(u_order.u_egress.u_trace.row_q) == CountW'(trace_k_q));
    end
    if (trace_state == 2'd2) release_ok = release_ok && (trace_count_q == CountW'(trace_k_q) + 1'b1);
    if (u_order.u_egress.u_trace.free_valid_q) begin
      release_ok = release_ok && (trace_count_q == CountW'(trace_k_q) + 2'd2);
    end

    // one beat a cycle while the output is ready
    release_ok = release_ok && !u_order.u_egress.u_packer.close_pending_q
                 && (!payload_held_q || u_order.u_egress.datapath_alive_q)
                 && (payload_held_q == ((send_state == 2'd1) || half_free))
                 && (!payload_held_q || ((u_order.u_egress.u_send.job_q.a != '0)
                                         && (32'(u_order.u_egress.u_send.job_q.a) <= N_MAX)
                                         && (32'(u_order.u_egress.u_send.beat_end_q) + 1
                                             == 32'(payload_beats))));
    if (send_state == 2'd1) begin
      release_ok = release_ok && (payload_count_q == 5'(u_order.u_egress.u_send.beat_q))
                   && (u_order.u_egress.u_send.beat_q <= u_order.u_egress.u_send.beat_end_q);
    end
    if (half_free) release_ok = release_ok && (payload_count_q == payload_beats) && (send_state == 2'd2);
  end

`ifdef FORMAL

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      f_trace_bound : assert (trace_bound_ok);
      f_payload_bound : assert (payload_bound_ok);
      f_inv_release : assert (release_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int traces = 0;
  int halves = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && tbuf_free) traces <= traces + 1;
    if (rst_n && half_free) halves <= halves + 1;
  end

  a_trace_bound :
  assert property (@(posedge clk) disable iff (!rst_n) trace_bound_ok)
  else sva_fail("a_trace_bound");
  a_payload_bound :
  assert property (@(posedge clk) disable iff (!rst_n) payload_bound_ok)
  else sva_fail("a_payload_bound");
  a_inv_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok)
  else sva_fail("a_inv_release");

`endif

endmodule
