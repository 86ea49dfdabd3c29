// =============================================================================
// dzg_polar_checker.sv : polar decoder stream handshakes and port reset
// =============================================================================

module dzg_polar_checker (
    input logic        aclk,
    input logic        aresetn,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        m_axis_tuser,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_rvalid
);

  // first edges at which the ports can take a transfer after a block reset
  localparam int RegsEdge = 3;
  localparam int StreamEdge = 6;

  // read by a testbench at the end of a run
  int unsigned input_beats;
  int unsigned output_beats;

  // ===========================================================================
  // Edges since the block reset
  // ===========================================================================

  logic [2:0] release_edges_q;

  always_ff @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      release_edges_q <= '0;
      input_beats     <= 0;
      output_beats    <= 0;
    end else begin
      if (release_edges_q != 3'd7) release_edges_q <= release_edges_q + 1'b1;
      if (s_axis_tvalid && s_axis_tready) input_beats <= input_beats + 1;
      if (m_axis_tvalid && m_axis_tready) output_beats <= output_beats + 1;
    end
  end

  // ===========================================================================
  // Output stream
  // ===========================================================================

  a_m_valid_holds :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("polar: m_axis_tvalid fell without a transfer");

  a_m_beat_holds :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axis_tvalid && !m_axis_tready |=>
      $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("polar: m_axis beat changed while stalled");

  a_m_last_is_status :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axis_tvalid |-> m_axis_tlast == m_axis_tuser)
  else $error("polar: tlast and tuser differ on an output beat");

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The reset rules are sampled at the falling edge, which sees the values
  // of the next rising edge. A flop whose reset is already low at time zero
  // gets no reset edge in simulation and is cleared only at the first rising
  // edge, so the rules start after that edge.
  bit clock_seen = 1'b0;

  always @(posedge aclk) clock_seen <= 1'b1;

  a_reset_streams :
  assert property (@(negedge aclk) clock_seen && !aresetn |-> !s_axis_tready && !m_axis_tvalid)
  else $error("polar: stream handshake signal high during the block reset");

  a_reset_regs :
  assert property (@(negedge aclk)
      clock_seen && !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid)
  else $error("polar: register port handshake signal high during the block reset");

  a_soft_reset_input :
  assert property (@(negedge aclk) clock_seen && !rst_n |-> !s_axis_tready)
  else $error("polar: s_axis_tready high while the decoder is in reset");

  a_regs_release :
  assert property (@(posedge aclk) disable iff (!aresetn)
      release_edges_q < 3'(RegsEdge) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("polar: register port ready before edge %0d of the reset release", RegsEdge);

  a_stream_release :
  assert property (@(posedge aclk) disable iff (!aresetn)
      release_edges_q < 3'(StreamEdge) |-> !s_axis_tready)
  else $error("polar: s_axis_tready before edge %0d of the reset release", StreamEdge);

  c_input_stall :
  cover property (@(posedge aclk) disable iff (!aresetn) s_axis_tvalid && !s_axis_tready && rst_n);

  c_output_stall :
  cover property (@(posedge aclk) disable iff (!aresetn) m_axis_tvalid && !m_axis_tready);

endmodule

bind dzg_polar dzg_polar_checker u_polar_checker (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid)
);
