// =============================================================================
// dzg_regs.sv : AXI4-Lite register file and job counters
// =============================================================================

module dzg_regs
  import dzg_pkg::*;
(
    input  logic                clk,
    input  logic                hard_rst_n,
    input  logic                reset_regs_datapath_alive,
    // AXI4-Lite
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [     11:0] s_axil_awaddr,
    input  logic    [      2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [     31:0] s_axil_wdata,
    input  logic    [      3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic    [      1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [     11:0] s_axil_araddr,
    input  logic    [      2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic    [     31:0] s_axil_rdata,
    output logic    [      1:0] s_axil_rresp,
    // block
    output logic                regs_all_soft_reset,
    output logic    [CRC_W-1:0] regs_ingress_poly_a,
    output logic    [CRC_W-1:0] regs_ingress_poly_b,
    input  logic                ingress_regs_hdr_accepted,
    input  logic                ingress_regs_in_packet,
    input  logic                egress_regs_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t             egress_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                egress_regs_out_packet,
    input  logic                iterctl_regs_busy
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam int INDEX_W = 10;

  typedef enum logic [INDEX_W-1:0] {
    REG_ID           = 10'd0,
    REG_VERSION      = 10'd1,
    REG_CONFIG       = 10'd2,
    REG_CTRL         = 10'd3,
    REG_STATUS       = 10'd4,
    REG_CRC_POLY_A   = 10'd5,
    REG_CRC_POLY_B   = 10'd6,
    REG_ERR_STATUS   = 10'd7,
    REG_JOBS_IN      = 10'd8,
    REG_JOBS_OUT     = 10'd9,
    REG_JOBS_ERR     = 10'd10,
    REG_JOBS_ABORTED = 10'd11,
    REG_CRC_FAILS    = 10'd12
  } reg_index_e;

  localparam logic [31:0] ID_VALUE = 32'h445A_4754;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [23:0] POLY_A_RESET = 24'h86_4CFB;
  localparam logic [23:0] POLY_B_RESET = 24'h80_0063;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ERR_BITS = 12;
  localparam int FLIGHT_W = 8;
  localparam int WRITE_W = CRC_W;
  localparam int WRITE_BYTES = WRITE_W / 8;

  function automatic logic mapped(input logic [INDEX_W-1:0] index);
    return index <= REG_CRC_FAILS;
  endfunction

  // ===========================================================================
  // Write channel
  // ===========================================================================

  logic                   ports_ready_q;
  logic                   aw_full_q;
  logic [    INDEX_W-1:0] aw_index_q;
  logic                   w_full_q;
  logic [    WRITE_W-1:0] w_data_q;
  logic [WRITE_BYTES-1:0] w_strb_q;
  logic                   bvalid_q;
  logic [            1:0] bresp_q;
  logic                   write_commit;
  logic [    WRITE_W-1:0] write_mask;

  assign s_axil_awready = ports_ready_q & ~aw_full_q & ~bvalid_q;
  assign s_axil_wready  = ports_ready_q & ~w_full_q & ~bvalid_q;
  assign write_commit   = aw_full_q & w_full_q;

  always_comb begin
    for (int b = 0; b < WRITE_BYTES; b++) write_mask[8*b+:8] = {8{w_strb_q[b]}};
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      ports_ready_q <= 1'b0;
      aw_full_q     <= 1'b0;
      aw_index_q    <= '0;
      w_full_q      <= 1'b0;
      w_data_q      <= '0;
      w_strb_q      <= '0;
      bvalid_q      <= 1'b0;
      bresp_q       <= RESP_OKAY;
    end else begin
      ports_ready_q <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q  <= 1'b1;
        aw_index_q <= s_axil_awaddr[11:2];
      end else if (write_commit) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata[WRITE_W-1:0];
        w_strb_q <= s_axil_wstrb[WRITE_BYTES-1:0];
      end else if (write_commit) begin
        w_full_q <= 1'b0;
      end

      if (write_commit) begin
        bvalid_q <= 1'b1;
        bresp_q  <= mapped(aw_index_q) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  logic write_ctrl;
  logic write_poly_a;
  logic write_poly_b;
  logic write_err_status;
  logic clear_counters;

  assign write_ctrl       = write_commit && (aw_index_q == REG_CTRL);
  assign write_poly_a     = write_commit && (aw_index_q == REG_CRC_POLY_A);
  assign write_poly_b     = write_commit && (aw_index_q == REG_CRC_POLY_B);
  assign write_err_status = write_commit && (aw_index_q == REG_ERR_STATUS);
  assign clear_counters   = write_ctrl && w_strb_q[0] && w_data_q[1];

  // ===========================================================================
  // Control and polynomials
  // ===========================================================================

  logic             soft_reset_q;
  logic [CRC_W-1:0] poly_a_q;
  logic [CRC_W-1:0] poly_b_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      soft_reset_q <= 1'b0;
      poly_a_q     <= POLY_A_RESET;
      poly_b_q     <= POLY_B_RESET;
    end else begin
      if (write_ctrl && w_strb_q[0]) soft_reset_q <= w_data_q[0];
      if (write_poly_a) poly_a_q <= (poly_a_q & ~write_mask) | (w_data_q & write_mask);
      if (write_poly_b) poly_b_q <= (poly_b_q & ~write_mask) | (w_data_q & write_mask);
    end
  end

  assign regs_all_soft_reset = soft_reset_q;
  assign regs_ingress_poly_a = poly_a_q;
  assign regs_ingress_poly_b = poly_b_q;

  // ===========================================================================
  // Job events
  // ===========================================================================

  // Jobs in the block are tracked so that those lost to a soft reset can be
  // counted. A job whose output has started survives the reset, because it
  // still ends with a status beat of its own. The datapath reset is read
  // through its hard-reset copy, which is steady while the clear lands.
  logic [FLIGHT_W-1:0] in_flight_q;
  logic [FLIGHT_W-1:0] in_flight_events;
  logic [FLIGHT_W-1:0] in_flight_next;
  logic [FLIGHT_W-1:0] dropped;
  logic [FLIGHT_W-1:0] dropped_q;
  logic                surviving;

  assign surviving = egress_regs_out_packet;
  assign in_flight_events = in_flight_q + FLIGHT_W'(ingress_regs_hdr_accepted) -
                            FLIGHT_W'(egress_regs_status_valid);

  always_comb begin
    in_flight_next = in_flight_events;
    dropped        = '0;
    if (!reset_regs_datapath_alive) begin
      in_flight_next = FLIGHT_W'(surviving);
      if (in_flight_events > FLIGHT_W'(surviving))
        dropped = in_flight_events - FLIGHT_W'(surviving);
    end
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      in_flight_q <= '0;
      dropped_q   <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      dropped_q   <= dropped;
    end
  end

  // per status beat
  logic status_aborted;
  logic status_rejected;
  logic status_crc_fail;

  assign status_aborted = egress_regs_status_valid && egress_regs_status.aborted;
  assign status_rejected = egress_regs_status_valid && (egress_regs_status.err >= ERR_K) &&
                           (egress_regs_status.err <= ERR_LONG);
  assign status_crc_fail = egress_regs_status_valid && egress_regs_status.crc_checked &&
                           !egress_regs_status.crc_pass;

  // ===========================================================================
  // Error status and counters
  // ===========================================================================

  logic [ERR_BITS-1:0] err_status_q;
  logic [ERR_BITS-1:0] err_set;
  logic [ERR_BITS-1:0] err_clear;

  always_comb begin
    err_set = '0;
    for (int e = 1; e < ERR_BITS; e++) begin
      if (egress_regs_status_valid && (egress_regs_status.err == err_e'(e))) err_set[e] = 1'b1;
    end
    err_clear = write_err_status ? (w_data_q[ERR_BITS-1:0] & write_mask[ERR_BITS-1:0]) : '0;
    err_clear[0] = 1'b0;
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) err_status_q <= '0;
    else err_status_q <= (err_status_q & ~err_clear) | err_set;
  end

  logic [31:0] jobs_in_q;
  logic [31:0] jobs_out_q;
  logic [31:0] jobs_err_q;
  logic [31:0] jobs_aborted_q;
  logic [31:0] crc_fails_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      jobs_in_q      <= '0;
      jobs_out_q     <= '0;
      jobs_err_q     <= '0;
      jobs_aborted_q <= '0;
      crc_fails_q    <= '0;
    end else if (clear_counters) begin
      jobs_in_q      <= '0;
      jobs_out_q     <= '0;
      jobs_err_q     <= '0;
      jobs_aborted_q <= '0;
      crc_fails_q    <= '0;
    end else begin
      jobs_in_q      <= jobs_in_q + 32'(ingress_regs_hdr_accepted);
      jobs_out_q     <= jobs_out_q + 32'(egress_regs_status_valid);
      jobs_err_q     <= jobs_err_q + 32'(status_rejected);
      jobs_aborted_q <= jobs_aborted_q + 32'(status_aborted) + 32'(dropped_q);
      crc_fails_q    <= crc_fails_q + 32'(status_crc_fail);
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================

  logic               rvalid_q;
  logic [       31:0] rdata_q;
  logic [        1:0] rresp_q;
  logic [INDEX_W-1:0] read_index;
  logic [       31:0] read_value;
  logic               busy;

  assign s_axil_arready = ports_ready_q & ~rvalid_q;
  assign read_index     = s_axil_araddr[11:2];

  // The datapath's busy flag is read only while the datapath is out of reset
  assign busy           = iterctl_regs_busy & reset_regs_datapath_alive;

  always_comb begin
    read_value = '0;
    case (read_index)
      REG_ID:           read_value = ID_VALUE;
      REG_VERSION:      read_value = VERSION_VALUE;
      REG_CONFIG:       read_value = 32'(NW);
      REG_CTRL:         read_value = {31'b0, soft_reset_q};
      REG_STATUS: begin
        read_value = {28'b0, egress_regs_out_packet, ingress_regs_in_packet, soft_reset_q, busy};
      end
      REG_CRC_POLY_A:   read_value = 32'(poly_a_q);
      REG_CRC_POLY_B:   read_value = 32'(poly_b_q);
      REG_ERR_STATUS:   read_value = 32'(err_status_q);
      REG_JOBS_IN:      read_value = jobs_in_q;
      REG_JOBS_OUT:     read_value = jobs_out_q;
      REG_JOBS_ERR:     read_value = jobs_err_q;
      REG_JOBS_ABORTED: read_value = jobs_aborted_q;
      REG_CRC_FAILS:    read_value = crc_fails_q;
      default:          read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RESP_OKAY;
    end else if (s_axil_arvalid && s_axil_arready) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_value;
      rresp_q  <= mapped(read_index) ? RESP_OKAY : RESP_SLVERR;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = rresp_q;

endmodule
