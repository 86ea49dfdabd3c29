// =============================================================================
// dzg_gls_reset_checker.sv : known control outputs from reset onwards
// =============================================================================

module dzg_gls_reset_checker #(
    parameter int      SYNC_STAGES  = 2,
    parameter realtime OUTPUT_DELAY = 100ps
) (
    input logic aclk,
    input logic aresetn,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tlast,
    input logic m_axis_tuser,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid
);

  // ===========================================================================
  // Reset phase
  // ===========================================================================

  // held low in reset, then tlast and tuser, in the order the messages print
  wire [6:0] held_low = {
    s_axis_tready,
    m_axis_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid
  };
  wire [8:0] controls = {held_low, m_axis_tlast, m_axis_tuser};

  bit reset_seen;
  realtime reset_fall;
  int unsigned edges_released;
  longint unsigned reset_cycles;
  longint unsigned released_cycles;
  longint unsigned skipped_samples;

  initial begin
    reset_seen      = 1'b0;
    reset_fall      = 0;
    reset_cycles    = 0;
    released_cycles = 0;
    skipped_samples = 0;
  end

  always @(negedge aresetn) begin
    reset_seen = 1'b1;
    reset_fall = $realtime;
  end

  // edges with aresetn high, up to the synchronizer depth
  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      edges_released <= 0;
    end else if (edges_released < SYNC_STAGES) begin
      edges_released <= edges_released + 1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Sampled mid-cycle, once the zero-delay netlist has settled. The #0 lets
  // a reset driven at this edge be seen first. A reset that fell within the
  // shell's output delay is not yet at the ports, so that sample is skipped.
  always @(negedge aclk) begin
    #0;
    if (reset_seen && !aresetn && ($realtime - reset_fall <= OUTPUT_DELAY)) begin
      skipped_samples++;
    end else if (reset_seen && (!aresetn || (edges_released < SYNC_STAGES))) begin
      reset_cycles++;
      a_low_in_reset :
      assert (!$isunknown(held_low) && (held_low == '0))
      else dzg_tb_pkg::report_error($sformatf("reset_checker: outputs %b in reset", held_low));
    end else if (reset_seen) begin
      released_cycles++;
      a_known :
      assert (!$isunknown(controls))
      else dzg_tb_pkg::report_error($sformatf("reset_checker: outputs %b after release", controls));
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  final begin
    $display("RESET_CHECK %0d cycles in reset, %0d after release, %0d skipped at a reset edge",
             reset_cycles, released_cycles, skipped_samples);
    if ((reset_cycles == 0) || (released_cycles == 0)) $error("reset_checker: a phase unchecked");
  end

endmodule
