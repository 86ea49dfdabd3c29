// =============================================================================
// dzg_egress_out.sv : output beat FIFO and AXI4-Stream register
// =============================================================================

module dzg_egress_out
  import dzg_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             hard_rst_n,
    input  logic                             regs_all_soft_reset,
    // beats from the packer, beat 0 first
    input  logic    [        1:0]            pack_out_push,
    input  logic    [        1:0][     63:0] pack_out_data,
    input  logic                             pack_out_user,
    input  logic                             pack_out_half,
    output logic    [COUNT_W-1:0]            out_pack_count,
    // job of each half
    input  logic    [        1:0][TAG_W-1:0] pack_out_tag,
    input  logic    [        1:0][  K_W-1:0] pack_out_k,
    output logic                             out_pack_release,
    output logic                             out_pack_release_half,
    // stream
    output logic                             m_axis_tvalid,
    input  logic                             m_axis_tready,
    output logic    [       63:0]            m_axis_tdata,
    output logic                             m_axis_tlast,
    output logic                             m_axis_tuser,
    // registers
    output logic                             egress_regs_status_valid,
    output status_t                          egress_regs_status,
    output logic                             egress_regs_out_packet
);

  // ===========================================================================
  // Beat FIFO
  // ===========================================================================

  // The pointers wrap, so DEPTH must be a power of two
  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic        half;
    logic        user;
    logic [63:0] data;
  } beat_t;

  beat_t               fifo_q     [DEPTH];
  logic  [  PTR_W-1:0] wr_ptr_q;
  logic  [  PTR_W-1:0] rd_ptr_q;
  logic  [COUNT_W-1:0] count_q;
  logic                fifo_pop;
  logic  [COUNT_W-1:0] push_count;
  beat_t               head;

  assign push_count = COUNT_W'(pack_out_push[0]) + COUNT_W'(pack_out_push[1]);
  assign head       = fifo_q[rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(push_count);
      rd_ptr_q <= rd_ptr_q + PTR_W'(fifo_pop);
      count_q  <= count_q + push_count - COUNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (pack_out_push[i]) begin
        fifo_q[wr_ptr_q+PTR_W'(i)] <= '{
            half: pack_out_half,
            user: pack_out_user,
            data: pack_out_data[i]
        };
      end
    end
  end

  assign out_pack_count = count_q;

  // Hard-reset copy of the datapath state. It falls at the edge after the
  // soft-reset request rises, when the datapath reset lands.
  logic datapath_alive_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) datapath_alive_q <= 1'b0;
    else datapath_alive_q <= !regs_all_soft_reset;
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // A soft reset empties the FIFO but not this register. A packet left open is
  // closed by an aborted status beat, and a beat presented from before the
  // reset is stale, so its acceptance releases no half. Nothing is popped
  // while the soft reset is requested, which starts a cycle before the FIFO
  // clears, so this register never samples the FIFO while it clears.
  logic                tvalid_q;
  logic    [     63:0] tdata_q;
  logic                tuser_q;
  logic                in_packet_q;
  logic                abort_armed_q;
  logic                stale_q;
  logic                beat_half_q;
  logic    [TAG_W-1:0] packet_tag_q;
  logic    [  K_W-1:0] packet_k_q;
  logic                accept;
  logic                accept_status;
  logic                can_load;
  logic                abort_load;
  status_t             abort_status;

  assign accept        = tvalid_q & m_axis_tready;
  assign accept_status = accept & tuser_q;
  assign can_load      = ~tvalid_q | m_axis_tready;
  assign abort_load    = can_load & abort_armed_q & in_packet_q & ~accept_status;
  assign fifo_pop      = can_load & ~abort_armed_q & ~regs_all_soft_reset & (count_q != '0);

  always_comb begin
    abort_status         = '0;
    abort_status.tag     = packet_tag_q;
    abort_status.k       = 16'(packet_k_q);
    abort_status.aborted = 1'b1;
    abort_status.err     = ERR_ABORTED;
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      tvalid_q      <= 1'b0;
      tdata_q       <= '0;
      tuser_q       <= 1'b0;
      in_packet_q   <= 1'b0;
      abort_armed_q <= 1'b0;
      stale_q       <= 1'b0;
      beat_half_q   <= 1'b0;
      packet_tag_q  <= '0;
      packet_k_q    <= '0;
    end else begin
      // beat
      if (abort_load) begin
        tvalid_q <= 1'b1;
        tdata_q  <= abort_status;
        tuser_q  <= 1'b1;
      end else if (fifo_pop) begin
        tvalid_q     <= 1'b1;
        tdata_q      <= head.data;
        tuser_q      <= head.user;
        beat_half_q  <= head.half;
        packet_tag_q <= pack_out_tag[head.half];
        packet_k_q   <= pack_out_k[head.half];
      end else if (accept) begin
        tvalid_q <= 1'b0;
      end

      // packet
      if (abort_load || fifo_pop) in_packet_q <= 1'b1;
      else if (accept_status) in_packet_q <= 1'b0;

      // abort
      if (abort_load || accept_status) abort_armed_q <= 1'b0;
      else if (!datapath_alive_q && in_packet_q) abort_armed_q <= 1'b1;

      if (fifo_pop) stale_q <= 1'b0;
      else if (abort_load || !datapath_alive_q) stale_q <= 1'b1;
    end
  end

  assign m_axis_tvalid         = tvalid_q;
  assign m_axis_tdata          = tdata_q;
  assign m_axis_tlast          = tuser_q;
  assign m_axis_tuser          = tuser_q;

  assign out_pack_release      = accept_status & ~stale_q;
  assign out_pack_release_half = beat_half_q;

  // ===========================================================================
  // Register events
  // ===========================================================================

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      egress_regs_status_valid <= 1'b0;
      egress_regs_status       <= '0;
    end else begin
      egress_regs_status_valid <= accept_status;
      if (accept_status) egress_regs_status <= tdata_q;
    end
  end

  assign egress_regs_out_packet = in_packet_q;

endmodule
