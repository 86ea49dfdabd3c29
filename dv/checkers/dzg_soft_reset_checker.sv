// =============================================================================
// dzg_soft_reset_checker.sv : datapath reset timing and its hard-reset copy
// =============================================================================

module dzg_soft_reset_checker (
    input logic clk,
    input logic hard_rst_n,
    input logic soft_reset,
    input logic datapath_arst_n,
    input logic rst_n,
    input logic datapath_alive
);

  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation, so the checks start after an edge has seen the block reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!hard_rst_n) reset_seen <= 1'b1;
  end

  // ===========================================================================
  // Clear
  // ===========================================================================

  // The clear lands a cycle after the request, when the hard-reset side has
  // already stopped sampling the datapath. hard_rst_n is also sampled, because
  // the disable sees its release at the edge that makes it.
  a_clear_after_request :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
      hard_rst_n && !datapath_arst_n |-> $past(soft_reset))
  else $error("soft reset: datapath clear without a request in the cycle before");

  // The release edges are those of the request
  a_clear_release :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
      hard_rst_n && !soft_reset |-> datapath_arst_n)
  else $error("soft reset: datapath clear held after the request fell");

  // Both inputs of the clear change at separate edges, so it has no glitch
  a_request_spacing :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
      $changed(soft_reset) |=> $stable(soft_reset))
  else $error("soft reset: request changed at two edges in a row");

  // ===========================================================================
  // Hard-reset copy
  // ===========================================================================

  a_copy_matches :
  assert property (@(posedge clk) disable iff (!hard_rst_n || !reset_seen)
      datapath_alive == rst_n)
  else $error("soft reset: copy %b differs from the datapath reset %b", $sampled(datapath_alive),
               $sampled(rst_n));

  c_clear :
  cover property (@(posedge clk) disable iff (!hard_rst_n) $fell(rst_n));

endmodule

bind dzg_soft_reset dzg_soft_reset_checker u_soft_reset_checker (
    .clk            (clk),
    .hard_rst_n     (hard_rst_n),
    .soft_reset     (soft_reset),
    .datapath_arst_n(datapath_arst_n),
    .rst_n          (rst_n),
    .datapath_alive (datapath_alive)
);
