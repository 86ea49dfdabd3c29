// =============================================================================
// dzg_beat_packer.sv : output beat register with packet closing
// =============================================================================

module dzg_beat_packer #(
    parameter int   WIDTH      = 64,
    parameter logic CLOSE_USER = 1'b1
) (
    input logic clk,
    // reset of the stream side, kept out of the source's reset
    input logic rst_n,

    // beats from the source
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    input  logic             in_last,
    input  logic             in_user,
    input  logic [WIDTH-1:0] in_close_data,
    input  logic             in_flush,

    // stream
    output logic             m_axis_tvalid,
    input  logic             m_axis_tready,
    output logic [WIDTH-1:0] m_axis_tdata,
    output logic             m_axis_tlast,
    output logic             m_axis_tuser,
    output logic             out_packet
);

  // ===========================================================================
  // Output register
  // ===========================================================================

  // in_flush is high while a reset of the source is requested, from the cycle
  // before that reset takes effect. A beat already held stays until taken. A
  // packet left open is then closed by the closing beat that came with its
  // last loaded beat, and no source beat is taken before that.
  logic             tvalid_q;
  logic [WIDTH-1:0] tdata_q;
  logic             tlast_q;
  logic             tuser_q;
  logic             packet_q;
  logic             close_pending_q;
  logic [WIDTH-1:0] close_data_q;
  logic             accept;
  logic             can_load;
  logic             close_load;
  logic             beat_load;

  assign accept     = tvalid_q && m_axis_tready;
  assign can_load   = !tvalid_q || m_axis_tready;
  assign close_load = can_load && close_pending_q;
  assign in_ready   = can_load && !close_pending_q && !in_flush;
  assign beat_load  = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q        <= 1'b0;
      tdata_q         <= '0;
      tlast_q         <= 1'b0;
      tuser_q         <= 1'b0;
      packet_q        <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      // beat
      if (close_load) begin
        tvalid_q <= 1'b1;
        tdata_q  <= close_data_q;
        tlast_q  <= 1'b1;
        tuser_q  <= CLOSE_USER;
      end else if (beat_load) begin
        tvalid_q <= 1'b1;
        tdata_q  <= in_data;
        tlast_q  <= in_last;
        tuser_q  <= in_user;
      end else if (accept) begin
        tvalid_q <= 1'b0;
      end

      // packet
      if (close_load || beat_load) begin
        packet_q <= 1'b1;
      end else if (accept && tlast_q) begin
        packet_q <= 1'b0;
      end

      // Nothing is left to close once the last beat is held
      if (close_load) begin
        close_pending_q <= 1'b0;
      end else if (in_flush && packet_q && !(tvalid_q && tlast_q)) begin
        close_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      close_data_q <= in_close_data;
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tdata  = tdata_q;
  assign m_axis_tlast  = tlast_q;
  assign m_axis_tuser  = tuser_q;
  assign out_packet    = packet_q;

endmodule
