// =============================================================================
// dzg_soft_reset_monitor.sv : datapath reset falls and stream isolation
// =============================================================================

module dzg_soft_reset_monitor #(
  parameter int DATA_W = 64
) (
  input logic              aclk,
  input logic              aresetn,
  input logic              rst_n,
  input logic              s_axis_tready,
  input logic              m_axis_tvalid,
  input logic              m_axis_tready,
  input logic [DATA_W-1:0] m_axis_tdata,
  input logic              m_axis_tlast,
  input logic              m_axis_tuser
);

  // ===========================================================================
  // Edges
  // ===========================================================================

  // Edge numbers count rising edges from 0, as the testbench cycle does when
  // read at an edge.
  bit      check_isolation = 1'b0;
  longint  edge_count      = 0;
  longint  edge_index      = -1;
  realtime edge_time       = -1.0;

  // samples of the cycle that ends at the latest edge
  logic              input_ready_q;
  logic              output_valid_q;
  logic              output_ready_q;
  logic [DATA_W-1:0] output_data_q;
  logic              output_last_q;
  logic              output_user_q;

  // Blocking, so that the samples are complete before any flop of the edge
  // updates and the datapath reset can fall.
  /* verilator lint_off BLKSEQ */
  always @(posedge aclk) begin
    edge_time      = $realtime;
    edge_index     = edge_count;
    edge_count     = edge_count + 1;
    input_ready_q  = s_axis_tready;
    output_valid_q = m_axis_tvalid;
    output_ready_q = m_axis_tready;
    output_data_q  = m_axis_tdata;
    output_last_q  = m_axis_tlast;
    output_user_q  = m_axis_tuser;
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Datapath reset falls
  // ===========================================================================

  // Only falls with aresetn high count, which are those of a soft reset.
  int unsigned       falls          = 0;
  int unsigned       falls_checked  = 0;
  longint            fall_edge      = -1;
  bit                output_pending = 1'b0;
  logic              held_valid;
  logic [DATA_W-1:0] held_data;
  logic              held_last;
  logic              held_user;

  always @(negedge rst_n) begin
    if ((aresetn === 1'b1) && (edge_index >= 0)) begin
      falls++;
      fall_edge = edge_index;
      if (check_isolation) begin
        falls_checked++;
        if ($realtime != edge_time) begin
          dzg_tb_pkg::report_error($sformatf("isolation: datapath reset fell at %0t, between clock edges",
                                             $realtime));
        end
        if (input_ready_q !== 1'b0) begin
          dzg_tb_pkg::report_error($sformatf("isolation: s_axis_tready high in the cycle before the datapath reset fell at edge %0d",
                                             fall_edge));
        end
        held_valid     = output_valid_q && !output_ready_q;
        held_data      = output_data_q;
        held_last      = output_last_q;
        held_user      = output_user_q;
        output_pending = 1'b1;
      end
    end
  end

  // The output after the edge is read at the falling clock edge, when every
  // flop of that edge has settled.
  always @(negedge aclk) begin
    if (output_pending) begin
      output_pending = 1'b0;
      if (held_valid) begin
        if ((m_axis_tvalid !== 1'b1) || (m_axis_tdata !== held_data) || (m_axis_tlast !== held_last) ||
            (m_axis_tuser !== held_user)) begin
          dzg_tb_pkg::report_error($sformatf("isolation: beat %016h last %0b held at edge %0d, where the datapath reset fell, became valid %0b data %016h last %0b",
                                             64'(held_data), held_last, fall_edge, m_axis_tvalid,
                                             64'(m_axis_tdata), m_axis_tlast));
        end
      end else if (m_axis_tvalid !== 1'b0) begin
        dzg_tb_pkg::report_error($sformatf("isolation: new beat %016h last %0b user %0b loaded at edge %0d, where the datapath reset fell",
                                           64'(m_axis_tdata), m_axis_tlast, m_axis_tuser, fall_edge));
      end
    end
  end

endmodule
