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

  // totals that survive a reset
  int unsigned packets_accepted;
  int unsigned beats_accepted;
  int unsigned beats_discarded;

  // packets that may be started, negative for no limit
  int          packet_budget;
  int unsigned packets_started;
  bit          popped_open;

  initial packet_budget = -1;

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

  // Beats from the one on the bus through the end of its packet; zero when
  // no packet is open.
  function automatic int unsigned beats_to_last();
    int unsigned count;
    count = 0;
    if (m_axis_tvalid === 1'b1) begin
      count = 1;
      if (m_axis_tlast) return count;
    end else if (!popped_open) begin
      return 0;
    end
    foreach (beats[i]) begin
      count++;
      if (beats[i].last) break;
    end
    return count;
  endfunction

  // An upstream reset with the block ends the packet under way: its remaining
  // beats are dropped, and a header not yet accepted goes back on the queue.
  function automatic void abandon_packet();
    bit done;
    done = 1'b0;
    if (m_axis_tvalid === 1'b1) begin
      if (in_packet) begin
        beats_discarded++;
        done = m_axis_tlast;
      end else begin
        beats.push_front('{last: m_axis_tlast, data: m_axis_tdata});
        packets_started--;
        done = 1'b1;
      end
    end else if (in_packet !== 1'b1) begin
      done = 1'b1;
    end
    while (!done && (beats.size() != 0)) begin
      beats_discarded++;
      done = beats[0].last;
      beats.pop_front();
    end
    popped_open = 1'b0;
  endfunction

  function automatic beat_t pop_beat();
    beat_t beat;
    beat = beats.pop_front();
    if (!popped_open) packets_started++;
    popped_open = !beat.last;
    return beat;
  endfunction

  function automatic bit may_pop();
    if (!enable || (beats.size() == 0)) return 1'b0;
    return popped_open || (packet_budget < 0) || (packets_started < packet_budget);
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  always @(negedge aresetn) abandon_packet();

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
        sent           <= sent + 1;
        headers        <= headers + (in_packet ? 0 : 1);
        in_packet      <= !m_axis_tlast;
        beats_accepted <= beats_accepted + 1;
        if (!in_packet) packets_accepted <= packets_accepted + 1;
      end
      if (!m_axis_tvalid || m_axis_tready) begin
        if (may_pop() && ($urandom_range(99) >= gap_percent)) begin
          beat_t beat;
          beat          = pop_beat();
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
