// =============================================================================
// dzg_axis_source.sv : AXI4-Stream source with random idle cycles
// =============================================================================

module dzg_axis_source #(
  parameter int DATA_W = 128
) (
  input  logic              aclk,
  input  logic              aresetn,
  output logic              m_axis_tvalid,
  input  logic              m_axis_tready,
  output logic [DATA_W-1:0] m_axis_tdata,
  output logic              m_axis_tlast
);

  // ===========================================================================
  // Beat queue
  // ===========================================================================

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } beat_t;

  beat_t       beats[$];
  bit          enable      = 1'b0;
  int unsigned gap_percent = 0;
  int unsigned sent;
  int unsigned headers;
  bit          in_packet;

  function automatic void push(input logic last, input logic [DATA_W-1:0] data);
    beats.push_back('{last: last, data: data});
  endfunction

  function automatic bit idle();
    return (beats.size() == 0) && !m_axis_tvalid;
  endfunction

  function automatic logic [DATA_W-1:0] noise();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  // Idle data is random so that a beat taken without tvalid shows up as a
  // mismatch downstream.
  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      in_packet     <= 1'b0;
      sent          <= 0;
      headers       <= 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        sent      <= sent + 1;
        headers   <= headers + (in_packet ? 0 : 1);
        in_packet <= !m_axis_tlast;
      end
      if (!m_axis_tvalid || m_axis_tready) begin
        if (enable && (beats.size() != 0) && ($urandom_range(99) >= gap_percent)) begin
          beat_t beat;
          beat          = beats.pop_front();
          m_axis_tvalid <= 1'b1;
          m_axis_tdata  <= beat.data;
          m_axis_tlast  <= beat.last;
        end else begin
          m_axis_tvalid <= 1'b0;
          m_axis_tdata  <= noise();
          m_axis_tlast  <= 1'($urandom_range(1));
        end
      end
    end
  end

endmodule
