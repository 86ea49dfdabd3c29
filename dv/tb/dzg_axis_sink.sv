// =============================================================================
// dzg_axis_sink.sv : AXI4-Stream sink with random backpressure
// =============================================================================

module dzg_axis_sink (
  input  logic aclk,
  input  logic aresetn,
  input  logic s_axis_tvalid,
  output logic s_axis_tready
);

  int unsigned ready_percent = 100;
  int unsigned received;
  bit          hold          = 1'b0;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      s_axis_tready <= 1'b0;
      received      <= 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) received <= received + 1;
      s_axis_tready <= !hold && ($urandom_range(99) < ready_percent);
    end
  end

endmodule
