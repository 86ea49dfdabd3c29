// =============================================================================
// dzg_polar_regs_checker.sv : AXI4-Lite port, counter and error status checks
// =============================================================================

module dzg_polar_regs_checker
  import dzg_polar_pkg::*;
(
    input logic                 clk,
    input logic                 hard_rst_n,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic          [ 1:0] s_axil_bresp,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic          [11:0] s_axil_araddr,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic          [31:0] s_axil_rdata,
    input logic          [ 1:0] s_axil_rresp,
    input logic                 regs_all_soft_reset,
    input logic                 ingress_regs_hdr_accepted,
    input logic                 egress_regs_status_valid,
    input polar_status_t        egress_regs_status,
    input logic                 aw_held_q,
    input logic                 w_held_q,
    input logic                 write_valid,
    input logic          [ 9:0] write_index,
    input logic                 write_err_status,
    input logic                 clear_counters,
    input logic                 reset_regs_datapath_alive,
    input logic          [ 7:0] flight_q,
    input logic          [ 7:0] dropped_q,
    input logic          [ 7:0] err_status_q,
    input logic          [31:0] jobs_in_q,
    input logic          [31:0] jobs_out_q,
    input logic          [31:0] jobs_err_q,
    input logic          [31:0] jobs_aborted_q,
    input logic          [31:0] crc_fails_q
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int LastIndex = 10;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Sampled at the falling edge, which sees the values of the next rising edge
  a_no_ready_in_reset :
  assert property (@(negedge clk) !hard_rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("regs: AXI4-Lite ready or valid high during reset");

  // ===========================================================================
  // Channel rules
  // ===========================================================================

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("regs: write response dropped or changed before acceptance");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("regs: read response dropped or changed before acceptance");

  a_one_write :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("regs: write channel ready while a response is pending");

  a_aw_once :
  assert property (@(posedge clk) disable iff (!hard_rst_n) aw_held_q |-> !s_axil_awready)
  else $error("regs: second write address taken for one write");

  a_w_once :
  assert property (@(posedge clk) disable iff (!hard_rst_n) w_held_q |-> !s_axil_wready)
  else $error("regs: second write data taken for one write");

  a_one_read :
  assert property (@(posedge clk) disable iff (!hard_rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("regs: read taken while a response is pending");

  a_response_after_write :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      aw_held_q && w_held_q |-> write_valid ##1 s_axil_bvalid && !aw_held_q && !w_held_q)
  else $error("regs: write with address and data gave no response");

  a_response_only_after_write :
  assert property (@(posedge clk) disable iff (!hard_rst_n) $rose(
      s_axil_bvalid
  ) |-> $past(
      write_valid
  ))
  else $error("regs: write response without a write");

  a_write_response :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      write_valid |=> s_axil_bresp == ((int'($past(
      write_index
  )) > LastIndex) ? RespSlverr : RespOkay))
  else $error("regs: write response %b for index %0d", s_axil_bresp, $past(write_index));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!hard_rst_n) s_axil_bvalid |-> !s_axil_bresp[0])
  else $error("regs: write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!hard_rst_n) s_axil_rvalid |-> !s_axil_rresp[0])
  else $error("regs: read response other than OKAY or SLVERR");

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic        read_fire;
  logic        read_unmapped;
  logic        read_fixed;
  logic [31:0] read_fixed_value;
  logic        read_check_q;
  logic        unmapped_check_q;
  logic        fixed_check_q;
  logic [31:0] fixed_value_q;

  assign read_fire     = s_axil_arvalid && s_axil_arready;
  assign read_unmapped = int'(s_axil_araddr[11:2]) > LastIndex;
  assign read_fixed    = s_axil_araddr[11:2] <= 10'd2;

  always_comb begin
    case (s_axil_araddr[3:2])
      2'd0:    read_fixed_value = 32'h445A_504C;
      2'd1:    read_fixed_value = 32'h0000_0001;
      default: read_fixed_value = {16'b0, 4'(NMAX_LOG), 8'(P), 4'(L_MAX)};
    endcase
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      read_check_q     <= 1'b0;
      fixed_check_q    <= 1'b0;
      unmapped_check_q <= 1'b0;
    end else begin
      read_check_q     <= read_fire;
      fixed_check_q    <= read_fire && read_fixed;
      unmapped_check_q <= read_fire && read_unmapped;
    end
  end

  always_ff @(posedge clk) begin
    fixed_value_q <= read_fixed_value;
  end

  a_read_response :
  assert property (@(posedge clk) disable iff (!hard_rst_n) read_check_q |-> s_axil_rvalid)
  else $error("regs: read address taken without a response in the next cycle");

  a_unmapped_read :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      unmapped_check_q |-> (s_axil_rresp == RespSlverr) && (s_axil_rdata == '0))
  else $error("regs: unmapped read answered %b with %h", s_axil_rresp, s_axil_rdata);

  a_mapped_read :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      read_check_q && !unmapped_check_q |-> s_axil_rresp == RespOkay)
  else $error("regs: mapped read answered %b", s_axil_rresp);

  a_fixed_read :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      fixed_check_q |-> s_axil_rdata == fixed_value_q)
  else $error("regs: ID, VERSION or CONFIG read %h", s_axil_rdata);

  // ===========================================================================
  // Error status
  // ===========================================================================

  logic [7:0] err_event;

  always_comb begin
    err_event = '0;
    if (egress_regs_status_valid && (egress_regs_status.err != ERR_NONE)) begin
      err_event[egress_regs_status.err[2:0]] = 1'b1;
    end
  end

  a_err_bit0_zero :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !err_status_q[0])
  else $error("regs: ERR_STATUS bit 0 set");

  a_err_set :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      egress_regs_status_valid |=> (err_status_q & $past(
      err_event
  )) == $past(
      err_event
  ))
  else $error("regs: ERR_STATUS missed the error code of a status beat");

  a_err_kept :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      !write_err_status |=> (err_status_q & $past(
      err_status_q
  )) == $past(
      err_status_q
  ))
  else $error("regs: ERR_STATUS bit cleared without a write");

  logic [7:0] err_status_prev_q;
  logic [7:0] err_event_prev_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      err_status_prev_q <= '0;
      err_event_prev_q  <= '0;
    end else begin
      err_status_prev_q <= err_status_q;
      err_event_prev_q  <= err_event;
    end
  end

  a_err_only_set :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      (err_status_q & ~err_status_prev_q & ~err_event_prev_q) == '0)
  else $error("regs: ERR_STATUS bit set without a status beat");

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic        status_rejected;
  logic        status_crc_fail;
  logic [31:0] aborted_add;

  assign status_rejected = egress_regs_status_valid && (egress_regs_status.err >= ERR_A) &&
                           (egress_regs_status.err <= ERR_LONG);
  assign status_crc_fail = egress_regs_status_valid && (egress_regs_status.err == ERR_NONE) &&
                           !egress_regs_status.aborted && !egress_regs_status.crc_pass;
  assign aborted_add = 32'(egress_regs_status_valid && egress_regs_status.aborted) + 32'(dropped_q);

  a_clear_wins :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      clear_counters |=>
      (jobs_in_q == '0) && (jobs_out_q == '0) && (jobs_err_q == '0) && (jobs_aborted_q == '0) &&
      (crc_fails_q == '0))
  else $error("regs: counters not cleared in the cycle after clear_counters");

  a_jobs_in_step :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !clear_counters |=> jobs_in_q == $past(
      jobs_in_q
  ) + 32'($past(
      ingress_regs_hdr_accepted
  )))
  else $error("regs: JOBS_IN did not follow the accepted headers");

  a_jobs_out_step :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !clear_counters |=> jobs_out_q == $past(
      jobs_out_q
  ) + 32'($past(
      egress_regs_status_valid
  )))
  else $error("regs: JOBS_OUT did not follow the status beats");

  a_jobs_err_step :
  assert property (@(posedge clk) disable iff (!hard_rst_n) !clear_counters |=> jobs_err_q == $past(
      jobs_err_q
  ) + 32'($past(
      status_rejected
  )))
  else $error("regs: JOBS_ERR did not follow the rejected status beats");

  a_crc_fails_step :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      !clear_counters |=> crc_fails_q == $past(
      crc_fails_q
  ) + 32'($past(
      status_crc_fail
  )))
  else $error("regs: CRC_FAILS did not follow the failed status beats");

  a_jobs_aborted_step :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      !clear_counters |=> jobs_aborted_q == $past(
      jobs_aborted_q
  ) + $past(
      aborted_add
  ))
  else $error("regs: JOBS_ABORTED did not follow the aborted and dropped jobs");

  // Lost jobs are counted only in the cycle after the datapath was in reset
  a_drop_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n) dropped_q != '0 |-> !$past(
      reset_regs_datapath_alive
  ))
  else $error("regs: jobs counted as dropped outside a soft reset");

  a_flight_no_wrap :
  assert property (@(posedge clk) disable iff (!hard_rst_n) flight_q != 8'hFF)
  else $error("regs: count of jobs in the block at its limit");

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  // reset_regs_datapath_alive is the hard-reset copy of the datapath reset.
  // It falls in the cycle after the request, when the datapath clear lands.
  a_copy_after_request :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      regs_all_soft_reset |=> !reset_regs_datapath_alive)
  else $error("regs: datapath still out of reset in the cycle after a soft reset request");

  // The input port closes with the request, so a header taken at the commit
  // edge is reported before the datapath clear lands, and none after it
  a_no_header_in_reset :
  assert property (@(posedge clk) disable iff (!hard_rst_n)
      !reset_regs_datapath_alive |-> !ingress_regs_hdr_accepted)
  else $error("regs: header accepted while the datapath is in reset");

  c_write_read_same_cycle :
  cover property (@(posedge clk) disable iff (!hard_rst_n)
      s_axil_awvalid && s_axil_awready && s_axil_arvalid && s_axil_arready);

  c_read_in_commit_cycle :
  cover property (@(posedge clk) disable iff (!hard_rst_n) write_valid && read_fire);

  c_data_before_address :
  cover property (@(posedge clk) disable iff (!hard_rst_n) w_held_q && !aw_held_q);

  c_soft_reset :
  cover property (@(posedge clk) disable iff (!hard_rst_n) regs_all_soft_reset);

  c_dropped :
  cover property (@(posedge clk) disable iff (!hard_rst_n) dropped_q != '0);

endmodule

bind dzg_polar_regs dzg_polar_regs_checker u_regs_checker (
    .clk                      (clk),
    .hard_rst_n               (hard_rst_n),
    .s_axil_awvalid           (s_axil_awvalid),
    .s_axil_awready           (s_axil_awready),
    .s_axil_wvalid            (s_axil_wvalid),
    .s_axil_wready            (s_axil_wready),
    .s_axil_bvalid            (s_axil_bvalid),
    .s_axil_bready            (s_axil_bready),
    .s_axil_bresp             (s_axil_bresp),
    .s_axil_arvalid           (s_axil_arvalid),
    .s_axil_arready           (s_axil_arready),
    .s_axil_araddr            (s_axil_araddr),
    .s_axil_rvalid            (s_axil_rvalid),
    .s_axil_rready            (s_axil_rready),
    .s_axil_rdata             (s_axil_rdata),
    .s_axil_rresp             (s_axil_rresp),
    .regs_all_soft_reset      (regs_all_soft_reset),
    .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
    .egress_regs_status_valid (egress_regs_status_valid),
    .egress_regs_status       (egress_regs_status),
    .aw_held_q                (u_axil.aw_held_q),
    .w_held_q                 (u_axil.w_held_q),
    .write_valid              (write_valid),
    .write_index              (write_index),
    .write_err_status         (write_err_status),
    .clear_counters           (clear_counters),
    .reset_regs_datapath_alive(reset_regs_datapath_alive),
    .flight_q                 (flight_q),
    .dropped_q                (dropped_q),
    .err_status_q             (err_status_q),
    .jobs_in_q                (jobs_in_q),
    .jobs_out_q               (jobs_out_q),
    .jobs_err_q               (jobs_err_q),
    .jobs_aborted_q           (jobs_aborted_q),
    .crc_fails_q              (crc_fails_q)
);
