// =============================================================================
// dzg_axis_checker.sv : AXI4-Stream protocol checks at one port
// =============================================================================

module dzg_axis_checker #(
  parameter string NAME          = "axis",
  parameter int    DATA_W        = 128,
  parameter bit    HAS_USER      = 1'b0,
  parameter bit    DUT_IS_MASTER = 1'b0
) (
  input logic              aclk,
  input logic              aresetn,
  input logic              tvalid,
  input logic              tready,
  input logic [DATA_W-1:0] tdata,
  input logic              tlast,
  input logic              tuser
);

  // ===========================================================================
  // Reset window
  // ===========================================================================

  // Cycles since aresetn was first seen high, saturating at 3; the port is in
  // reset for the first two.
  logic [1:0] since_reset;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  wire in_reset_window = !aresetn || (since_reset < 2'd2);

  // The reset rule is sampled at the falling edge, which sees the values of
  // the next rising edge. A flop whose reset is already low at time zero gets
  // no reset edge in simulation and is cleared only at the first rising edge.

  wire dut_handshake   = DUT_IS_MASTER ? tvalid : tready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_reset_quiet : assert property (@(negedge aclk) in_reset_window |-> !dut_handshake)
  else dzg_tb_pkg::report_error($sformatf("%s: %s high in reset", NAME, DUT_IS_MASTER ? "tvalid" : "tready"));

  a_known : assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({tvalid, tready}))
  else dzg_tb_pkg::report_error($sformatf("%s: tvalid or tready unknown", NAME));

  a_payload_known : assert property (@(posedge aclk) disable iff (!aresetn) tvalid |-> !$isunknown({tdata, tlast, tuser}))
  else dzg_tb_pkg::report_error($sformatf("%s: payload unknown while tvalid", NAME));

  a_hold : assert property (@(posedge aclk) disable iff (!aresetn) tvalid && !tready |=> tvalid)
  else dzg_tb_pkg::report_error($sformatf("%s: tvalid dropped before the beat was accepted", NAME));

  a_stable : assert property (@(posedge aclk) disable iff (!aresetn)
                              tvalid && !tready |=> $stable(tdata) && $stable(tlast) && $stable(tuser))
  else dzg_tb_pkg::report_error($sformatf("%s: payload changed before the beat was accepted", NAME));

  // status beat and only the status beat carries tuser
  if (HAS_USER) begin : g_user
    a_user_last : assert property (@(posedge aclk) disable iff (!aresetn) tvalid |-> (tuser == tlast))
    else dzg_tb_pkg::report_error($sformatf("%s: tuser differs from tlast", NAME));
  end

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_stall : cover property (@(posedge aclk) disable iff (!aresetn) tvalid && !tready);
  c_last  : cover property (@(posedge aclk) disable iff (!aresetn) tvalid && tready && tlast);

endmodule
