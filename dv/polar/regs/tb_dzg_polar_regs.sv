// =============================================================================
// tb_dzg_polar_regs.sv : polar register unit testbench
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME

  import dzg_polar_pkg::*;

  // ===========================================================================
  // Clock, resets and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic hard_rst_n = 1'b0;
  logic rst_n;

  always #1302ps clk = ~clk;

  logic                 s_axil_awvalid = 1'b0;
  logic                 s_axil_awready;
  logic          [11:0] s_axil_awaddr = '0;
  logic          [ 2:0] s_axil_awprot = '0;
  logic                 s_axil_wvalid = 1'b0;
  logic                 s_axil_wready;
  logic          [31:0] s_axil_wdata = '0;
  logic          [ 3:0] s_axil_wstrb = '0;
  logic                 s_axil_bvalid;
  logic                 s_axil_bready = 1'b0;
  logic          [ 1:0] s_axil_bresp;
  logic                 s_axil_arvalid = 1'b0;
  logic                 s_axil_arready;
  logic          [11:0] s_axil_araddr = '0;
  logic          [ 2:0] s_axil_arprot = '0;
  logic                 s_axil_rvalid;
  logic                 s_axil_rready = 1'b0;
  logic          [31:0] s_axil_rdata;
  logic          [ 1:0] s_axil_rresp;
  logic                 regs_all_soft_reset;
  logic                 ingress_regs_hdr_accepted = 1'b0;
  logic                 ingress_regs_in_packet = 1'b0;
  logic                 egress_regs_status_valid = 1'b0;
  polar_status_t        egress_regs_status = '0;
  logic                 egress_regs_out_packet = 1'b0;
  logic                 sched_regs_busy = 1'b0;

  dzg_polar_regs u_dut (
      .clk                      (clk),
      .hard_rst_n               (hard_rst_n),
      .reset_regs_datapath_alive(rst_n),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .regs_all_soft_reset      (regs_all_soft_reset),
      .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
      .ingress_regs_in_packet   (ingress_regs_in_packet),
      .egress_regs_status_valid (egress_regs_status_valid),
      .egress_regs_status       (egress_regs_status),
      .egress_regs_out_packet   (egress_regs_out_packet),
      .sched_regs_busy          (sched_regs_busy)
  );

  // Datapath reset as the top level builds it: asserted a cycle after the
  // request, released with it through two flops
  logic       request_d_q;
  logic       datapath_arst_n;
  logic [1:0] datapath_sync_q;

  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) request_d_q <= 1'b0;
    else request_d_q <= regs_all_soft_reset;
  end

  assign datapath_arst_n = hard_rst_n && !(regs_all_soft_reset && request_d_q);

  always_ff @(posedge clk or negedge datapath_arst_n) begin
    if (!datapath_arst_n) datapath_sync_q <= '0;
    else datapath_sync_q <= {datapath_sync_q[0], 1'b1};
  end

  assign rst_n = datapath_sync_q[1];

  // ===========================================================================
  // Register port
  // ===========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegConfig = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegErrStatus = 12'h014;
  localparam logic [11:0] RegJobsIn = 12'h018;
  localparam logic [11:0] RegJobsOut = 12'h01C;
  localparam logic [11:0] RegJobsErr = 12'h020;
  localparam logic [11:0] RegJobsAborted = 12'h024;
  localparam logic [11:0] RegCrcFails = 12'h028;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  int unsigned errors = 0;
  string       test_name = "regs";

  function automatic void report_error(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // Address and data start after independent delays, so either may lead
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr | 12'($urandom_range(3));
        s_axil_awprot  <= 3'($urandom());
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] want,
                            input logic [1:0] want_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if ((data !== want) || (resp !== want_resp)) begin
      report_error($sformatf(
                   "%s: read %03h gave %h resp %0d, expected %h resp %0d",
                   what,
                   addr,
                   data,
                   resp,
                   want,
                   want_resp
                   ));
    end
  endtask

  task automatic check_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input logic [1:0] want_resp,
                             input string what);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp !== want_resp) begin
      report_error($sformatf(
                   "%s: write %03h answered %0d, expected %0d", what, addr, resp, want_resp));
    end
  endtask

  // ===========================================================================
  // Events and their model
  // ===========================================================================

  int unsigned model_in = 0;
  int unsigned model_out = 0;
  int unsigned model_err = 0;
  int unsigned model_aborted = 0;
  int unsigned model_crc_fails = 0;
  int unsigned model_flight = 0;
  logic [31:0] model_err_status = '0;

  task automatic model_clear();
    model_in        = 0;
    model_out       = 0;
    model_err       = 0;
    model_aborted   = 0;
    model_crc_fails = 0;
  endtask

  function automatic polar_status_t random_status(input logic [ERR_W-1:0] err);
    polar_status_t status;
    status     = '0;
    status.tag = 16'($urandom());
    status.err = err;
    if (err == ERR_NONE) begin
      status.crc_pass = 1'($urandom());
      status.rank     = 3'($urandom());
      status.list     = 4'(1 << $urandom_range(3));
      status.metric   = 24'($urandom_range(130048));
    end
    if (err == ERR_ABORTED) status.aborted = 1'b1;
    return status;
  endfunction

  // one cycle of events; a status beat only for a job in the block
  task automatic event_cycle(input int unsigned header_pct, input int unsigned status_pct);
    logic          header;
    logic          status_beat;
    polar_status_t status;
    header      = ($urandom_range(99) < header_pct);
    status_beat = (model_flight + header > 0) && ($urandom_range(99) < status_pct);
    status      = random_status($urandom_range(99) < 50 ? ERR_NONE : ERR_W'($urandom_range(1, 6)));
    ingress_regs_hdr_accepted <= header;
    egress_regs_status_valid  <= status_beat;
    egress_regs_status        <= status;
    @(posedge clk);
    ingress_regs_hdr_accepted <= 1'b0;
    egress_regs_status_valid  <= 1'b0;
    model_in += header;
    model_flight += header;
    if (status_beat) begin
      model_out++;
      model_flight--;
      if ((status.err >= ERR_A) && (status.err <= ERR_LONG)) model_err++;
      if ((status.err == ERR_NONE) && !status.crc_pass) model_crc_fails++;
      if (status.err != ERR_NONE) model_err_status[status.err] = 1'b1;
    end
  endtask

  task automatic check_counters(input string what);
    check_read(RegJobsIn, model_in, RespOkay, {what, ", JOBS_IN"});
    check_read(RegJobsOut, model_out, RespOkay, {what, ", JOBS_OUT"});
    check_read(RegJobsErr, model_err, RespOkay, {what, ", JOBS_ERR"});
    check_read(RegJobsAborted, model_aborted, RespOkay, {what, ", JOBS_ABORTED"});
    check_read(RegCrcFails, model_crc_fails, RespOkay, {what, ", CRC_FAILS"});
    check_read(RegErrStatus, model_err_status, RespOkay, {what, ", ERR_STATUS"});
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_edges();
    int edges;
    edges = 0;
    @(posedge clk);
    hard_rst_n <= 1'b1;
    while (!(s_axil_awready && s_axil_wready && s_axil_arready)) begin
      @(posedge clk);
      edges++;
      if (edges > 10) begin
        report_error("register port never ready");
        break;
      end
    end
    // hard_rst_n is the synchronizer output, two edges behind aresetn, so edge
    // 3 of the block is edge 1 after the first edge that samples it high
    if (edges != 2) report_error($sformatf("register port ready %0d edges after reset", edges));
  endtask

  task automatic test_map();
    check_read(RegId, 32'h445A_504C, RespOkay, "ID");
    check_read(RegVersion, 32'h0000_0001, RespOkay, "VERSION");
    check_read(RegConfig, {16'b0, 4'(NMAX_LOG), 8'(P), 4'(L_MAX)}, RespOkay, "CONFIG");
    check_read(RegCtrl, '0, RespOkay, "CTRL");
    check_read(RegStatus, '0, RespOkay, "STATUS");
    check_read(12'h02C, '0, RespSlverr, "first unmapped");
    check_read(12'hFFC, '0, RespSlverr, "last unmapped");
    check_write(RegId, '1, 4'hF, RespOkay, "ID write");
    check_write(RegJobsIn, '1, 4'hF, RespOkay, "JOBS_IN write");
    check_write(12'h100, '1, 4'hF, RespSlverr, "unmapped write");
    check_read(RegId, 32'h445A_504C, RespOkay, "ID after write");
    check_read(RegJobsIn, '0, RespOkay, "JOBS_IN after write");
    check_write(RegCtrl, 32'h1, 4'h0, RespOkay, "CTRL without strobe");
    check_read(RegCtrl, '0, RespOkay, "CTRL after write without strobe");
  endtask

  task automatic test_status();
    ingress_regs_in_packet <= 1'b1;
    egress_regs_out_packet <= 1'b1;
    @(posedge clk);
    check_read(RegStatus, 32'hC, RespOkay, "STATUS packets");
    ingress_regs_in_packet <= 1'b0;
    egress_regs_out_packet <= 1'b0;
    sched_regs_busy        <= 1'b1;
    @(posedge clk);
    check_read(RegStatus, 32'h1, RespOkay, "STATUS busy");
    sched_regs_busy <= 1'b0;
    event_cycle(100, 0);
    check_read(RegStatus, 32'h1, RespOkay, "STATUS job in the block");
    while (model_flight != 0) event_cycle(0, 100);
    check_read(RegStatus, 32'h0, RespOkay, "STATUS idle");
  endtask

  task automatic test_counters(input int unsigned cycles);
    repeat (cycles) event_cycle(40, 35);
    while (model_flight != 0) event_cycle(0, 50);
    check_counters("events");
  endtask

  // A set and a clear of one bit in the same cycle leave it set
  task automatic test_err_status();
    logic [31:0] clear;
    polar_status_t status;
    check_write(RegErrStatus, '1, 4'h0, RespOkay, "ERR_STATUS without strobe");
    check_counters("ERR_STATUS write without strobe");
    clear = 32'($urandom()) & 32'hFE;
    check_write(RegErrStatus, clear, 4'h1, RespOkay, "ERR_STATUS clear");
    model_err_status &= ~clear;
    check_counters("ERR_STATUS clear");

    event_cycle(100, 0);
    status = random_status(ERR_W'($urandom_range(1, 6)));
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= RegErrStatus;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'hFE;
    s_axil_wstrb   <= 4'h1;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    s_axil_awvalid           <= 1'b0;
    s_axil_wvalid            <= 1'b0;
    egress_regs_status_valid <= 1'b1;
    egress_regs_status       <= status;
    @(posedge clk);
    egress_regs_status_valid <= 1'b0;
    s_axil_bready            <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    s_axil_bready <= 1'b0;
    model_out++;
    model_flight--;
    if (status.err <= ERR_LONG) model_err++;
    model_err_status = 32'b1 << status.err;
    check_counters("ERR_STATUS set and clear together");
  endtask

  // The clear wins over the events of its cycle
  task automatic test_clear();
    repeat (50) event_cycle(50, 30);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= RegCtrl;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'h2;
    s_axil_wstrb   <= 4'h1;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    s_axil_awvalid            <= 1'b0;
    s_axil_wvalid             <= 1'b0;
    ingress_regs_hdr_accepted <= 1'b1;
    @(posedge clk);
    ingress_regs_hdr_accepted <= 1'b0;
    model_flight++;
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    s_axil_bready <= 1'b0;
    model_clear();
    check_counters("clear_counters");
    check_read(RegCtrl, '0, RespOkay, "CTRL after clear_counters");
  endtask

  // A read taken in the commit cycle returns the value before the write, and
  // one taken a cycle later the value after it
  task automatic test_overlap(input logic value);
    logic [31:0] old_value;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= RegCtrl;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'(value);
    s_axil_wstrb   <= 4'h1;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= RegCtrl;
    old_value = {31'b0, !value};
    @(posedge clk);
    if (!s_axil_arready) report_error("read not taken in the commit cycle");
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    s_axil_bready  <= 1'b1;
    @(posedge clk);
    if (!s_axil_rvalid || !s_axil_bvalid) report_error("overlap responses missing");
    if (s_axil_rdata !== old_value) begin
      report_error($sformatf(
                   "read in the commit cycle gave %h, expected %h", s_axil_rdata, old_value));
    end
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    check_read(RegCtrl, 32'(value), RespOkay, "CTRL after the overlapping write");
  endtask

  // Jobs in the block at a soft reset are counted once, the open output
  // packet by its aborted status beat and every other one as dropped
  task automatic test_soft_reset();
    repeat (20) event_cycle(60, 10);
    egress_regs_out_packet <= 1'b1;
    test_overlap(1'b1);
    check_read(RegStatus, 32'h0000_000B, RespOkay, "STATUS in soft reset");
    model_aborted += model_flight - 1;
    repeat (3) @(posedge clk);
    // the packet closes at the edge that accepts its status beat, so the
    // packet flag falls as the status event rises
    egress_regs_status_valid <= 1'b1;
    egress_regs_status       <= random_status(ERR_ABORTED);
    egress_regs_out_packet   <= 1'b0;
    @(posedge clk);
    egress_regs_status_valid <= 1'b0;
    model_out++;
    model_aborted++;
    model_flight = 0;
    model_err_status[ERR_ABORTED] = 1'b1;
    test_overlap(1'b0);
    while (!rst_n) @(posedge clk);
    check_counters("soft reset");
    check_write(RegCtrl, 32'h0, 4'h1, RespOkay, "CTRL release");
    if (!s_axil_arready) report_error("register port not ready after soft reset");
  endtask

  initial begin
    int unsigned cycles;
    cycles = 2000;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));

    repeat (4) @(posedge clk);
    test_reset_edges();
    test_map();
    test_status();
    test_counters(cycles);
    test_err_status();
    test_clear();
    test_counters(cycles);
    test_soft_reset();
    test_counters(cycles / 4);

    $display("TB regs: %0d jobs in, %0d out, %0d aborted", model_in, model_out, model_aborted);
    if (errors != 0) begin
      $display("TEST %s FAIL: %0d errors", test_name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("TEST %s FAIL: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
