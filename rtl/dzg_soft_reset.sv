// =============================================================================
// dzg_soft_reset.sv : datapath reset from the soft-reset request
// =============================================================================

module dzg_soft_reset (
    input  logic clk,
    input  logic hard_rst_n,
    input  logic soft_reset,
    output logic rst_n,
    output logic datapath_alive
);

  // ===========================================================================
  // Request delay and datapath copy
  // ===========================================================================

  // The clear follows the request by one cycle, so the hard-reset side has
  // already stopped sampling the datapath in the cycle in which it lands.
  // datapath_alive_q is a hard-reset copy of rst_n. soft_reset_d_q leaves the
  // block reset high, so the copy also rises at the edge at which the
  // synchronizer releases rst_n.
  logic soft_reset_d_q;
  logic datapath_alive_q;
  logic datapath_arst_n;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      soft_reset_d_q   <= 1'b1;
      datapath_alive_q <= 1'b0;
    end else begin
      soft_reset_d_q   <= soft_reset;
      datapath_alive_q <= !soft_reset && !soft_reset_d_q;
    end
  end

  // ===========================================================================
  // Datapath reset
  // ===========================================================================

  // Both terms are flops, and the request changes at most once in three edges
  // (one register write at a time), so they never change at the same edge and
  // the clear has no glitch. It releases at the edge that clears the request.
  assign datapath_arst_n = hard_rst_n & ~(soft_reset & soft_reset_d_q);

  dzg_reset_sync u_sync (
      .clk   (clk),
      .arst_n(datapath_arst_n),
      .rst_n (rst_n)
  );

  assign datapath_alive = datapath_alive_q;

endmodule
