// =============================================================================
// dzg_axil_slave.sv : generic AXI4-Lite register port front end
// =============================================================================

module dzg_axil_slave #(
    parameter  int ADDR_W   = 12,
    parameter  int DATA_W   = 32,
    localparam int STRB_W   = DATA_W / 8,
    localparam int WORD_LSB = $clog2(STRB_W),
    localparam int INDEX_W  = ADDR_W - WORD_LSB
) (
    input logic clk,
    input logic rst_n,

    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    // The byte offset within a word and the protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic [       2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [STRB_W-1:0] s_axil_wstrb,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    output logic [       1:0] s_axil_bresp,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axil_araddr,
    input  logic [       2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,

    // register file side
    output logic               write_valid,
    output logic [INDEX_W-1:0] write_index,
    output logic [ DATA_W-1:0] write_data,
    output logic [ STRB_W-1:0] write_strb,
    input  logic               write_error,
    output logic [INDEX_W-1:0] read_index,
    input  logic [ DATA_W-1:0] read_value,
    input  logic               read_error
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ===========================================================================
  // Write channel
  // ===========================================================================

  // Address and data are held separately, so either may come first. The write
  // is applied in the cycle both are held, and the response rises with it.
  logic               port_ready_q;
  logic               aw_held_q;
  logic [INDEX_W-1:0] aw_index_q;
  logic               w_held_q;
  logic [ DATA_W-1:0] w_data_q;
  logic [ STRB_W-1:0] w_strb_q;
  logic               b_valid_q;
  logic [        1:0] b_resp_q;
  logic               aw_take;
  logic               w_take;
  logic               write_commit;

  assign s_axil_awready = port_ready_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = port_ready_q && !w_held_q && !b_valid_q;
  assign aw_take        = s_axil_awvalid && s_axil_awready;
  assign w_take         = s_axil_wvalid && s_axil_wready;
  assign write_commit   = aw_held_q && w_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q <= 1'b0;
      aw_held_q    <= 1'b0;
      w_held_q     <= 1'b0;
      b_valid_q    <= 1'b0;
      b_resp_q     <= RespOkay;
    end else begin
      port_ready_q <= 1'b1;

      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (write_commit) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (write_commit) begin
        w_held_q <= 1'b0;
      end

      if (write_commit) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_index_q <= s_axil_awaddr[ADDR_W-1:WORD_LSB];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  assign write_valid   = write_commit;
  assign write_index   = aw_index_q;
  assign write_data    = w_data_q;
  assign write_strb    = w_strb_q;

  // ===========================================================================
  // Read channel
  // ===========================================================================

  // The value is sampled when the address is taken, so a read taken in the
  // commit cycle of a write still returns the value before it
  logic              r_valid_q;
  logic [DATA_W-1:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic              ar_take;

  assign s_axil_arready = port_ready_q && !r_valid_q;
  assign ar_take        = s_axil_arvalid && s_axil_arready;
  assign read_index     = s_axil_araddr[ADDR_W-1:WORD_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (ar_take) begin
      r_valid_q <= 1'b1;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  // Unmapped offsets read as zero
  always_ff @(posedge clk) begin
    if (ar_take) begin
      r_data_q <= read_error ? '0 : read_value;
      r_resp_q <= read_error ? RespSlverr : RespOkay;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

endmodule
