// =============================================================================
// dzg_axil_master.sv : AXI4-Lite master, waiting or overlapping requests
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

  // ===========================================================================
  // Overlapping mode
  // ===========================================================================

  // Each channel runs on its own queue, so a write or read is offered while
  // earlier responses are still pending. Requests are queued in the low
  // phase of the clock and the channels act on the rising edges, so requests
  // posted together with equal delays are offered in the same cycle. Cycle
  // stamps count rising edges and name the cycle a signal was sampled in.
  //
  // A channel schedules at most one value of valid in a time step. In the
  // build for Verilator a second one from a suspended task can be lost, and
  // a back-to-back request would then go unseen.
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned delay;
  } request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    longint      first_valid;
    longint      taken;
  } response_t;

  bit          overlap_on      = 1'b0;
  bit          b_hold          = 1'b0;
  int unsigned b_ready_percent = 100;
  int unsigned r_ready_percent = 100;
  int unsigned writes_posted   = 0;
  int unsigned reads_posted    = 0;
  longint      clock_count     = 0;

  request_t    aw_queue[$];
  request_t    w_queue[$];
  request_t    ar_queue[$];
  longint      aw_taken[$];
  longint      w_taken[$];
  longint      ar_taken[$];
  response_t   b_seen[$];
  response_t   r_seen[$];

  // requests as posted, for the testbench's register model
  logic [11:0] write_addr[$];
  logic [31:0] write_data[$];
  logic [3:0]  write_strb[$];
  logic [11:0] read_addr[$];

  always @(posedge aclk) clock_count <= clock_count + 1;

  task automatic post_in_low_phase();
    if (aclk) @(negedge aclk);
  endtask

  task automatic post_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                            input int unsigned addr_delay, input int unsigned data_delay);
    post_in_low_phase();
    aw_queue.push_back('{addr: addr, data: '0, strb: '0, delay: addr_delay});
    w_queue.push_back('{addr: '0, data: data, strb: strb, delay: data_delay});
    writes_posted++;
    write_addr.push_back(addr);
    write_data.push_back(data);
    write_strb.push_back(strb);
  endtask

  task automatic post_read(input logic [11:0] addr, input int unsigned delay);
    post_in_low_phase();
    ar_queue.push_back('{addr: addr, data: '0, strb: '0, delay: delay});
    reads_posted++;
    read_addr.push_back(addr);
  endtask

  // ---------------------------------------------------------------------------
  // Request channels
  // ---------------------------------------------------------------------------

  task automatic run_aw();
    request_t request;
    forever begin
      while (overlap_on && (aw_queue.size() == 0)) @(posedge aclk);
      if (!overlap_on) break;
      request = aw_queue.pop_front();
      repeat (request.delay) @(posedge aclk);
      m_axil_awvalid <= 1'b1;
      m_axil_awaddr  <= request.addr;
      m_axil_awprot  <= 3'($urandom());
      do @(posedge aclk); while (!m_axil_awready);
      aw_taken.push_back(clock_count);
      if ((aw_queue.size() == 0) || (aw_queue[0].delay != 0)) begin
        m_axil_awvalid <= 1'b0;
        m_axil_awaddr  <= 12'($urandom());
      end
    end
  endtask

  task automatic run_w();
    request_t request;
    forever begin
      while (overlap_on && (w_queue.size() == 0)) @(posedge aclk);
      if (!overlap_on) break;
      request = w_queue.pop_front();
      repeat (request.delay) @(posedge aclk);
      m_axil_wvalid <= 1'b1;
      m_axil_wdata  <= request.data;
      m_axil_wstrb  <= request.strb;
      do @(posedge aclk); while (!m_axil_wready);
      w_taken.push_back(clock_count);
      if ((w_queue.size() == 0) || (w_queue[0].delay != 0)) begin
        m_axil_wvalid <= 1'b0;
        m_axil_wdata  <= $urandom();
      end
    end
  endtask

  task automatic run_ar();
    request_t request;
    forever begin
      while (overlap_on && (ar_queue.size() == 0)) @(posedge aclk);
      if (!overlap_on) break;
      request = ar_queue.pop_front();
      repeat (request.delay) @(posedge aclk);
      m_axil_arvalid <= 1'b1;
      m_axil_araddr  <= request.addr;
      m_axil_arprot  <= 3'($urandom());
      do @(posedge aclk); while (!m_axil_arready);
      ar_taken.push_back(clock_count);
      if ((ar_queue.size() == 0) || (ar_queue[0].delay != 0)) begin
        m_axil_arvalid <= 1'b0;
        m_axil_araddr  <= 12'($urandom());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Response channels
  // ---------------------------------------------------------------------------

  // Ready is drawn anew every cycle, before and during valid, and b_hold
  // keeps bready low however long the response waits.
  task automatic run_b();
    longint first_valid;
    bit     waiting;
    waiting = 1'b0;
    while (overlap_on) begin
      @(posedge aclk);
      if (m_axil_bvalid && !waiting) begin
        waiting     = 1'b1;
        first_valid = clock_count;
      end
      if (m_axil_bvalid && m_axil_bready) begin
        b_seen.push_back('{data: '0, resp: m_axil_bresp, first_valid: first_valid, taken: clock_count});
        waiting = 1'b0;
      end
      m_axil_bready <= overlap_on && !b_hold && ($urandom_range(99) < b_ready_percent);
    end
    m_axil_bready <= 1'b0;
  endtask

  task automatic run_r();
    longint first_valid;
    bit     waiting;
    waiting = 1'b0;
    while (overlap_on) begin
      @(posedge aclk);
      if (m_axil_rvalid && !waiting) begin
        waiting     = 1'b1;
        first_valid = clock_count;
      end
      if (m_axil_rvalid && m_axil_rready) begin
        r_seen.push_back('{data: m_axil_rdata, resp: m_axil_rresp, first_valid: first_valid, taken: clock_count});
        waiting = 1'b0;
      end
      m_axil_rready <= overlap_on && ($urandom_range(99) < r_ready_percent);
    end
    m_axil_rready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  // The stamps and responses of earlier runs are cleared, so index k of
  // every record is the k-th write or read posted since the start.
  task automatic overlap_start();
    wait_reset_release();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    aw_taken.delete();
    w_taken.delete();
    ar_taken.delete();
    b_seen.delete();
    r_seen.delete();
    write_addr.delete();
    write_data.delete();
    write_strb.delete();
    read_addr.delete();
    writes_posted = 0;
    reads_posted  = 0;
    b_hold        = 1'b0;
    overlap_on    = 1'b1;
    fork
      run_aw();
      run_w();
      run_ar();
      run_b();
      run_r();
    join_none
  endtask

  // Returns 0 when a posted request is still unanswered after limit cycles.
  task automatic overlap_wait(input longint limit, output bit complete);
    longint start;
    start = clock_count;
    while (((b_seen.size() < writes_posted) || (r_seen.size() < reads_posted)) && (clock_count - start < limit)) begin
      @(posedge aclk);
    end
    complete = (b_seen.size() >= writes_posted) && (r_seen.size() >= reads_posted);
  endtask

  // ---------------------------------------------------------------------------
  // Port checks of the overlapping mode
  // ---------------------------------------------------------------------------

  // A write channel's ready stays low from its transfer through the cycle
  // its response is taken.
  bit aw_held;
  bit w_held;

  always @(posedge aclk) begin
    if (overlap_on && ((aw_held && m_axil_awready) || (w_held && m_axil_wready))) begin
      dzg_tb_pkg::report_error($sformatf("overlap: write ready high in cycle %0d before the response was taken, awready %0b wready %0b",
                                         clock_count, m_axil_awready, m_axil_wready));
    end
    if (!aresetn || (m_axil_bvalid && m_axil_bready)) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (m_axil_awvalid && m_axil_awready) aw_held <= 1'b1;
      if (m_axil_wvalid && m_axil_wready) w_held <= 1'b1;
    end
  end

  // Once every request is answered: one response each and none pending
  function automatic void check_response_counts(input string where);
    if ((b_seen.size() != writes_posted) || (r_seen.size() != reads_posted) || m_axil_bvalid || m_axil_rvalid) begin
      dzg_tb_pkg::report_error($sformatf("%s: %0d write and %0d read responses for %0d writes and %0d reads", where,
                                         b_seen.size(), r_seen.size(), writes_posted, reads_posted));
    end
  endfunction

  // Write k is taken only after the response of write k - 1 was taken, and
  // answered only after both its address and data were taken.
  function automatic void check_write_order(input int unsigned first, input string where);
    for (int k = first; k < write_addr.size(); k++) begin
      longint both;
      both = (aw_taken[k] > w_taken[k]) ? aw_taken[k] : w_taken[k];
      if ((k > 0) && ((aw_taken[k] <= b_seen[k-1].taken) || (w_taken[k] <= b_seen[k-1].taken))) begin
        dzg_tb_pkg::report_error($sformatf("%s: write %0d address taken in cycle %0d, data in cycle %0d, before write %0d's response was taken in cycle %0d",
                                           where, k, aw_taken[k], w_taken[k], k - 1, b_seen[k-1].taken));
      end
      if (b_seen[k].first_valid <= both) begin
        dzg_tb_pkg::report_error($sformatf("%s: write %0d answered in cycle %0d, address and data taken by cycle %0d", where,
                                           k, b_seen[k].first_valid, both));
      end
    end
  endfunction

  task automatic overlap_stop();
    overlap_on = 1'b0;
    repeat (2) @(posedge aclk);
  endtask

endmodule
