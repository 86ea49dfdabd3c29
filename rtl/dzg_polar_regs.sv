// =============================================================================
// dzg_polar_regs.sv : polar decoder registers, counters and soft reset
// =============================================================================

module dzg_polar_regs
  import dzg_polar_pkg::*;
(
    input logic clk,
    input logic hard_rst_n,
    input logic reset_regs_datapath_alive,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic          regs_all_soft_reset,
    input  logic          ingress_regs_hdr_accepted,
    input  logic          ingress_regs_in_packet,
    input  logic          egress_regs_status_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  polar_status_t egress_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          egress_regs_out_packet,
    input  logic          sched_regs_busy
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int IndexW = 10;

  typedef enum logic [IndexW-1:0] {
    REG_ID           = 10'd0,
    REG_VERSION      = 10'd1,
    REG_CONFIG       = 10'd2,
    REG_CTRL         = 10'd3,
    REG_STATUS       = 10'd4,
    REG_ERR_STATUS   = 10'd5,
    REG_JOBS_IN      = 10'd6,
    REG_JOBS_OUT     = 10'd7,
    REG_JOBS_ERR     = 10'd8,
    REG_JOBS_ABORTED = 10'd9,
    REG_CRC_FAILS    = 10'd10
  } reg_index_e;

  localparam logic [31:0] IdValue = 32'h445A_504C;
  localparam logic [31:0] VersionValue = 32'h0000_0001;
  localparam logic [31:0] ConfigValue = {16'b0, 4'(NMAX_LOG), 8'(P), 4'(L_MAX)};
  localparam int ErrBits = ERR_CODES;
  localparam int FlightW = 8;

  function automatic logic mapped(input logic [IndexW-1:0] index);
    return index <= REG_CRC_FAILS;
  endfunction

  // ===========================================================================
  // Register port
  // ===========================================================================

  logic              write_valid;
  logic [IndexW-1:0] write_index;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      31:0] write_data;
  logic [       3:0] write_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] read_index;
  logic [      31:0] read_value;

  dzg_axil_slave #(
      .ADDR_W(12),
      .DATA_W(32)
  ) u_axil (
      .clk           (clk),
      .rst_n         (hard_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .write_valid   (write_valid),
      .write_index   (write_index),
      .write_data    (write_data),
      .write_strb    (write_strb),
      .write_error   (!mapped(write_index)),
      .read_index    (read_index),
      .read_value    (read_value),
      .read_error    (!mapped(read_index))
  );

  // Every writable bit is in the low byte
  logic write_ctrl;
  logic write_err_status;
  logic clear_counters;

  assign write_ctrl       = write_valid && (write_index == REG_CTRL) && write_strb[0];
  assign write_err_status = write_valid && (write_index == REG_ERR_STATUS) && write_strb[0];
  assign clear_counters   = write_ctrl && write_data[1];

  // ===========================================================================
  // Soft reset
  // ===========================================================================

  logic soft_reset_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      soft_reset_q <= 1'b0;
    end else if (write_ctrl) begin
      soft_reset_q <= write_data[0];
    end
  end

  assign regs_all_soft_reset = soft_reset_q;

  // ===========================================================================
  // Jobs in the block
  // ===========================================================================

  // Jobs are counted from header to status beat, so that the ones lost in a
  // soft reset can be added to JOBS_ABORTED. A job whose output has started
  // survives, because egress still closes it with a status beat. The datapath
  // reset is read through its hard-reset copy, which is steady while the
  // clear lands.
  logic [FlightW-1:0] flight_count;
  logic [FlightW-1:0] flight_next;
  logic [FlightW-1:0] flight_survivors;
  logic [FlightW-1:0] flight_dropped;
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] dropped_q;

  // A status beat of a job already counted as dropped must not wrap the count
  always_comb begin
    flight_count = flight_q + FlightW'(ingress_regs_hdr_accepted);
    if (egress_regs_status_valid && (flight_count != '0)) begin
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
  logic             status_crc_fail;

  assign status_err = egress_regs_status.err;
  assign status_rejected = egress_regs_status_valid && (status_err >= ERR_A) &&
                           (status_err <= ERR_LONG);
  assign status_aborted = egress_regs_status_valid && egress_regs_status.aborted;
  assign status_crc_fail = egress_regs_status_valid && (status_err == ERR_NONE) &&
                           !egress_regs_status.aborted && !egress_regs_status.crc_pass;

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
      err_clear = write_data[ErrBits-1:0];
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
  logic [31:0] crc_fails_q;

  // A clear drops the events of its own cycle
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
  // Read values
  // ===========================================================================

  logic busy;

  // The datapath's busy flag is read only while the datapath is out of reset
  assign busy = (flight_q != '0) || (sched_regs_busy && reset_regs_datapath_alive);

  always_comb begin
    case (read_index)
      REG_ID:           read_value = IdValue;
      REG_VERSION:      read_value = VersionValue;
      REG_CONFIG:       read_value = ConfigValue;
      REG_CTRL:         read_value = {31'b0, soft_reset_q};
      REG_STATUS: begin
        read_value = {28'b0, egress_regs_out_packet, ingress_regs_in_packet, soft_reset_q, busy};
      end
      REG_ERR_STATUS:   read_value = 32'(err_status_q);
      REG_JOBS_IN:      read_value = jobs_in_q;
      REG_JOBS_OUT:     read_value = jobs_out_q;
      REG_JOBS_ERR:     read_value = jobs_err_q;
      REG_JOBS_ABORTED: read_value = jobs_aborted_q;
      REG_CRC_FAILS:    read_value = crc_fails_q;
      default:          read_value = '0;
    endcase
  end

endmodule
