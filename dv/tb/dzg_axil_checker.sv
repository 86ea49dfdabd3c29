// =============================================================================
// dzg_axil_checker.sv : AXI4-Lite protocol checks at the register port
// =============================================================================

module dzg_axil_checker (
  input logic        aclk,
  input logic        aresetn,
  input logic        awvalid,
  input logic        awready,
  input logic [11:0] awaddr,
  input logic        wvalid,
  input logic        wready,
  input logic [31:0] wdata,
  input logic [3:0]  wstrb,
  input logic        bvalid,
  input logic        bready,
  input logic [1:0]  bresp,
  input logic        arvalid,
  input logic        arready,
  input logic [11:0] araddr,
  input logic        rvalid,
  input logic        rready,
  input logic [31:0] rdata,
  input logic [1:0]  rresp
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Reset window and outstanding transfers
  // ===========================================================================

  logic [1:0] since_reset;
  int         aw_count;
  int         w_count;
  int         b_count;
  int         ar_count;
  int         r_count;

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      since_reset <= '0;
      aw_count    <= 0;
      w_count     <= 0;
      b_count     <= 0;
      ar_count    <= 0;
      r_count     <= 0;
    end else begin
      if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
    end
  end

  wire in_reset_window = !aresetn || (since_reset < 2'd2);

  // The reset rule is sampled at the falling edge, which sees the values of
  // the next rising edge. A flop whose reset is already low at time zero gets
  // no reset edge in simulation and is cleared only at the first rising edge.


  // a response may come in the cycle after both its address and data are taken
  wire b_allowed = (b_count < aw_count) && (b_count < w_count);
  wire r_allowed = (r_count < ar_count);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet : assert property (@(negedge aclk) in_reset_window |-> !(awready || wready || arready || bvalid || rvalid))
  else dzg_tb_pkg::report_error("axil: ready or response valid high in reset");

  a_reset_requests : assert property (@(posedge aclk) !aresetn |-> !(awvalid || wvalid || arvalid))
  else dzg_tb_pkg::report_error("axil: request valid high in reset");

  a_known : assert property (@(posedge aclk) disable iff (!aresetn)
                             !$isunknown({awvalid, awready, wvalid, wready, bvalid, bready,
                                          arvalid, arready, rvalid, rready}))
  else dzg_tb_pkg::report_error("axil: handshake signal unknown");

  // ===========================================================================
  // Master side
  // ===========================================================================

  a_aw_hold : assert property (@(posedge aclk) disable iff (!aresetn)
                               awvalid && !awready |=> awvalid && $stable(awaddr))
  else dzg_tb_pkg::report_error("axil: write address changed before it was accepted");

  a_w_hold : assert property (@(posedge aclk) disable iff (!aresetn)
                              wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
  else dzg_tb_pkg::report_error("axil: write data changed before it was accepted");

  a_ar_hold : assert property (@(posedge aclk) disable iff (!aresetn)
                               arvalid && !arready |=> arvalid && $stable(araddr))
  else dzg_tb_pkg::report_error("axil: read address changed before it was accepted");

  // ===========================================================================
  // Slave side
  // ===========================================================================

  a_b_hold : assert property (@(posedge aclk) disable iff (!aresetn)
                              bvalid && !bready |=> bvalid && $stable(bresp))
  else dzg_tb_pkg::report_error("axil: write response changed before it was accepted");

  a_r_hold : assert property (@(posedge aclk) disable iff (!aresetn)
                              rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else dzg_tb_pkg::report_error("axil: read data changed before it was accepted");

  a_b_after_request : assert property (@(posedge aclk) disable iff (!aresetn) bvalid |-> b_allowed)
  else dzg_tb_pkg::report_error("axil: write response without an outstanding write");

  a_r_after_request : assert property (@(posedge aclk) disable iff (!aresetn) rvalid |-> r_allowed)
  else dzg_tb_pkg::report_error("axil: read data without an outstanding read");

  a_bresp_legal : assert property (@(posedge aclk) disable iff (!aresetn)
                                   bvalid |-> (bresp == RESP_OKAY) || (bresp == RESP_SLVERR))
  else dzg_tb_pkg::report_error("axil: write response neither OKAY nor SLVERR");

  a_rresp_legal : assert property (@(posedge aclk) disable iff (!aresetn)
                                   rvalid |-> (rresp == RESP_OKAY) || (rresp == RESP_SLVERR))
  else dzg_tb_pkg::report_error("axil: read response neither OKAY nor SLVERR");

  a_rdata_known : assert property (@(posedge aclk) disable iff (!aresetn) rvalid |-> !$isunknown({rdata, rresp}))
  else dzg_tb_pkg::report_error("axil: read data unknown");

endmodule
