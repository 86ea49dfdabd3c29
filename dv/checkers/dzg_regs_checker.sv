// =============================================================================
// dzg_regs_checker.sv : AXI4-Lite slave and counter assertions
// =============================================================================

module dzg_regs_checker (
    input logic        clk,
    input logic        hard_rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        aw_full_q,
    input logic        w_full_q,
    input logic        clear_counters,
    input logic        soft_reset_q,
    input logic        reset_regs_datapath_alive,
    input logic        ingress_regs_hdr_accepted,
    input logic [ 7:0] dropped_q,
    input logic [31:0] jobs_in_q,
    input logic [31:0] jobs_out_q
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Sampled at the falling edge, which sees the values of the next rising edge.
  // A flop whose reset is already low at time zero gets no reset edge in
  // simulation and is cleared only at the first rising edge.
  a_no_ready_in_reset :
  assert property (@(negedge clk) !hard_rst_n |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                   !s_axil_rvalid)
  else $error("AXI4-Lite ready or valid high during reset");

  // ===========================================================================
  // Responses held until accepted
  // ===========================================================================

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before acceptance");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed before acceptance");

  // ===========================================================================
  // One outstanding transfer each way
  // ===========================================================================

  a_one_write :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("write accepted while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!hard_rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("read accepted while a response is pending");

  a_response_after_write :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    aw_full_q && w_full_q |=> s_axil_bvalid && !aw_full_q && !w_full_q)
  else $error("write with address and data did not produce a response");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_bvalid |-> (s_axil_bresp[0] == 1'b0))
  else $error("write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_rvalid |-> (s_axil_rresp[0] == 1'b0))
  else $error("read response other than OKAY or SLVERR");

  // ===========================================================================
  // Counters
  // ===========================================================================

  a_clear_wins :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    clear_counters |=> (jobs_in_q == '0) && (jobs_out_q == '0))
  else $error("counters not cleared in the cycle after clear_counters");

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  // reset_regs_datapath_alive is the hard-reset copy of the datapath reset.
  // It falls in the cycle after the request, when the datapath clear lands.
  a_copy_after_request :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    soft_reset_q |=> !reset_regs_datapath_alive)
  else $error("datapath still out of reset in the cycle after a soft reset request");

  // The input port closes with the request, so a header taken at the commit
  // edge is reported before the datapath clear lands, and none after it
  a_no_header_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    !reset_regs_datapath_alive |-> !ingress_regs_hdr_accepted)
  else $error("header accepted while the datapath is in reset");

  a_drop_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
    dropped_q != '0 |-> !$past(reset_regs_datapath_alive))
  else $error("jobs counted as dropped outside a soft reset");

  c_write_read_same_cycle :
  cover property (@(posedge clk) disable iff (!hard_rst_n)
    s_axil_awvalid && s_axil_awready && s_axil_arvalid && s_axil_arready);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!hard_rst_n) w_full_q && !aw_full_q);

endmodule

bind dzg_regs dzg_regs_checker u_regs_checker (
    .clk                      (clk),
    .hard_rst_n               (hard_rst_n),
    .s_axil_awvalid           (s_axil_awvalid),
    .s_axil_awready           (s_axil_awready),
    .s_axil_wready            (s_axil_wready),
    .s_axil_bvalid            (s_axil_bvalid),
    .s_axil_bready            (s_axil_bready),
    .s_axil_bresp             (s_axil_bresp),
    .s_axil_arvalid           (s_axil_arvalid),
    .s_axil_arready           (s_axil_arready),
    .s_axil_rvalid            (s_axil_rvalid),
    .s_axil_rready            (s_axil_rready),
    .s_axil_rdata             (s_axil_rdata),
    .s_axil_rresp             (s_axil_rresp),
    .aw_full_q                (aw_full_q),
    .w_full_q                 (w_full_q),
    .clear_counters           (clear_counters),
    .soft_reset_q             (soft_reset_q),
    .reset_regs_datapath_alive(reset_regs_datapath_alive),
    .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
    .dropped_q                (dropped_q),
    .jobs_in_q                (jobs_in_q),
    .jobs_out_q               (jobs_out_q)
);
