// =============================================================================
// dzg_axil_master.sv : AXI4-Lite master with read and write tasks
// =============================================================================

module dzg_axil_master (
  input  logic        aclk,
  input  logic        aresetn,
  output logic        m_axil_awvalid,
  input  logic        m_axil_awready,
  output logic [11:0] m_axil_awaddr,
  output logic [2:0]  m_axil_awprot,
  output logic        m_axil_wvalid,
  input  logic        m_axil_wready,
  output logic [31:0] m_axil_wdata,
  output logic [3:0]  m_axil_wstrb,
  input  logic        m_axil_bvalid,
  output logic        m_axil_bready,
  input  logic [1:0]  m_axil_bresp,
  output logic        m_axil_arvalid,
  input  logic        m_axil_arready,
  output logic [11:0] m_axil_araddr,
  output logic [2:0]  m_axil_arprot,
  input  logic        m_axil_rvalid,
  output logic        m_axil_rready,
  input  logic [31:0] m_axil_rdata,
  input  logic [1:0]  m_axil_rresp
);

  int unsigned delay_max = 3;

  initial begin
    m_axil_awvalid = 1'b0;
    m_axil_awaddr  = '0;
    m_axil_awprot  = '0;
    m_axil_wvalid  = 1'b0;
    m_axil_wdata   = '0;
    m_axil_wstrb   = '0;
    m_axil_bready  = 1'b0;
    m_axil_arvalid = 1'b0;
    m_axil_araddr  = '0;
    m_axil_arprot  = '0;
    m_axil_rready  = 1'b0;
  end

  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(posedge aclk);
  endtask

  task automatic wait_reset_release();
    while (!aresetn) @(posedge aclk);
  endtask

  // ===========================================================================
  // Write
  // ===========================================================================

  // Address and data channels start after independent random delays, so
  // either may lead.
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    wait_reset_release();
    fork
      begin
        idle_cycles($urandom_range(delay_max));
        m_axil_awvalid <= 1'b1;
        m_axil_awaddr  <= addr;
        m_axil_awprot  <= 3'($urandom());
        do @(posedge aclk); while (!m_axil_awready);
        m_axil_awvalid <= 1'b0;
        m_axil_awaddr  <= 12'($urandom());
      end
      begin
        idle_cycles($urandom_range(delay_max));
        m_axil_wvalid <= 1'b1;
        m_axil_wdata  <= data;
        m_axil_wstrb  <= strb;
        do @(posedge aclk); while (!m_axil_wready);
        m_axil_wvalid <= 1'b0;
        m_axil_wdata  <= $urandom();
      end
    join
    idle_cycles($urandom_range(delay_max));
    m_axil_bready <= 1'b1;
    do @(posedge aclk); while (!m_axil_bvalid);
    resp = m_axil_bresp;
    m_axil_bready <= 1'b0;
  endtask

  // ===========================================================================
  // Read
  // ===========================================================================

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    wait_reset_release();
    idle_cycles($urandom_range(delay_max));
    m_axil_arvalid <= 1'b1;
    m_axil_araddr  <= addr;
    m_axil_arprot  <= 3'($urandom());
    do @(posedge aclk); while (!m_axil_arready);
    m_axil_arvalid <= 1'b0;
    m_axil_araddr  <= 12'($urandom());
    idle_cycles($urandom_range(delay_max));
    m_axil_rready <= 1'b1;
    do @(posedge aclk); while (!m_axil_rvalid);
    data = m_axil_rdata;
    resp = m_axil_rresp;
    m_axil_rready <= 1'b0;
  endtask

endmodule
