// =============================================================================
// tb_dzg_tdec.sv : top-level testbench of the turbo decoder
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME

  import dzg_pkg::*;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  localparam int RESET_CYCLES  = 8;
  localparam int DRAIN_CYCLES  = 200;
  localparam int ERROR_LIMIT   = 20;

  logic aclk;
  // verilator lint_off SYNCASYNCNET
  logic aresetn;
  // verilator lint_on SYNCASYNCNET

  initial begin
    aclk    = 1'b0;
    aresetn = 1'b1;
  end

  // 384 MHz
  always #1302ps aclk = ~aclk;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic         s_axis_tlast;

  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic [63:0]  m_axis_tdata;
  logic         m_axis_tlast;
  logic         m_axis_tuser;

  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [11:0]  s_axil_awaddr;
  logic [2:0]   s_axil_awprot;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [31:0]  s_axil_wdata;
  logic [3:0]   s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [11:0]  s_axil_araddr;
  logic [2:0]   s_axil_arprot;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  dzg_tdec u_dut (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tlast   (s_axis_tlast),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp)
  );

  // ===========================================================================
  // Bus-functional models and scoreboard
  // ===========================================================================

  dzg_axis_source #(
    .DATA_W (128)
  ) u_source (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .m_axis_tvalid (s_axis_tvalid),
    .m_axis_tready (s_axis_tready),
    .m_axis_tdata  (s_axis_tdata),
    .m_axis_tlast  (s_axis_tlast)
  );

  dzg_axis_sink u_sink (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .s_axis_tvalid (m_axis_tvalid),
    .s_axis_tready (m_axis_tready)
  );

  dzg_axil_master u_axil (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .m_axil_awvalid (s_axil_awvalid),
    .m_axil_awready (s_axil_awready),
    .m_axil_awaddr  (s_axil_awaddr),
    .m_axil_awprot  (s_axil_awprot),
    .m_axil_wvalid  (s_axil_wvalid),
    .m_axil_wready  (s_axil_wready),
    .m_axil_wdata   (s_axil_wdata),
    .m_axil_wstrb   (s_axil_wstrb),
    .m_axil_bvalid  (s_axil_bvalid),
    .m_axil_bready  (s_axil_bready),
    .m_axil_bresp   (s_axil_bresp),
    .m_axil_arvalid (s_axil_arvalid),
    .m_axil_arready (s_axil_arready),
    .m_axil_araddr  (s_axil_araddr),
    .m_axil_arprot  (s_axil_arprot),
    .m_axil_rvalid  (s_axil_rvalid),
    .m_axil_rready  (s_axil_rready),
    .m_axil_rdata   (s_axil_rdata),
    .m_axil_rresp   (s_axil_rresp)
  );

  dzg_tdec_scoreboard u_scoreboard (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser)
  );

  // ===========================================================================
  // Checkers on the design
  // ===========================================================================

  bind dzg_tdec dzg_axis_checker #(
    .NAME          ("s_axis"),
    .DATA_W        (128),
    .HAS_USER      (1'b0),
    .DUT_IS_MASTER (1'b0)
  ) u_s_axis_checker (
    .aclk    (aclk),
    .aresetn (aresetn),
    .tvalid  (s_axis_tvalid),
    .tready  (s_axis_tready),
    .tdata   (s_axis_tdata),
    .tlast   (s_axis_tlast),
    .tuser   (1'b0)
  );

  bind dzg_tdec dzg_axis_checker #(
    .NAME          ("m_axis"),
    .DATA_W        (64),
    .HAS_USER      (1'b1),
    .DUT_IS_MASTER (1'b1)
  ) u_m_axis_checker (
    .aclk    (aclk),
    .aresetn (aresetn),
    .tvalid  (m_axis_tvalid),
    .tready  (m_axis_tready),
    .tdata   (m_axis_tdata),
    .tlast   (m_axis_tlast),
    .tuser   (m_axis_tuser)
  );

  bind dzg_tdec dzg_axil_checker u_axil_checker (
    .aclk    (aclk),
    .aresetn (aresetn),
    .awvalid (s_axil_awvalid),
    .awready (s_axil_awready),
    .awaddr  (s_axil_awaddr),
    .wvalid  (s_axil_wvalid),
    .wready  (s_axil_wready),
    .wdata   (s_axil_wdata),
    .wstrb   (s_axil_wstrb),
    .bvalid  (s_axil_bvalid),
    .bready  (s_axil_bready),
    .bresp   (s_axil_bresp),
    .arvalid (s_axil_arvalid),
    .arready (s_axil_arready),
    .araddr  (s_axil_araddr),
    .rvalid  (s_axil_rvalid),
    .rready  (s_axil_rready),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp)
  );

  bind dzg_tdec dzg_tdec_checker u_tdec_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .iterctl_all_hi_pre (iterctl_all_hi_pre),
    .iterctl_all_hi_cfg (iterctl_all_hi_cfg)
  );

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string       test_name       = "unnamed";
  string       vector_dir      = ".";
  int unsigned gap_percent     = 0;
  int unsigned ready_percent   = 100;
  longint      watchdog_cycles = 2_000_000;
  bit          regs_required   = 1'b0;
  int unsigned interval_max    = 0;
  int unsigned interval_warmup = 2;
  int unsigned interval_nw     = 32;

  int unsigned register_checks = 0;
  int unsigned input_jobs      = 0;
  bit          test_over       = 1'b0;
  longint      cycle;

  initial cycle = 0;

  always @(posedge aclk) cycle <= cycle + 1;

  function automatic void read_settings();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("VECDIR=%s", vector_dir));
    void'($value$plusargs("GAP=%d", gap_percent));
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("INTERVAL_MAX=%d", interval_max));
    void'($value$plusargs("INTERVAL_WARMUP=%d", interval_warmup));
    void'($value$plusargs("INTERVAL_NW=%d", interval_nw));
    regs_required = $test$plusargs("REGS");
    if (gap_percent > 99) gap_percent = 99;
    if (ready_percent < 1) ready_percent = 1;
    if (ready_percent > 100) ready_percent = 100;
    $display("TB test %s vectors %s gap %0d%% ready %0d%% watchdog %0d NW %0d",
             test_name, vector_dir, gap_percent, ready_percent, watchdog_cycles, NW);
  endfunction

  // ===========================================================================
  // Verdict
  // ===========================================================================

  task automatic finish_test(input string failure);
    if (test_over) return;
    test_over = 1'b1;
    if ((failure == "") && (dzg_tb_pkg::error_count != 0)) failure = dzg_tb_pkg::first_error;
    if (failure == "") begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s FAIL: %s", test_name, failure);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  always @(posedge aclk) begin
    if (!test_over && (cycle >= watchdog_cycles)) begin
      finish_test($sformatf("watchdog expired after %0d cycles with %0d of %0d output beats", cycle,
                            u_scoreboard.received, u_scoreboard.expected_total));
    end
    if (!test_over && (dzg_tb_pkg::error_count >= ERROR_LIMIT)) begin
      finish_test($sformatf("%0d errors, first: %s", dzg_tb_pkg::error_count, dzg_tb_pkg::first_error));
    end
  end

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic string load_input(input string path);
    int           fd;
    string        line;
    logic         last;
    logic [127:0] data;
    int           count;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%d %h", last, data) != 2) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      u_source.push(last, data);
      count++;
      if (last) input_jobs++;
    end
    $fclose(fd);
    $display("TB %0d input beats from %s", count, path);
    return "";
  endfunction

  function automatic string load_output(input string path);
    int          fd;
    string       line;
    logic        last;
    logic        user;
    logic [63:0] data;
    int          count;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%d %d %h", last, user, data) != 3) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      u_scoreboard.push(last, user, data);
      count++;
    end
    $fclose(fd);
    $display("TB %0d expected output beats (%0d jobs) from %s", count, u_scoreboard.status_beats, path);
    return "";
  endfunction

  // ===========================================================================
  // Register commands
  // ===========================================================================

  // One command a line: trigger (pre, post or sN after N status beats), op
  // (W write, R read, P poll until equal, D idle cycles), address, data,
  // mask (wstrb for W) and response. Read data may be @name for a value the
  // testbench tallies itself.
  typedef struct {
    string       trigger;
    string       op;
    logic [11:0] addr;
    string       data;
    logic [31:0] mask;
    logic [1:0]  resp;
    int          line;
  } command_t;

  command_t commands[$];

  function automatic string load_commands(input string path);
    int       fd;
    string    line;
    string    fields[6];
    int       count;
    int       line_number;
    command_t command;
    fd = $fopen(path, "r");
    if (fd == 0) return regs_required ? {"cannot open ", path} : "";
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if ((line.len() < 3) || (line[0] == "#")) continue;
      count = $sscanf(line, "%s %s %s %s %s %s", fields[0], fields[1], fields[2], fields[3], fields[4], fields[5]);
      if (count != 6) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, line_number);
      end
      command.trigger = fields[0];
      command.op      = fields[1];
      command.data    = fields[3];
      command.line    = line_number;
      void'($sscanf(fields[2], "%h", command.addr));
      void'($sscanf(fields[4], "%h", command.mask));
      void'($sscanf(fields[5], "%h", command.resp));
      commands.push_back(command);
    end
    $fclose(fd);
    $display("TB %0d register commands from %s", commands.size(), path);
    return "";
  endfunction

  function automatic logic [31:0] tallied_value(input string name, output bit known);
    known = 1'b1;
    case (name)
      "@nw":           return 32'(NW);
      "@jobs_in":      return 32'(u_source.headers);
      "@jobs_out":     return 32'(u_scoreboard.status_beats);
      "@jobs_err":     return 32'(u_scoreboard.rejected_jobs);
      "@jobs_aborted": return 32'(u_scoreboard.aborted_jobs);
      "@crc_fails":    return 32'(u_scoreboard.crc_fail_jobs);
      "@err_status":   return u_scoreboard.err_bits;
      default: begin
        known = 1'b0;
        return '0;
      end
    endcase
  endfunction

  task automatic run_command(input command_t command);
    logic [31:0] value;
    logic [31:0] rdata;
    logic [1:0]  resp;
    bit          known;
    string       where;
    where = $sformatf("regs.txt line %0d", command.line);
    if (command.data.len() > 0 && command.data[0] == "@") begin
      value = tallied_value(command.data, known);
      if (!known) dzg_tb_pkg::report_error({where, ": unknown value ", command.data});
    end else begin
      void'($sscanf(command.data, "%h", value));
    end
    case (command.op)
      "W": begin
        u_axil.write(command.addr, value, command.mask[3:0], resp);
        register_checks++;
        if (resp !== command.resp) begin
          dzg_tb_pkg::report_error($sformatf("%s: write %03h answered %0d, expected %0d", where, command.addr,
                                             resp, command.resp));
        end
      end
      "R", "P": begin
        int unsigned polls;
        polls = 0;
        forever begin
          u_axil.read(command.addr, rdata, resp);
          polls++;
          if ((command.op == "R") || (((rdata ^ value) & command.mask) == '0) || (polls >= 10000)) break;
        end
        register_checks++;
        if (resp !== command.resp) begin
          dzg_tb_pkg::report_error($sformatf("%s: read %03h answered %0d, expected %0d", where, command.addr,
                                             resp, command.resp));
        end
        if (((rdata ^ value) & command.mask) != '0) begin
          dzg_tb_pkg::report_error($sformatf("%s: read %03h gave %08h, expected %08h under mask %08h", where,
                                             command.addr, rdata, value, command.mask));
        end
      end
      "D": u_axil.idle_cycles(int'(command.addr));
      default: dzg_tb_pkg::report_error({where, ": unknown operation ", command.op});
    endcase
  endtask

  task automatic run_commands_with(input string trigger);
    foreach (commands[i]) begin
      if (commands[i].trigger == trigger) run_command(commands[i]);
    end
  endtask

  task automatic run_status_commands();
    foreach (commands[i]) begin
      int unsigned status_count;
      if ((commands[i].trigger.len() > 1) && (commands[i].trigger[0] == "s") &&
          ($sscanf(commands[i].trigger.substr(1, commands[i].trigger.len() - 1), "%d", status_count) == 1)) begin
        while (u_scoreboard.job_index < status_count) @(posedge aclk);
        run_command(commands[i]);
      end else if ((commands[i].trigger != "pre") && (commands[i].trigger != "post")) begin
        dzg_tb_pkg::report_error($sformatf("regs.txt line %0d: unknown trigger %s", commands[i].line,
                                           commands[i].trigger));
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string problem;
    read_settings();
    u_source.gap_percent = gap_percent;
    u_sink.ready_percent = ready_percent;

    problem = load_input({vector_dir, "/in.hex"});
    if (problem == "") problem = load_output({vector_dir, "/out.hex"});
    if (problem == "") problem = load_commands({vector_dir, "/regs.txt"});
    if ((problem == "") && (input_jobs != u_scoreboard.status_beats)) begin
      problem = $sformatf("in.hex holds %0d jobs but out.hex %0d status beats", input_jobs, u_scoreboard.status_beats);
    end
    if (problem != "") finish_test(problem);

    // reset
    #1ns;
    aresetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (4) @(posedge aclk);

    // traffic
    run_commands_with("pre");
    u_source.enable = 1'b1;
    run_status_commands();
    while (!(u_scoreboard.done() && u_source.idle())) @(posedge aclk);
    run_commands_with("post");
    repeat (DRAIN_CYCLES) @(posedge aclk);

    // summary
    $display("TB %0d input beats sent, %0d of %0d output beats received, %0d mismatches, %0d register checks, %0d cycles",
             u_source.sent, u_scoreboard.received, u_scoreboard.expected_total, u_scoreboard.mismatches,
             register_checks, cycle);
    if (interval_max != 0) begin
      real    mean;
      longint worst;
      mean  = u_scoreboard.status_interval(interval_warmup);
      worst = u_scoreboard.status_interval_max(interval_warmup);
      // the target holds for one build size only
      if (NW != interval_nw) begin
        $display("THROUGHPUT status beat interval mean %0.1f cycles, longest %0d, after %0d warmup jobs (target %0d at NW %0d, not checked)",
                 mean, worst, interval_warmup, interval_max, interval_nw);
      end else begin
        $display("THROUGHPUT status beat interval mean %0.1f cycles, longest %0d, after %0d warmup jobs (target %0d)",
                 mean, worst, interval_warmup, interval_max);
      end
      if (mean == 0.0) begin
        finish_test("too few status beats to measure the interval");
      end else if ((NW == interval_nw) && (mean > real'(interval_max))) begin
        finish_test($sformatf("status beat interval %0.1f above %0d", mean, interval_max));
      end
    end
    if (u_scoreboard.expected_total + register_checks == 0) finish_test("nothing was checked");
    finish_test("");
  end

endmodule
