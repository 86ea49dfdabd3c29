// =============================================================================
// dzg_ldpc_egress_out.sv : output beat FIFO and AXI4-Stream register
// =============================================================================

module dzg_ldpc_egress_out
  import dzg_ldpc_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       hard_rst_n,
    input  logic                       regs_all_soft_reset,
    // beats from the packer
    input  logic                       pack_out_push,
    input  logic         [       63:0] pack_out_data,
    input  logic                       pack_out_status,
    input  logic                       pack_out_first,
    input  logic         [  TAG_W-1:0] pack_out_tag,
    input  logic         [FIELD_W-1:0] pack_out_z_field,
    input  logic         [FIELD_W-1:0] pack_out_f_field,
    output logic         [COUNT_W-1:0] out_pack_count,
    // stream
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic         [       63:0] m_axis_tdata,
    output logic                       m_axis_tlast,
    output logic                       m_axis_tuser,
    // registers
    output logic                       egress_regs_status_valid,
    output ldpc_status_t               egress_regs_status,
    output logic                       egress_regs_out_packet
);

  // ===========================================================================
  // Beat FIFO
  // ===========================================================================

  // Pointers wrap, so DEPTH must be a power of two
  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic        first;
    logic        status;
    logic [63:0] data;
  } beat_t;

  beat_t               beat_q        [DEPTH];
  logic  [  PTR_W-1:0] beat_wr_ptr_q;
  logic  [  PTR_W-1:0] beat_rd_ptr_q;
  logic  [COUNT_W-1:0] beat_count_q;
  logic                beat_pop;
  beat_t               beat_head;

  assign beat_head = beat_q[beat_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wr_ptr_q <= '0;
      beat_rd_ptr_q <= '0;
      beat_count_q  <= '0;
    end else begin
      beat_wr_ptr_q <= beat_wr_ptr_q + PTR_W'(pack_out_push);
      beat_rd_ptr_q <= beat_rd_ptr_q + PTR_W'(beat_pop);
      beat_count_q  <= beat_count_q + COUNT_W'(pack_out_push) - COUNT_W'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pack_out_push) begin
      beat_q[beat_wr_ptr_q] <= '{
          first: pack_out_first,
          status: pack_out_status,
          data: pack_out_data
      };
    end
  end

  assign out_pack_count = beat_count_q;

  // ===========================================================================
  // Packet FIFO
  // ===========================================================================

  // Identity of each hard-bit packet whose first beat waits in the beat FIFO.
  // A status beat lies between two first beats, so DEPTH / 2 entries suffice.
  localparam int INFO_DEPTH = (DEPTH > 2) ? DEPTH / 2 : 2;
  localparam int INFO_PTR_W = $clog2(INFO_DEPTH);

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FIELD_W-1:0] z_field;
    logic [FIELD_W-1:0] f_field;
  } packet_info_t;

  packet_info_t                  info_q        [INFO_DEPTH];
  logic         [INFO_PTR_W-1:0] info_wr_ptr_q;
  logic         [INFO_PTR_W-1:0] info_rd_ptr_q;
  logic                          info_push;
  logic                          info_pop;

  assign info_push = pack_out_push & pack_out_first;
  assign info_pop  = beat_pop & beat_head.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_wr_ptr_q <= '0;
      info_rd_ptr_q <= '0;
    end else begin
      info_wr_ptr_q <= info_wr_ptr_q + INFO_PTR_W'(info_push);
      info_rd_ptr_q <= info_rd_ptr_q + INFO_PTR_W'(info_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (info_push) begin
      info_q[info_wr_ptr_q] <= '{
          tag: pack_out_tag,
          z_field: pack_out_z_field,
          f_field: pack_out_f_field
      };
    end
  end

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

  // A soft reset empties both FIFOs but not this register. A beat it holds
  // stays valid until taken. A packet left open is then closed by an aborted
  // status beat, and no FIFO beat is loaded before that. Nothing is popped
  // while the soft reset is requested, which starts a cycle before the FIFOs
  // clear, so this register never samples them while they clear.
  logic                tvalid_q;
  logic         [63:0] tdata_q;
  logic                tstatus_q;
  logic                in_packet_q;
  logic                abort_pending_q;
  packet_info_t        packet_q;
  logic                accept;
  logic                accept_status;
  logic                can_load;
  logic                abort_load;
  ldpc_status_t        abort_status;

  assign accept        = tvalid_q & m_axis_tready;
  assign accept_status = accept & tstatus_q;
  assign can_load      = ~tvalid_q | m_axis_tready;
  assign abort_load    = can_load & abort_pending_q;
  assign beat_pop      = can_load & ~abort_pending_q & ~regs_all_soft_reset & (beat_count_q != '0);

  always_comb begin
    abort_status         = '0;
    abort_status.tag     = packet_q.tag;
    abort_status.z_field = packet_q.z_field;
    abort_status.f_field = packet_q.f_field;
    abort_status.aborted = 1'b1;
    abort_status.err     = ERR_ABORTED;
  end

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      tvalid_q        <= 1'b0;
      tdata_q         <= '0;
      tstatus_q       <= 1'b0;
      in_packet_q     <= 1'b0;
      abort_pending_q <= 1'b0;
      packet_q        <= '0;
    end else begin
      // beat
      if (abort_load) begin
        tvalid_q  <= 1'b1;
        tdata_q   <= abort_status;
        tstatus_q <= 1'b1;
      end else if (beat_pop) begin
        tvalid_q  <= 1'b1;
        tdata_q   <= beat_head.data;
        tstatus_q <= beat_head.status;
      end else if (accept) begin
        tvalid_q <= 1'b0;
      end

      if (info_pop) packet_q <= info_q[info_rd_ptr_q];

      // packet
      if (abort_load || beat_pop) in_packet_q <= 1'b1;
      else if (accept_status) in_packet_q <= 1'b0;

      // Nothing is left to close when the status beat is already held
      if (abort_load) begin
        abort_pending_q <= 1'b0;
      end else if (!datapath_alive_q && in_packet_q && !(tvalid_q && tstatus_q)) begin
        abort_pending_q <= 1'b1;
      end
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tdata  = tdata_q;
  assign m_axis_tlast  = tstatus_q;
  assign m_axis_tuser  = tstatus_q;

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
