// =============================================================================
// dzg_ldpc_regs.sv : AXI4-Lite registers and job counters
// =============================================================================

module dzg_ldpc_regs
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic hard_rst_n,
    input logic reset_regs_datapath_alive,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    // The two low address bits, the protection bits and the write bits
    // above the widest register are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic         regs_all_soft_reset,
    input  logic         ingress_regs_hdr_accepted,
    input  logic         ingress_regs_in_packet,
    input  logic         egress_regs_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ldpc_status_t egress_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         egress_regs_out_packet,
    input  logic         ctrl_regs_busy
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int IndexW = 10;

  typedef enum logic [IndexW-1:0] {
    REG_ID            = 10'd0,
    REG_VERSION       = 10'd1,
    REG_CONFIG        = 10'd2,
    REG_CTRL          = 10'd3,
    REG_STATUS        = 10'd4,
    REG_ERR_STATUS    = 10'd5,
    REG_JOBS_IN       = 10'd6,
    REG_JOBS_OUT      = 10'd7,
    REG_JOBS_ERR      = 10'd8,
    REG_JOBS_ABORTED  = 10'd9,
    REG_ITERATIONS    = 10'd10,
    REG_NOT_CONVERGED = 10'd11,
    REG_CRC_FAILS     = 10'd12
  } reg_index_e;

  localparam logic [31:0] IdValue = 32'h445A_4C44;
  localparam logic [31:0] VersionValue = 32'h0000_0001;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int ErrBits = 12;
  localparam int WriteW = ErrBits;
  localparam int WriteBytes = (WriteW + 7) / 8;
  localparam int FlightW = 8;

  function automatic logic mapped(input logic [IndexW-1:0] index);
    return index <= REG_CRC_FAILS;
  endfunction

  // ===========================================================================
  // Write channel
  // ===========================================================================

  // Address and data are held separately, so either may come first
  logic                  port_ready_q;
  logic                  aw_held_q;
  logic [    IndexW-1:0] aw_index_q;
  logic                  w_held_q;
  logic [    WriteW-1:0] w_data_q;
  logic [WriteBytes-1:0] w_strb_q;
  logic                  b_valid_q;
  logic [           1:0] b_resp_q;
  logic                  write_commit;
  logic [    WriteW-1:0] write_mask;

  assign s_axil_awready = port_ready_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = port_ready_q && !w_held_q && !b_valid_q;
  assign write_commit   = aw_held_q && w_held_q;

  always_comb begin
    for (int i = 0; i < WriteW; i++) begin
      write_mask[i] = w_strb_q[i/8];
    end
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      port_ready_q <= 1'b0;
      aw_held_q    <= 1'b0;
      aw_index_q   <= '0;
      w_held_q     <= 1'b0;
      w_data_q     <= '0;
      w_strb_q     <= '0;
      b_valid_q    <= 1'b0;
      b_resp_q     <= RespOkay;
    end else begin
      port_ready_q <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q  <= 1'b1;
        aw_index_q <= s_axil_awaddr[11:2];
      end else if (write_commit) begin
        aw_held_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata[WriteW-1:0];
        w_strb_q <= s_axil_wstrb[WriteBytes-1:0];
      end else if (write_commit) begin
        w_held_q <= 1'b0;
      end

      if (write_commit) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= mapped(aw_index_q) ? RespOkay : RespSlverr;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  logic write_ctrl;
  logic write_err_status;
  logic clear_counters;

  assign write_ctrl       = write_commit && (aw_index_q == REG_CTRL) && w_strb_q[0];
  assign write_err_status = write_commit && (aw_index_q == REG_ERR_STATUS);
  assign clear_counters   = write_ctrl && w_data_q[1];

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  logic soft_reset_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      soft_reset_q <= 1'b0;
    end else if (write_ctrl) begin
      soft_reset_q <= w_data_q[0];
    end
  end

  assign regs_all_soft_reset = soft_reset_q;

  // ===========================================================================
  // Jobs in the block
  // ===========================================================================

  // Jobs are counted from header to status beat so that the ones lost in a
  // soft reset can be added to JOBS_ABORTED. A job whose output has started
  // survives, because egress still closes it with a status beat of its own.
  // The datapath reset is read through its hard-reset copy, which is steady
  // while the clear lands.
  logic [FlightW-1:0] flight_count;
  logic [FlightW-1:0] flight_next;
  logic [FlightW-1:0] flight_survivors;
  logic [FlightW-1:0] flight_dropped;
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] dropped_q;

  // A status beat of a job already counted as dropped must not wrap the count
  always_comb begin
    flight_count = flight_q + FlightW'(ingress_regs_hdr_accepted);
    if (egress_regs_status_valid && flight_count != '0) begin
      flight_count = flight_count - 1'b1;
    end

    // A beat loaded at the edge that accepts a status beat opens the next
    // packet, so the packet flag alone names the job whose output has started
    flight_survivors = FlightW'(egress_regs_out_packet);
    flight_next      = flight_count;
    flight_dropped   = '0;
    if (!reset_regs_datapath_alive) begin
      flight_next = flight_survivors;
      if (flight_count > flight_survivors) begin
        flight_dropped = flight_count - flight_survivors;
      end
    end
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      flight_q  <= '0;
      dropped_q <= '0;
    end else begin
      flight_q  <= flight_next;
      dropped_q <= flight_dropped;
    end
  end

  // ===========================================================================
  // Status beat events
  // ===========================================================================

  logic [ERR_W-1:0] status_err;
  logic             status_rejected;
  logic             status_aborted;
  logic             status_not_converged;
  logic             status_crc_fail;

  assign status_err = egress_regs_status.err;
  assign status_rejected = egress_regs_status_valid && (status_err >= ERR_Z) &&
                           (status_err <= ERR_LONG);
  assign status_aborted = egress_regs_status_valid && egress_regs_status.aborted;
  assign status_not_converged = egress_regs_status_valid && (status_err == ERR_NONE) &&
                                !egress_regs_status.aborted && !egress_regs_status.converged;
  assign status_crc_fail = egress_regs_status_valid && egress_regs_status.crc_checked &&
                           !egress_regs_status.crc_pass;

  // ===========================================================================
  // Error status
  // ===========================================================================

  logic [ErrBits-1:0] err_status_q;
  logic [ErrBits-1:0] err_set;
  logic [ErrBits-1:0] err_clear;

  always_comb begin
    err_set = '0;
    for (int e = 1; e < ErrBits; e++) begin
      err_set[e] = egress_regs_status_valid && (status_err == ERR_W'(e));
    end

    err_clear = '0;
    if (write_err_status) begin
      err_clear = w_data_q & write_mask;
    end
    err_clear[0] = 1'b0;
  end

  // A bit set and cleared in one cycle stays set
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      err_status_q <= '0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [31:0] jobs_in_q;
  logic [31:0] jobs_out_q;
  logic [31:0] jobs_err_q;
  logic [31:0] jobs_aborted_q;
  logic [31:0] iterations_q;
  logic [31:0] not_converged_q;
  logic [31:0] crc_fails_q;
  logic [31:0] iterations_add;

  assign iterations_add = egress_regs_status_valid ? 32'(egress_regs_status.iterations) : '0;

  // A clear drops the events of its own cycle
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      jobs_in_q       <= '0;
      jobs_out_q      <= '0;
      jobs_err_q      <= '0;
      jobs_aborted_q  <= '0;
      iterations_q    <= '0;
      not_converged_q <= '0;
      crc_fails_q     <= '0;
    end else if (clear_counters) begin
      jobs_in_q       <= '0;
      jobs_out_q      <= '0;
      jobs_err_q      <= '0;
      jobs_aborted_q  <= '0;
      iterations_q    <= '0;
      not_converged_q <= '0;
      crc_fails_q     <= '0;
    end else begin
      jobs_in_q       <= jobs_in_q + 32'(ingress_regs_hdr_accepted);
      jobs_out_q      <= jobs_out_q + 32'(egress_regs_status_valid);
      jobs_err_q      <= jobs_err_q + 32'(status_rejected);
      jobs_aborted_q  <= jobs_aborted_q + 32'(status_aborted) + 32'(dropped_q);
      iterations_q    <= iterations_q + iterations_add;
      not_converged_q <= not_converged_q + 32'(status_not_converged);
      crc_fails_q     <= crc_fails_q + 32'(status_crc_fail);
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================

  logic              r_valid_q;
  logic [      31:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic [IndexW-1:0] read_index;
  logic [      31:0] read_value;
  logic              busy;

  assign s_axil_arready = port_ready_q && !r_valid_q;
  assign read_index     = s_axil_araddr[11:2];

  // The datapath's busy flag is read only while the datapath is out of reset
  assign busy           = (flight_q != '0) || (ctrl_regs_busy && reset_regs_datapath_alive);

  always_comb begin
    case (read_index)
      REG_ID:            read_value = IdValue;
      REG_VERSION:       read_value = VersionValue;
      REG_CONFIG:        read_value = 32'(Z_MAX);
      REG_CTRL:          read_value = {31'b0, soft_reset_q};
      REG_STATUS: begin
        read_value = {28'b0, egress_regs_out_packet, ingress_regs_in_packet, soft_reset_q, busy};
      end
      REG_ERR_STATUS:    read_value = 32'(err_status_q);
      REG_JOBS_IN:       read_value = jobs_in_q;
      REG_JOBS_OUT:      read_value = jobs_out_q;
      REG_JOBS_ERR:      read_value = jobs_err_q;
      REG_JOBS_ABORTED:  read_value = jobs_aborted_q;
      REG_ITERATIONS:    read_value = iterations_q;
      REG_NOT_CONVERGED: read_value = not_converged_q;
      REG_CRC_FAILS:     read_value = crc_fails_q;
      default:           read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RespOkay;
    end else if (s_axil_arvalid && s_axil_arready) begin
      r_valid_q <= 1'b1;
      r_data_q  <= read_value;
      r_resp_q  <= mapped(read_index) ? RespOkay : RespSlverr;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

endmodule
