// =============================================================================
// dzg_polar.sv : synthesized netlist in the shell of dzg_polar
// =============================================================================

module dzg_polar (
    input logic aclk,
    input logic aresetn,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic        m_axis_tuser,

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
    output logic [ 1:0] s_axil_rresp
);

  // The cell models carry no delay, so a flop output changes in the same
  // time step as the clock edge. The outputs are moved 100 ps later so that
  // a testbench process woken by the edge still sees the old value, as it
  // does with the RTL.
  localparam realtime OUTPUT_DELAY = 100ps;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  logic        gates_s_axis_tready;
  logic        gates_m_axis_tvalid;
  logic [63:0] gates_m_axis_tdata;
  logic        gates_m_axis_tlast;
  logic        gates_m_axis_tuser;
  logic        gates_s_axil_awready;
  logic        gates_s_axil_wready;
  logic        gates_s_axil_bvalid;
  logic [ 1:0] gates_s_axil_bresp;
  logic        gates_s_axil_arready;
  logic        gates_s_axil_rvalid;
  logic [31:0] gates_s_axil_rdata;
  logic [ 1:0] gates_s_axil_rresp;

  dzg_polar_gates u_gates (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (gates_s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tvalid (gates_m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (gates_m_axis_tdata),
      .m_axis_tlast  (gates_m_axis_tlast),
      .m_axis_tuser  (gates_m_axis_tuser),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(gates_s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (gates_s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (gates_s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (gates_s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(gates_s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (gates_s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (gates_s_axil_rdata),
      .s_axil_rresp  (gates_s_axil_rresp)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign #(OUTPUT_DELAY) s_axis_tready  = gates_s_axis_tready;
  assign #(OUTPUT_DELAY) m_axis_tvalid  = gates_m_axis_tvalid;
  assign #(OUTPUT_DELAY) m_axis_tdata   = gates_m_axis_tdata;
  assign #(OUTPUT_DELAY) m_axis_tlast   = gates_m_axis_tlast;
  assign #(OUTPUT_DELAY) m_axis_tuser   = gates_m_axis_tuser;
  assign #(OUTPUT_DELAY) s_axil_awready = gates_s_axil_awready;
  assign #(OUTPUT_DELAY) s_axil_wready  = gates_s_axil_wready;
  assign #(OUTPUT_DELAY) s_axil_bvalid  = gates_s_axil_bvalid;
  assign #(OUTPUT_DELAY) s_axil_bresp   = gates_s_axil_bresp;
  assign #(OUTPUT_DELAY) s_axil_arready = gates_s_axil_arready;
  assign #(OUTPUT_DELAY) s_axil_rvalid  = gates_s_axil_rvalid;
  assign #(OUTPUT_DELAY) s_axil_rdata   = gates_s_axil_rdata;
  assign #(OUTPUT_DELAY) s_axil_rresp   = gates_s_axil_rresp;

  // ===========================================================================
  // Start from unknown state
  // ===========================================================================

  dzg_gls_reset_checker u_reset_checker (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axis_tready (s_axis_tready),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready (s_axil_wready),
      .s_axil_arready(s_axil_arready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_rvalid (s_axil_rvalid)
  );

endmodule
