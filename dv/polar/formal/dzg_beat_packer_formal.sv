// =============================================================================
// dzg_beat_packer_formal.sv : output beat register hold and close proofs
// =============================================================================

module dzg_beat_packer_formal #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             free_in_valid,
    input logic [WIDTH-1:0] free_in_data,
    input logic             free_in_last,
    input logic             free_in_user,
    input logic [WIDTH-1:0] free_in_close_data,
    input logic             free_in_flush,
    input logic             free_tready
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic             in_ready;
  logic             m_axis_tvalid;
  logic [WIDTH-1:0] m_axis_tdata;
  logic             m_axis_tlast;
  logic             m_axis_tuser;
  logic             out_packet;

  dzg_beat_packer #(
      .WIDTH     (WIDTH),
      .CLOSE_USER(1'b1)
  ) u_packer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (free_in_valid),
      .in_ready     (in_ready),
      .in_data      (free_in_data),
      .in_last      (free_in_last),
      .in_user      (free_in_user),
      .in_close_data(free_in_close_data),
      .in_flush     (free_in_flush),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(free_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .out_packet   (out_packet)
  );

  // ===========================================================================
  // Shadow of the stream
  // ===========================================================================

  logic             load;
  logic             new_beat;
  logic             held_q;
  logic [WIDTH-1:0] held_data_q;
  logic             held_last_q;
  logic             held_user_q;
  logic             open_q;
  logic             owed_q;
  logic [WIDTH-1:0] close_data_q;

  assign load     = free_in_valid && in_ready;
  assign new_beat = m_axis_tvalid && !held_q;

  // A packet is open while its last loaded beat was not a tlast beat. A flush
  // of an open packet owes one closing beat, which ends the packet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_data_q  <= '0;
      held_last_q  <= 1'b0;
      held_user_q  <= 1'b0;
      open_q       <= 1'b0;
      owed_q       <= 1'b0;
      close_data_q <= '0;
    end else begin
      held_q      <= m_axis_tvalid && !free_tready;
      held_data_q <= m_axis_tdata;
      held_last_q <= m_axis_tlast;
      held_user_q <= m_axis_tuser;
      if (load) begin
        open_q       <= !free_in_last;
        close_data_q <= free_in_close_data;
      end else if (owed_q && new_beat) begin
        open_q <= 1'b0;
      end
      if (owed_q && new_beat) begin
        owed_q <= 1'b0;
      end else if (free_in_flush && open_q) begin
        owed_q <= 1'b1;
      end
    end
  end

  logic hold_ok;
  logic flush_ok;
  logic close_ok;
  logic packet_ok;
  logic inv_open_ok;
  logic inv_owed_ok;
  logic inv_close_ok;

  always_comb begin
    hold_ok = !held_q || (m_axis_tvalid && (m_axis_tdata == held_data_q)
                          && (m_axis_tlast == held_last_q) && (m_axis_tuser == held_user_q));
    // no source beat is taken during a flush or while a close is owed
    flush_ok = !in_ready || (!free_in_flush && !(owed_q && !new_beat));
    // the first beat after an owed close is that close, with the data of the
    // last loaded beat
    close_ok = !(owed_q && new_beat)
               || (m_axis_tlast && m_axis_tuser && (m_axis_tdata == close_data_q));
    packet_ok = !m_axis_tvalid || out_packet;
    inv_open_ok = (open_q && !(owed_q && new_beat)) == (u_packer.packet_q && !(u_packer.tvalid_q && u_packer.tlast_q));
    inv_owed_ok = (u_packer.close_pending_q == (owed_q && !new_beat))
                  && (!u_packer.close_pending_q || !m_axis_tvalid || held_q);
    inv_close_ok = (!open_q || (close_data_q == u_packer.close_data_q)) && (!owed_q || open_q);
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
  end

  always_comb begin
    if (rst_n) begin
      f_hold : assert (hold_ok);
      f_flush : assert (flush_ok);
      f_close : assert (close_ok);
      f_packet : assert (packet_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_inv_open : assert (inv_open_ok);
      f_inv_owed : assert (inv_owed_ok);
      f_inv_close : assert (inv_close_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !free_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else sva_fail("a_hold");
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> flush_ok)
  else sva_fail("a_flush");
  a_close :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q && new_beat |-> close_ok)
  else sva_fail("a_close");
  a_packet :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> out_packet)
  else sva_fail("a_packet");
  a_inv_open :
  assert property (@(posedge clk) disable iff (!rst_n) inv_open_ok)
  else sva_fail("a_inv_open");
  a_inv_owed :
  assert property (@(posedge clk) disable iff (!rst_n) inv_owed_ok)
  else sva_fail("a_inv_owed");
  a_inv_close :
  assert property (@(posedge clk) disable iff (!rst_n) inv_close_ok)
  else sva_fail("a_inv_close");

`endif

endmodule
