// =============================================================================
// tb_dzg_ldpc.sv : top-level testbench of the LDPC decoder
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME

  import dzg_ldpc_tb_pkg::*;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 200;
  localparam int ERROR_LIMIT  = 20;

  // First edge at which each port takes a transfer, counted from the first
  // edge that samples aresetn high, or from the edge that takes the last of
  // the address and data of the soft reset release. Every port must be ready
  // at that edge and at none before it.
  localparam int REG_FIRST_EDGE   = 3;
  localparam int INPUT_FIRST_EDGE = 6;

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

  dzg_ldpc u_dut (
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

  dzg_ldpc_scoreboard u_scoreboard (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser)
  );

  // ===========================================================================
  // Port checkers
  // ===========================================================================

  bind dzg_ldpc dzg_axis_checker #(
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

  bind dzg_ldpc dzg_axis_checker #(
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

  bind dzg_ldpc dzg_axil_checker u_axil_checker (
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

  // rst_n is the output of the datapath reset synchronizer, which the
  // netlist does not keep by name
`ifndef DZG_LDPC_GLS
  bind dzg_ldpc dzg_soft_reset_monitor u_soft_reset_monitor (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .rst_n         (rst_n),
    .s_axis_tready (s_axis_tready),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser)
  );
`endif

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string       test_name       = "unnamed";
  string       vector_dir      = ".";
  string       reset_plan      = "";
  int unsigned gap_percent     = 0;
  int unsigned ready_percent   = 100;
  longint      watchdog_cycles = 100_000;
  bit          regs_required   = 1'b0;
  int unsigned z_max           = 384;
  bit          sweep           = 1'b0;
  int unsigned interval_limit  = 0;
  int unsigned interval_warmup = 2;
  int unsigned rate_min        = 0;
  int unsigned load_group      = 0;
  int unsigned soft_hold       = 40;
  int unsigned hard_low        = 6;
  bit          isolation       = 1'b0;
  int unsigned header_edge_min = 0;
  int unsigned status_edge_min = 0;

  int unsigned register_checks = 0;
  int unsigned input_jobs      = 0;
  int unsigned job_z[$];
  int unsigned job_bg[$];
  bit          test_over       = 1'b0;
  bit          in_soft_reset   = 1'b0;
  int unsigned hard_resets     = 0;
  int unsigned soft_resets     = 0;
  longint      cycle;
  longint      last_progress;
  longint      decode_cycles;

  initial begin
    cycle         = 0;
    last_progress = 0;
    decode_cycles = 0;
  end

  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if ((s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready)) last_progress <= cycle;
  end

  function automatic void read_settings();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("VECDIR=%s", vector_dir));
    void'($value$plusargs("GAP=%d", gap_percent));
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("ZMAX=%d", z_max));
    void'($value$plusargs("INTERVAL_MAX=%d", interval_limit));
    sweep = $test$plusargs("SWEEP");
    void'($value$plusargs("INTERVAL_WARMUP=%d", interval_warmup));
    void'($value$plusargs("RATE_MIN=%d", rate_min));
    void'($value$plusargs("LOAD_GROUP=%d", load_group));
    void'($value$plusargs("RESET=%s", reset_plan));
    void'($value$plusargs("SOFT_HOLD=%d", soft_hold));
    void'($value$plusargs("RESET_LOW=%d", hard_low));
    void'($value$plusargs("HEADER_EDGE_MIN=%d", header_edge_min));
    void'($value$plusargs("STATUS_EDGE_MIN=%d", status_edge_min));
    isolation     = $test$plusargs("ISOLATION");
    regs_required = $test$plusargs("REGS");
    if (gap_percent > 99) gap_percent = 99;
    if (ready_percent < 1) ready_percent = 1;
    if (ready_percent > 100) ready_percent = 100;
    $display("TB test %s vectors %s gap %0d%% ready %0d%% watchdog %0d Z_MAX %0d", test_name, vector_dir,
             gap_percent, ready_percent, watchdog_cycles, z_max);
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
    if (!test_over && (cycle - last_progress > watchdog_cycles)) begin
      finish_test($sformatf("watchdog: no beat for %0d cycles at cycle %0d, %0d of %0d output beats, job %0d",
                            watchdog_cycles, cycle, u_scoreboard.received, u_scoreboard.expected_total,
                            u_scoreboard.current_job));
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
    logic [127:0] data;
    logic         last;
    bit           header;
    int           count;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count  = 0;
    header = 1'b1;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%h %d", data, last) != 2) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      u_source.push(last, data);
      if (header) begin
        job_z.push_back(int'(data[31:16]));
        job_bg.push_back(data[80] ? 2 : 1);
      end
      header = last;
      count++;
      if (last) input_jobs++;
    end
    $fclose(fd);
    if (!header) return {path, ": last job has no tlast"};
    $display("TB %0d input beats (%0d jobs) from %s", count, input_jobs, path);
    return "";
  endfunction

  function automatic string load_expected(input string path);
    int          fd;
    string       line;
    logic [63:0] data;
    logic        user;
    logic        last;
    int          count;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%h %d %d", data, user, last) != 3) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      u_scoreboard.push(data, user, last);
      count++;
    end
    $fclose(fd);
    $display("TB %0d expected output beats (%0d jobs) from %s", count, u_scoreboard.job_count, path);
    return "";
  endfunction

  function automatic string load_jobs(input string path);
    int    fd;
    string line;
    job_t  job;
    int    count;
    int    converged;
    int    crc_checked;
    int    crc_pass;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%h %d %d %d %d %d", job.tag, job.iterations, converged, crc_checked, crc_pass,
                  job.err) != 6) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      job.converged   = (converged != 0);
      job.crc_checked = (crc_checked != 0);
      job.crc_pass    = (crc_pass != 0);
      u_scoreboard.push_job(job);
      count++;
    end
    $fclose(fd);
    return "";
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  // One command a line of commands.txt: trigger, op, address, data, mask
  // (wstrb for W, phases for H, S and A) and response. The format is kept
  // with the recipes. Read data may be @name for a value the testbench
  // tallies itself.
  typedef struct {
    string       trigger;
    string       op;
    logic [11:0] addr;
    string       data;
    logic [31:0] mask;
    logic [1:0]  resp;
    string       where;
  } command_t;

  command_t commands[$];

  function automatic string load_commands(input string path);
    int       fd;
    string    line;
    string    fields[6];
    int       line_number;
    command_t command;
    fd = $fopen(path, "r");
    if (fd == 0) return "";
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%s %s %s %s %s %s", fields[0], fields[1], fields[2], fields[3], fields[4],
                  fields[5]) != 6) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, line_number);
      end
      command.trigger = fields[0];
      command.op      = fields[1];
      command.data    = fields[3];
      command.where   = $sformatf("commands.txt line %0d", line_number);
      void'($sscanf(fields[2], "%h", command.addr));
      void'($sscanf(fields[4], "%h", command.mask));
      void'($sscanf(fields[5], "%h", command.resp));
      commands.push_back(command);
    end
    $fclose(fd);
    $display("TB %0d commands from %s", commands.size(), path);
    return "";
  endfunction

  function automatic command_t make_command(input string trigger, input string op, input logic [11:0] addr,
                                            input logic [31:0] data, input logic [31:0] mask,
                                            input string where);
    command_t command;
    command.trigger = trigger;
    command.op      = op;
    command.addr    = addr;
    command.data    = $sformatf("%08h", data);
    command.mask    = mask;
    command.resp    = RESP_OKAY;
    command.where   = where;
    return command;
  endfunction

  // +RESET=kind:trigger,... with kind hard or soft. The trigger kind names
  // the phase the reset must fall in: d decoding, i input, o output.
  function automatic string load_reset_plan();
    string       item;
    string       kind;
    string       trigger;
    int          colon;
    int unsigned phases;
    string       where;
    if (reset_plan == "") return "";
    reset_plan = {reset_plan, ","};
    item = "";
    for (int i = 0; i < reset_plan.len(); i++) begin
      if (reset_plan[i] != ",") begin
        item = {item, reset_plan.substr(i, i)};
        continue;
      end
      colon = -1;
      for (int j = 0; j < item.len(); j++) if (item[j] == ":") colon = j;
      if ((colon < 1) || (colon > item.len() - 3)) return {"+RESET: bad item ", item};
      kind    = item.substr(0, colon - 1);
      trigger = item.substr(colon + 1, item.len() - 1);
      where   = {"+RESET ", item};
      case (trigger[0])
        "d":     phases = 1 << PHASE_DECODING;
        "i":     phases = 1 << PHASE_INPUT;
        "o":     phases = 1 << PHASE_OUTPUT;
        default: phases = 0;
      endcase
      if (kind == "hard") begin
        commands.push_back(make_command(trigger, "H", 12'(hard_low), '0, phases, where));
      end else if (kind == "soft") begin
        commands.push_back(make_command(trigger, "S", '0, 32'h1, phases, where));
        commands.push_back(make_command("c0", "D", 12'(soft_hold), '0, '0, where));
        commands.push_back(make_command("c0", "S", '0, 32'h0, '0, where));
      end else begin
        return {"+RESET: unknown kind ", kind};
      end
      item = "";
    end
    return "";
  endfunction

  int unsigned jobs_in_base;

  function automatic logic [31:0] tallied_value(input string name, output bit known);
    known = 1'b1;
    case (name)
      "@zmax":          return 32'(z_max);
      "@jobs_in":       return 32'(u_source.headers - jobs_in_base);
      "@jobs_out":      return 32'(u_scoreboard.status_beats);
      "@jobs_err":      return 32'(u_scoreboard.rejected_jobs);
      "@jobs_aborted":  return 32'(u_scoreboard.aborted_jobs);
      "@iterations":    return 32'(u_scoreboard.iteration_sum);
      "@not_converged": return 32'(u_scoreboard.not_converged);
      "@crc_fails":     return 32'(u_scoreboard.crc_fail_jobs);
      "@err_status":    return u_scoreboard.err_bits;
      default: begin
        known = 1'b0;
        return '0;
      end
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Written values the testbench must follow: the W1C bits of ERR_STATUS
  // and clear_counters.
  function automatic void track_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] written;
    written = data & strobe_mask(strb);
    if (addr[11:2] == REG_ERR_STATUS[11:2]) u_scoreboard.clear_err_bits(written);
    if ((addr[11:2] == REG_CTRL[11:2]) && written[CTRL_CLEAR]) begin
      u_scoreboard.clear_counters();
      jobs_in_base = u_source.headers;
    end
  endfunction

  task automatic check_read(input logic [11:0] addr, input logic [31:0] value, input logic [31:0] mask,
                            input logic [1:0] resp_expected, input bit poll, input string where);
    logic [31:0] rdata;
    logic [1:0]  resp;
    int unsigned polls;
    polls = 0;
    forever begin
      u_axil.read(addr, rdata, resp);
      polls++;
      if (!poll || (((rdata ^ value) & mask) == '0) || (polls >= 10000) || test_over) break;
    end
    register_checks++;
    if (resp !== resp_expected) begin
      dzg_tb_pkg::report_error($sformatf("%s: read %03h answered %0d, expected %0d", where, addr, resp,
                                         resp_expected));
    end
    if (((rdata ^ value) & mask) != '0) begin
      dzg_tb_pkg::report_error($sformatf("%s: read %03h gave %08h, expected %08h under mask %08h", where, addr,
                                         rdata, value, mask));
    end
  endtask

  task automatic check_write(input logic [11:0] addr, input logic [31:0] value, input logic [3:0] strb,
                             input logic [1:0] resp_expected, input string where);
    logic [1:0] resp;
    u_axil.write(addr, value, strb, resp);
    if (resp == RESP_OKAY) track_write(addr, value, strb);
    register_checks++;
    if (resp !== resp_expected) begin
      dzg_tb_pkg::report_error($sformatf("%s: write %03h answered %0d, expected %0d", where, addr, resp,
                                         resp_expected));
    end
  endtask

  task automatic run_command(input command_t command);
    logic [31:0] value;
    bit          known;
    if ((command.data.len() > 0) && (command.data[0] == "@")) begin
      value = tallied_value(command.data, known);
      if (!known) dzg_tb_pkg::report_error({command.where, ": unknown value ", command.data});
    end else begin
      void'($sscanf(command.data, "%h", value));
    end
    case (command.op)
      "W":     check_write(command.addr, value, command.mask[3:0], command.resp, command.where);
      "R":     check_read(command.addr, value, command.mask, command.resp, 1'b0, command.where);
      "P":     check_read(command.addr, value, command.mask, command.resp, 1'b1, command.where);
      "D":     repeat (int'(command.addr)) @(posedge aclk);
      "A":     check_phase("check", command.mask, command.where);
      "H":     hard_reset(int'(command.addr), command.mask, command.where);
      "S": begin
        if (value[0]) soft_reset_begin(command.mask, command.where);
        else soft_reset_end(command.where);
      end
      "F":     soft_reset_flowing(int'(command.addr), command.mask, command.where);
      "X":     soft_reset_header(int'(command.addr), int'(value), command.where);
      "B":     output_stall_until_backpressure(int'(command.addr), command.where);
      "E":     u_source.packet_budget = int'(value);
      "O":     axil_overlap(command.where);
      default: dzg_tb_pkg::report_error({command.where, ": unknown operation ", command.op});
    endcase
  endtask

  task automatic run_commands_with(input string trigger);
    foreach (commands[i]) begin
      if (commands[i].trigger == trigger) run_command(commands[i]);
    end
  endtask

  // Event counts of the triggers: s counts status beats from the start, f
  // names the job whose first output beat is awaited, and the others count
  // from the end of the previous command. After its count, an i trigger also
  // waits for an input packet with four beats or more to go, an o trigger
  // for an output packet with a hard-bit beat sent and three or more to go,
  // an f trigger for the first beat of its job on the bus, and a d trigger
  // counts cycles only while a job is being decoded.
  function automatic longint event_count(input byte kind);
    case (kind)
      "s":     return longint'(u_scoreboard.job_index);
      "i":     return longint'(u_source.beats_accepted);
      "o":     return longint'(u_scoreboard.received);
      "c":     return cycle;
      "d":     return decode_cycles;
      "f":     return longint'(u_scoreboard.current_job);
      default: return -1;
    endcase
  endfunction

  always @(posedge aclk) begin
    if (u_scoreboard.decoding(m_axis_tvalid)) decode_cycles <= decode_cycles + 1;
  end

  function automatic bit trigger_ready(input byte kind, input longint base, input int unsigned amount);
    if (event_count(kind) - base < longint'(amount)) return 1'b0;
    if (kind == "i") return u_source.in_packet && (u_source.beats_to_last() >= 4);
    if (kind == "o") return (u_scoreboard.beat_in_job != 0) && (u_scoreboard.beats_left() >= 3);
    if (kind == "d") return u_scoreboard.decoding(m_axis_tvalid);
    if (kind == "f") return m_axis_tvalid && (u_scoreboard.beat_in_job == 0);
    return 1'b1;
  endfunction

  task automatic run_timed_commands();
    foreach (commands[i]) begin
      int unsigned amount;
      byte         kind;
      longint      base;
      if ((commands[i].trigger == "pre") || (commands[i].trigger == "post")) continue;
      kind = commands[i].trigger[0];
      if ((commands[i].trigger.len() < 2) || (event_count(kind) < 0) ||
          ($sscanf(commands[i].trigger.substr(1, commands[i].trigger.len() - 1), "%d", amount) != 1)) begin
        dzg_tb_pkg::report_error({commands[i].where, ": unknown trigger ", commands[i].trigger});
        continue;
      end
      base = ((kind == "s") || (kind == "f")) ? 0 : event_count(kind);
      // a d trigger at zero still waits for a job in decoding
      if ((kind == "d") && (amount == 0)) amount = 1;
      while (!test_over && !trigger_ready(kind, base, amount)) @(posedge aclk);
      run_command(commands[i]);
    end
  endtask

  // ===========================================================================
  // Input tracking
  // ===========================================================================

  // Job index of the packet on the input, the jobs whose input is complete,
  // and per job the beats taken over the cycles in which a beat was offered
  // while a bank was free. A good header takes a bank and egress gives it
  // back, and the testbench keeps its own count of free banks. A bank given
  // back in cycle t counts from cycle t + 1, and a header taken in cycle t
  // itself still counts.
  typedef struct {
    int unsigned bg;
    int unsigned z;
    longint      offered;
    longint      accepted;
  } rate_t;

  int unsigned input_job;
  int          banks_free;
  longint      rate_offered;
  longint      rate_accepted;
  rate_t       rates[$];

  initial begin
    rate_offered  = 0;
    rate_accepted = 0;
  end

  function automatic bit job_good(input int unsigned job);
    return (job < u_scoreboard.jobs.size()) && (u_scoreboard.jobs[job].err == ERR_NONE);
  endfunction

  function automatic bit rate_measured(input int unsigned job);
    if ((hard_resets + soft_resets != 0) || (job >= job_z.size())) return 1'b0;
    return (job_z[job] >= 16) && job_good(job);
  endfunction

  always @(posedge aclk) begin
    bit bank_freed;
    bit header;
    bit header_taken;
`ifdef DZG_LDPC_GLS
    bank_freed   = 1'b0;
`else
    bank_freed   = u_dut.u_ingress.egress_ingress_bank_free;
`endif
    header       = !u_source.in_packet;
    header_taken = aresetn && s_axis_tvalid && s_axis_tready && header && job_good(u_source.packets_accepted);
    if (!aresetn || in_soft_reset) banks_free <= 2;
    else banks_free <= banks_free + int'(bank_freed) - int'(header_taken);
    if ((rate_min != 0) && header_taken && (banks_free <= 0) && !bank_freed) begin
      dzg_tb_pkg::report_error($sformatf("header of job %0d taken at cycle %0d with no bank free",
                                         u_source.packets_accepted, cycle));
    end
  end

  // The edges before the input port may first take a beat after the block
  // reset are not charged to the rate
  int unsigned reset_edges;

  always @(posedge aclk) begin
    if (!aresetn) reset_edges <= 0;
    else if (reset_edges < INPUT_FIRST_EDGE) reset_edges <= reset_edges + 1;
  end

  always @(posedge aclk) begin
    int unsigned job;
    bit          counted;
    if (aresetn && s_axis_tvalid) begin
      job     = u_source.in_packet ? input_job : u_source.packets_accepted;
      counted = (u_source.in_packet || (banks_free > 0) || s_axis_tready) && (reset_edges >= INPUT_FIRST_EDGE);
      if (s_axis_tready && s_axis_tlast) begin
        u_scoreboard.input_done(job);
        if (rate_measured(job)) begin
          rates.push_back('{job_bg[job], job_z[job], rate_offered + longint'(counted), rate_accepted + 1});
        end
        rate_offered  <= 0;
        rate_accepted <= 0;
      end else begin
        rate_offered  <= rate_offered + longint'(counted);
        rate_accepted <= rate_accepted + longint'(s_axis_tready);
      end
      if (s_axis_tready) input_job <= job;
    end
  end

  // +LOAD_GROUP=N offers the jobs N at a time, each group once every job
  // before it has sent its status beat, so that a group of two loads into
  // two free banks.
  task automatic offer_in_groups();
    int budget;
    budget = 0;
    while ((budget < int'(input_jobs)) && !test_over) begin
      budget += int'(load_group);
      u_source.packet_budget = budget;
      while ((u_scoreboard.job_index < budget) && (budget < int'(input_jobs)) && !test_over) @(posedge aclk);
    end
    u_source.packet_budget = -1;
  endtask

  // ===========================================================================
  // In-flight limits
  // ===========================================================================

  // Hold flags and counts of ctrl's issue stage, read by name. The closest
  // approach to the layer limit is the fewest cycles between a cycle with
  // the limit's number of layers in flight and a later issue of a layer's
  // last edge.
  longint      edge_holds;
  longint      layer_holds;
  int unsigned edges_peak;
  longint      layers_full_cycle;
  longint      layers_closest;

  initial begin
    edge_holds        = 0;
    layer_holds       = 0;
    edges_peak        = 0;
    layers_full_cycle = -1;
    layers_closest    = -1;
  end

  // The netlist has no unit names, so the gate-level run leaves the monitor out
`ifndef DZG_LDPC_GLS
  always @(posedge aclk) begin
    if (aresetn) begin
      if (u_dut.u_ctrl.u_issue.head_valid_q && !u_dut.u_ctrl.u_issue.head_pending_q) begin
        if (u_dut.u_ctrl.u_issue.edges_full_q) edge_holds <= edge_holds + 1;
        if (u_dut.u_ctrl.u_issue.head_edge_q.last && u_dut.u_ctrl.u_issue.layers_full_q) layer_holds <= layer_holds + 1;
      end
      if (int'(u_dut.u_ctrl.u_issue.edges_inflight_q) > edges_peak) edges_peak <= 32'(u_dut.u_ctrl.u_issue.edges_inflight_q);
      if (int'(u_dut.u_ctrl.u_issue.layers_inflight_q) == dzg_ldpc_pkg::LAYERS_INFLIGHT) layers_full_cycle <= cycle;
      if (u_dut.u_ctrl.u_issue.issue_e0 && u_dut.u_ctrl.u_issue.head_edge_q.last && (layers_full_cycle >= 0) &&
          ((layers_closest < 0) || (cycle - layers_full_cycle < layers_closest))) begin
        layers_closest <= cycle - layers_full_cycle;
      end
    end
  end
`endif

  // ===========================================================================
  // Resets and output stalls
  // ===========================================================================

  localparam longint STALL_LIMIT = 400_000;

  always @(posedge aclk) begin
    if (in_soft_reset && s_axis_tready) dzg_tb_pkg::report_error("s_axis_tready high in soft reset");
  end

  // Check that the block is in the phases asked for, and print where the
  // reset or check falls.
  function automatic void check_phase(input string what, input logic [31:0] phases, input string where);
    bit input_open;
    bit output_open;
    bit decoding;
    input_open  = u_source.in_packet;
    output_open = (u_scoreboard.beat_in_job != 0);
    decoding    = u_scoreboard.decoding(m_axis_tvalid);
    $display("TB %s at cycle %0d: input in packet %0b (job %0d), output beat %0d of job %0d, decoding %0b",
             what, cycle, input_open, input_job, u_scoreboard.beat_in_job, u_scoreboard.current_job, decoding);
    if (phases[PHASE_INPUT] && !input_open) dzg_tb_pkg::report_error({where, ": ", what, " not inside an input packet"});
    if (phases[PHASE_OUTPUT] && !output_open) dzg_tb_pkg::report_error({where, ": ", what, " not inside an output packet"});
    if (phases[PHASE_DECODING] && !decoding) dzg_tb_pkg::report_error({where, ": ", what, " not while a job decodes"});
  endfunction

  // The masters drive every port in the first cycle after a reset ends: an
  // input beat offered, the output ready, and the register port busy.
  int unsigned saved_gap;
  int unsigned saved_ready;
  int unsigned saved_delay;

  function automatic void force_ports(input string what, input string where);
    if (u_source.beats.size() == 0) dzg_tb_pkg::report_error({where, ": no input beat left to offer after the ", what});
    saved_gap            = u_source.gap_percent;
    saved_ready          = u_sink.ready_percent;
    saved_delay          = u_axil.delay_max;
    u_source.gap_percent = 0;
    u_sink.ready_percent = 100;
    u_axil.delay_max     = 0;
  endfunction

  function automatic void release_ports();
    u_source.gap_percent = saved_gap;
    u_sink.ready_percent = saved_ready;
    u_axil.delay_max     = saved_delay;
  endfunction

  function automatic void check_first_cycle(input bit write_port, input string what, input string where);
    bit input_offered;
    input_offered = s_axis_tvalid || (u_source.beats.size() == 0);
    if (!input_offered || !m_axis_tready || !s_axil_arvalid || (write_port && !(s_axil_awvalid && s_axil_wvalid))) begin
      dzg_tb_pkg::report_error({where, ": not every port was driven in the first cycle after the ", what});
    end
  endfunction

  task automatic check_first_transfers(input bit register_port, input string what, input string where);
    bit register_ready;
    bit register_taken;
    for (int edge_index = 1; edge_index <= INPUT_FIRST_EDGE; edge_index++) begin
      @(negedge aclk);
      register_ready = s_axil_awready || s_axil_wready || s_axil_arready;
      register_taken = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
                       && s_axil_arvalid && s_axil_arready;
      if (register_port && (edge_index < REG_FIRST_EDGE) && register_ready) begin
        dzg_tb_pkg::report_error($sformatf("%s: register port ready for edge %0d after the %s",
                                           where, edge_index, what));
      end
      if (register_port && (edge_index == REG_FIRST_EDGE) && !register_taken) begin
        dzg_tb_pkg::report_error($sformatf("%s: register port did not take its first transfers at edge %0d after the %s",
                                           where, edge_index, what));
      end
      if ((edge_index < INPUT_FIRST_EDGE) && s_axis_tready) begin
        dzg_tb_pkg::report_error($sformatf("%s: s_axis_tready high for edge %0d after the %s",
                                           where, edge_index, what));
      end
      if ((edge_index == INPUT_FIRST_EDGE) && !(s_axis_tvalid && s_axis_tready)) begin
        dzg_tb_pkg::report_error($sformatf("%s: input beat not taken at edge %0d after the %s",
                                           where, edge_index, what));
      end
    end
    $display("TB %s at cycle %0d: first transfers checked", what, cycle);
  endtask

  task automatic check_first_answers(input logic [1:0] bresp, input logic [31:0] rdata, input logic [1:0] rresp,
                                     input string what, input string where);
    register_checks += 2;
    if (bresp !== RESP_OKAY) begin
      dzg_tb_pkg::report_error($sformatf("%s: first write after the %s answered %0d", where, what, bresp));
    end
    if ((rresp !== RESP_OKAY) || (rdata !== ID_VALUE)) begin
      dzg_tb_pkg::report_error($sformatf("%s: first read after the %s gave %08h response %0d", where, what, rdata,
                                         rresp));
    end
  endtask

  task automatic hard_reset(input int unsigned low_cycles, input logic [31:0] phases, input string where);
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic [1:0]  bresp;

    @(negedge aclk);
    check_phase("hard reset", phases, where);
    aresetn = 1'b0;
    hard_resets++;
    u_scoreboard.hard_reset(u_source.packets_accepted);
    jobs_in_base = 0;
    repeat (low_cycles) @(negedge aclk);

    force_ports("hard reset", where);
    aresetn = 1'b1;
    @(posedge aclk);
    fork
      u_axil.write(REG_ERR_STATUS, 32'h0, 4'hF, bresp);
      u_axil.read(REG_ID, rdata, rresp);
      begin
        @(negedge aclk);
        check_first_cycle(1'b1, "hard reset", where);
      end
      check_first_transfers(1'b1, "hard reset", where);
    join
    release_ports();
    check_first_answers(bresp, rdata, rresp, "hard reset", where);
  endtask

  // The output is frozen around the write so that the beat on the bus when
  // the soft reset takes hold is known.
  task automatic soft_reset_begin(input logic [31:0] phases, input string where);
    logic [1:0] resp;
    if (in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset already in force"});
    u_sink.hold = 1'b1;
    @(posedge aclk);
    @(negedge aclk);
    check_phase("soft reset", phases, where);
    u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    soft_resets++;
    u_scoreboard.soft_reset_begin(m_axis_tvalid);
    u_sink.hold = 1'b0;
    @(negedge aclk);
    in_soft_reset = 1'b1;
    check_read(REG_STATUS, 32'(1 << STATUS_IN_RESET), 32'(1 << STATUS_IN_RESET), RESP_OKAY, 1'b0, where);
    check_read(REG_CTRL, 32'h1, '1, RESP_OKAY, 1'b0, where);
  endtask

  // The read is issued in the cycle after the release write is taken, and
  // the next write follows the release's response.
  task automatic soft_reset_end(input string where);
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic [1:0]  bresp;
    logic [1:0]  resp;
    if (!in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset not in force"});
    output_at_rest(where);
    @(negedge aclk);
    u_scoreboard.soft_reset_end(u_source.packets_accepted);
    check_job_counts(where);
    @(negedge aclk);
    force_ports("soft reset", where);
    @(posedge aclk);
    in_soft_reset = 1'b0;
    fork
      begin
        u_axil.write(REG_CTRL, 32'h0, 4'hF, resp);
        u_axil.write(REG_ERR_STATUS, 32'h0, 4'hF, bresp);
      end
      begin
        bit address_taken;
        bit data_taken;
        address_taken = 1'b0;
        data_taken    = 1'b0;
        while (!(address_taken && data_taken)) begin
          @(posedge aclk);
          address_taken |= s_axil_awvalid && s_axil_awready;
          data_taken    |= s_axil_wvalid && s_axil_wready;
        end
        fork
          u_axil.read(REG_ID, rdata, rresp);
          check_first_transfers(1'b0, "soft reset", where);
          begin
            @(negedge aclk);
            check_first_cycle(1'b0, "soft reset", where);
          end
        join
      end
    join
    release_ports();
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset release answered %0d", where, resp));
    check_first_answers(bresp, rdata, rresp, "soft reset", where);
  endtask

  // ===========================================================================
  // Soft resets under flowing output and around a header
  // ===========================================================================

  localparam longint REST_LIMIT      = 5000;
  localparam longint FALL_LIMIT      = 64;
  localparam longint FALL_AFTER_MAX  = 3;
  localparam int     HEADER_HOLD_MIN = 4;

  longint      bvalid_rise_edge;
  longint      header_edge;
  bit          bvalid_seen;
  bit          status_taken[64];
  bit          status_shown[64];
  int unsigned header_edge_hits;
  int unsigned status_edge_hits;

  initial begin
    bvalid_rise_edge = -1;
    header_edge      = -1;
  end

  // Edge after which bvalid is high, the edge of the latest header, and per
  // edge whether a status beat was taken at it or valid after it.
  always @(posedge aclk) begin
    if (s_axil_bvalid && !bvalid_seen) bvalid_rise_edge <= cycle - 1;
    bvalid_seen <= s_axil_bvalid;
    if (aresetn && s_axis_tvalid && s_axis_tready && !u_source.in_packet) header_edge <= cycle;
    status_taken[6'(cycle)]     <= aresetn && m_axis_tvalid && m_axis_tready && m_axis_tlast;
    status_shown[6'(cycle - 1)] <= aresetn && m_axis_tvalid && m_axis_tlast;
  end

  // Wait until the packet on the output is closed and the bus is empty, so
  // that every job taken is either sent or dropped.
  task automatic output_at_rest(input string where);
    int unsigned quiet;
    longint      start;
    quiet = 0;
    start = cycle;
    while ((quiet < 4) && (cycle - start < REST_LIMIT) && !test_over) begin
      @(posedge aclk);
      quiet = (m_axis_tvalid || (u_scoreboard.beat_in_job != 0)) ? 0 : quiet + 1;
    end
    if (quiet < 4) begin
      dzg_tb_pkg::report_error($sformatf("%s: output not at rest within %0d cycles of the soft reset, beat %0d of job %0d",
                                         where, REST_LIMIT, u_scoreboard.beat_in_job, u_scoreboard.current_job));
    end
  endtask

  // With the block at rest in soft reset: every header taken is in JOBS_IN,
  // every job without a status beat of its own in JOBS_ABORTED, and a job
  // closed by an aborted status beat is in both JOBS_OUT and JOBS_ABORTED.
  task automatic check_job_counts(input string where);
    logic [31:0] jobs_in;
    logic [31:0] jobs_out;
    logic [31:0] jobs_aborted;
    logic [1:0]  resp;
    u_axil.read(REG_JOBS_IN, jobs_in, resp);
    u_axil.read(REG_JOBS_OUT, jobs_out, resp);
    u_axil.read(REG_JOBS_ABORTED, jobs_aborted, resp);
    register_checks += 4;
    $display("TB job counts at cycle %0d: JOBS_IN %0d, JOBS_OUT %0d, JOBS_ABORTED %0d; expected %0d, %0d, %0d with %0d aborted status beats",
             cycle, jobs_in, jobs_out, jobs_aborted, u_source.headers - jobs_in_base, u_scoreboard.status_beats,
             u_scoreboard.aborted_jobs, u_scoreboard.aborted_beats);
    if ((jobs_in !== 32'(u_source.headers - jobs_in_base)) || (jobs_out !== 32'(u_scoreboard.status_beats)) ||
        (jobs_aborted !== 32'(u_scoreboard.aborted_jobs))) begin
      dzg_tb_pkg::report_error($sformatf("%s: JOBS_IN %0d, JOBS_OUT %0d, JOBS_ABORTED %0d at rest in soft reset, expected %0d, %0d, %0d",
                                         where, jobs_in, jobs_out, jobs_aborted, u_source.headers - jobs_in_base,
                                         u_scoreboard.status_beats, u_scoreboard.aborted_jobs));
    end
    if (jobs_out + jobs_aborted !== jobs_in + 32'(u_scoreboard.aborted_beats)) begin
      dzg_tb_pkg::report_error($sformatf("%s: JOBS_OUT %0d + JOBS_ABORTED %0d is not JOBS_IN %0d + %0d aborted status beats",
                                         where, jobs_out, jobs_aborted, jobs_in, u_scoreboard.aborted_beats));
    end
  endtask

  // The write goes out wait cycles after the trigger, with address and data
  // together, and the output keeps its ready pattern. The scoreboard takes
  // the beat on the bus in the cycle after the datapath reset falls, which
  // must be within FALL_AFTER_MAX cycles of the rise of bvalid.
  task automatic soft_reset_flowing(input int unsigned wait_cycles, input logic [31:0] phases, input string where);
    logic [1:0]  resp;
    int unsigned falls;
    int unsigned delay;
    longint      start;
    longint      after;
    longint      commit;
    if (in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset already in force"});
`ifndef DZG_LDPC_GLS
    falls            = u_dut.u_soft_reset_monitor.falls;
    delay            = u_axil.delay_max;
    u_axil.delay_max = 0;
    check_phase("soft reset", phases, where);
    repeat (wait_cycles) @(posedge aclk);
    fork
      u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
      begin
        start = cycle;
        while ((u_dut.u_soft_reset_monitor.falls == falls) && (cycle - start < FALL_LIMIT)) @(negedge aclk);
        u_scoreboard.soft_reset_begin(m_axis_tvalid);
      end
    join
    u_axil.delay_max = delay;
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    commit = bvalid_rise_edge;
    after  = u_dut.u_soft_reset_monitor.fall_edge - commit;
    if (u_dut.u_soft_reset_monitor.falls == falls) begin
      dzg_tb_pkg::report_error($sformatf("%s: datapath reset did not fall within %0d cycles of the soft reset write",
                                         where, FALL_LIMIT));
    end else if ((after < 0) || (after > FALL_AFTER_MAX)) begin
      dzg_tb_pkg::report_error($sformatf("%s: datapath reset fell at edge %0d, %0d edges from the rise of bvalid at edge %0d",
                                         where, u_dut.u_soft_reset_monitor.fall_edge, after, commit));
    end

    // a status beat taken at the edge after which bvalid is high, and another
    // one loaded at that edge
    if (status_taken[6'(commit)] && status_shown[6'(commit)]) begin
      status_edge_hits++;
      $display("TB soft reset at cycle %0d: status beat taken and the next one loaded at edge %0d, where bvalid rose",
               cycle, commit);
    end
`else
    dzg_tb_pkg::report_error({where, ": no datapath reset net in the netlist for a flowing soft reset"});
`endif
    soft_resets++;
    in_soft_reset = 1'b1;
    check_read(REG_STATUS, 32'(1 << STATUS_IN_RESET), 32'(1 << STATUS_IN_RESET), RESP_OKAY, 1'b0, where);
    check_read(REG_CTRL, 32'h1, '1, RESP_OKAY, 1'b0, where);
  endtask

  // With the block idle, one header is offered offset cycles after the CTRL
  // write (before it when negative), and the soft reset is held for hold
  // cycles. A header taken at the edge after which bvalid is high was taken
  // before the write took effect. The next job is let in before the release,
  // so that the input is offered in its first cycle.
  task automatic soft_reset_header(input int unsigned hold, input int offset, input string where);
    logic [1:0]  resp;
    int unsigned delay;
    int          budget;
    longint      start;
    if (in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset already in force"});
    start = cycle;
    while (!test_over && (cycle - start < REST_LIMIT) &&
           ((u_scoreboard.current_job < u_source.packets_started) || u_source.in_packet || s_axis_tvalid ||
            m_axis_tvalid)) begin
      @(posedge aclk);
    end
    if (u_scoreboard.current_job < u_source.packets_started) begin
      dzg_tb_pkg::report_error($sformatf("%s: block not idle within %0d cycles", where, REST_LIMIT));
    end
    budget                 = int'(u_source.packets_started) + 1;
    u_source.packet_budget = budget - 1;
    delay                  = u_axil.delay_max;
    u_axil.delay_max       = 0;
    @(negedge aclk);
    fork
      begin
        repeat ((offset > 0) ? offset : 0) @(negedge aclk);
        u_source.packet_budget = budget;
      end
      begin
        repeat ((offset < 0) ? -offset : 0) @(negedge aclk);
        u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
      end
    join
    u_axil.delay_max = delay;
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    if (header_edge == bvalid_rise_edge) header_edge_hits++;
    $display("TB header offset %0d: latest header taken at edge %0d, bvalid rose at edge %0d", offset,
             header_edge, bvalid_rise_edge);
    soft_resets++;
    u_scoreboard.soft_reset_begin(m_axis_tvalid);
    in_soft_reset = 1'b1;
    check_read(REG_STATUS, 32'(1 << STATUS_IN_RESET), 32'(1 << STATUS_IN_RESET), RESP_OKAY, 1'b0, where);
    check_read(REG_CTRL, 32'h1, '1, RESP_OKAY, 1'b0, where);
    repeat ((hold > HEADER_HOLD_MIN) ? hold : HEADER_HOLD_MIN) @(posedge aclk);
    if (!u_source.in_packet && !s_axis_tvalid) u_source.packet_budget = budget + 1;
    soft_reset_end(where);
  endtask

  // Hold the output until the input has been refused for the given number of
  // cycles in a row, then release it.
  task automatic output_stall_until_backpressure(input int unsigned refused_cycles, input string where);
    int unsigned run;
    longint      start;
    u_sink.hold = 1'b1;
    start       = cycle;
    run         = 0;
    while ((run < refused_cycles) && (cycle - start < STALL_LIMIT) && !test_over) begin
      @(posedge aclk);
      run = (s_axis_tvalid && !s_axis_tready) ? run + 1 : 0;
    end
    u_sink.hold = 1'b0;
    if (run < refused_cycles) begin
      dzg_tb_pkg::report_error($sformatf("%s: input not refused for %0d cycles within %0d cycles of output stall",
                                         where, refused_cycles, STALL_LIMIT));
    end else begin
      $display("TB output held %0d cycles until the input was refused for %0d cycles, %0d jobs out, %0d input beats queued",
               cycle - start, refused_cycles, u_scoreboard.job_index, u_source.beats.size());
    end
  endtask

  // ===========================================================================
  // Register port with overlapping requests
  // ===========================================================================

  // Model of the registers the test touches. A write takes effect in the
  // cycle its bvalid rises, and a read returns the state of the cycle its
  // address is taken in, the write counting first when both fall together.
  // CTRL.soft_reset is the only bit that reads back, and with the block
  // idle its reset has nothing to act on.
  localparam logic [31:0] OVERLAP_CTRL_BITS  = 32'h0000_0001;
  localparam logic [31:0] OVERLAP_ERR_BITS   = 32'h0000_0FFE;
  localparam longint      OVERLAP_WAIT_LIMIT = 5000;
  localparam int          OVERLAP_BATCHES    = 80;
  localparam int          OVERLAP_SPAN       = 2;

  logic [31:0] overlap_ctrl;
  logic [31:0] overlap_err;
  int unsigned overlap_writes_checked;
  int unsigned overlap_reads_checked;
  int unsigned overlap_ctrl_offsets[int];
  int unsigned overlap_err_offsets[int];

  function automatic logic [1:0] overlap_resp(input logic [11:0] addr);
    return (addr[11:2] <= REG_CRC_FAILS[11:2]) ? RESP_OKAY : RESP_SLVERR;
  endfunction

  // the testbench's own tallies follow W1C and clear_counters as well
  function automatic void overlap_model_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] lanes;
    lanes = strobe_mask(strb);
    case (addr[11:2])
      REG_CTRL[11:2]:       overlap_ctrl = ((overlap_ctrl & ~lanes) | (data & lanes)) & OVERLAP_CTRL_BITS;
      REG_ERR_STATUS[11:2]: overlap_err  = overlap_err & ~(data & lanes);
      default: ;
    endcase
    if (overlap_resp(addr) == RESP_OKAY) track_write(addr, data, strb);
  endfunction

  // only ID, CTRL, ERR_STATUS and unmapped offsets are used
  function automatic logic [31:0] overlap_model_read(input logic [11:0] addr);
    case (addr[11:2])
      REG_ID[11:2]:         return ID_VALUE;
      REG_CTRL[11:2]:       return overlap_ctrl;
      REG_ERR_STATUS[11:2]: return overlap_err;
      default:              return '0;
    endcase
  endfunction

  function automatic logic [11:0] overlap_random_addr();
    logic [11:0] word;
    case ($urandom_range(4))
      0, 1:    word = REG_CTRL;
      2:       word = REG_ERR_STATUS;
      3:       word = REG_ID;
      default: word = REG_CRC_FAILS + 12'(4 * $urandom_range(1, 1011));
    endcase
    return word | 12'($urandom_range(3));
  endfunction

  // random reserved bits, and soft_reset the opposite of its last value
  function automatic logic [31:0] overlap_flip(input logic previous);
    logic [31:0] value;
    value    = $urandom();
    value[0] = !previous;
    return value;
  endfunction

  // Every write is answered once with its response, and every read matches
  // the model in cycle order.
  task automatic overlap_check(input string where);
    bit          complete;
    int unsigned next_write;
    u_axil.overlap_wait(OVERLAP_WAIT_LIMIT, complete);
    if (!complete) begin
      finish_test($sformatf("%s: %0d of %0d writes and %0d of %0d reads answered within %0d cycles", where,
                            u_axil.b_seen.size(), u_axil.writes_posted, u_axil.r_seen.size(), u_axil.reads_posted,
                            OVERLAP_WAIT_LIMIT));
      return;
    end
    repeat (8) @(posedge aclk);
    u_axil.check_response_counts(where);
    u_axil.check_write_order(overlap_writes_checked, where);

    for (int k = overlap_writes_checked; k < u_axil.write_addr.size(); k++) begin
      register_checks++;
      if (u_axil.b_seen[k].resp !== overlap_resp(u_axil.write_addr[k])) begin
        dzg_tb_pkg::report_error($sformatf("%s: write %0d to %03h answered %0d, expected %0d", where, k,
                                           u_axil.write_addr[k], u_axil.b_seen[k].resp, overlap_resp(u_axil.write_addr[k])));
      end
    end

    next_write = overlap_writes_checked;
    for (int j = overlap_reads_checked; j < u_axil.read_addr.size(); j++) begin
      logic [31:0] expected;
      while ((next_write < u_axil.write_addr.size()) && (u_axil.b_seen[next_write].first_valid <= u_axil.ar_taken[j])) begin
        overlap_model_write(u_axil.write_addr[next_write], u_axil.write_data[next_write], u_axil.write_strb[next_write]);
        next_write++;
      end
      expected = overlap_model_read(u_axil.read_addr[j]);
      register_checks++;
      if ((u_axil.r_seen[j].data !== expected) || (u_axil.r_seen[j].resp !== overlap_resp(u_axil.read_addr[j]))) begin
        dzg_tb_pkg::report_error($sformatf("%s: read %0d of %03h taken in cycle %0d gave %08h response %0d, expected %08h response %0d after %0d writes",
                                           where, j, u_axil.read_addr[j], u_axil.ar_taken[j], u_axil.r_seen[j].data,
                                           u_axil.r_seen[j].resp, expected, overlap_resp(u_axil.read_addr[j]), next_write));
      end
    end
    while (next_write < u_axil.write_addr.size()) begin
      overlap_model_write(u_axil.write_addr[next_write], u_axil.write_data[next_write], u_axil.write_strb[next_write]);
      next_write++;
    end
    overlap_writes_checked = u_axil.write_addr.size();
    overlap_reads_checked  = u_axil.read_addr.size();
  endtask

  // One write and one read of a register, the read's address taken shift
  // cycles after the write's address and data (before them when negative).
  task automatic overlap_read_around(input logic [11:0] addr, input logic [31:0] data, input int shift,
                                     input string where);
    int unsigned write;
    int unsigned read;
    int          offset;
    write = u_axil.write_addr.size();
    read  = u_axil.read_addr.size();
    if (shift < 0) begin
      u_axil.post_write(addr, data, 4'hF, -shift, -shift);
      u_axil.post_read(addr, 0);
    end else begin
      u_axil.post_write(addr, data, 4'hF, 0, 0);
      u_axil.post_read(addr, shift);
    end
    overlap_check(where);
    if (test_over) return;
    offset = int'(u_axil.ar_taken[read] - u_axil.b_seen[write].first_valid);
    if (addr[11:2] == REG_ERR_STATUS[11:2]) overlap_err_offsets[offset]++;
    else overlap_ctrl_offsets[offset]++;
  endtask

  task automatic axil_overlap(input string where);
    int unsigned addr_delays[7] = '{0, 0, 0, 4, 8, 1, 0};
    int unsigned data_delays[7] = '{0, 4, 8, 0, 0, 0, 1};
    logic [31:0] bits;
    int          shift;

    overlap_ctrl           = '0;
    overlap_err            = u_scoreboard.err_bits;
    overlap_writes_checked = 0;
    overlap_reads_checked  = 0;
    overlap_ctrl_offsets.delete();
    overlap_err_offsets.delete();
    if ((overlap_err & OVERLAP_ERR_BITS) == '0) dzg_tb_pkg::report_error({where, ": no ERR_STATUS bit set to clear"});
    u_axil.overlap_start();

    // values at the start
    u_axil.post_read(REG_CTRL, 0);
    u_axil.post_read(REG_ERR_STATUS, 0);
    overlap_check({where, ", start"});

    // address and data apart, in either order, and together
    foreach (addr_delays[i]) begin
      int unsigned write;
      longint      lead;
      write = u_axil.write_addr.size();
      u_axil.post_write(REG_CTRL, overlap_flip(overlap_ctrl[0]), 4'hF, addr_delays[i], data_delays[i]);
      u_axil.post_read(REG_CTRL, addr_delays[i] + data_delays[i] + 6);
      overlap_check($sformatf("%s, address %0d and data %0d cycles late", where, addr_delays[i], data_delays[i]));
      if (test_over) return;
      lead = u_axil.w_taken[write] - u_axil.aw_taken[write];
      if (((addr_delays[i] < data_delays[i]) && (lead <= 0)) || ((addr_delays[i] > data_delays[i]) && (lead >= 0)) ||
          ((addr_delays[i] == data_delays[i]) && (lead != 0))) begin
        dzg_tb_pkg::report_error($sformatf("%s: address %0d and data %0d cycles late taken in cycles %0d and %0d",
                                           where, addr_delays[i], data_delays[i], u_axil.aw_taken[write],
                                           u_axil.w_taken[write]));
      end
    end

    // writes offered while the first response is held, the second one's
    // data or address coming only after the release in rounds 1 and 2
    for (int round = 0; round < 3; round++) begin
      int unsigned write;
      write = u_axil.write_addr.size();
      u_axil.b_hold = 1'b1;
      u_axil.post_write(REG_CTRL, overlap_flip(overlap_ctrl[0]), 4'hF, 0, 0);
      u_axil.post_write(REG_CTRL, overlap_flip(!overlap_ctrl[0]), 4'hF, (round == 2) ? 30 : 0, (round == 1) ? 30 : 0);
      u_axil.post_write(REG_CTRL, overlap_flip(overlap_ctrl[0]), 4'hF, 0, 0);
      u_axil.post_read(REG_CTRL, 8);
      u_axil.post_read(REG_ERR_STATUS, 0);
      repeat (24) @(posedge aclk);
      if ((u_axil.aw_taken.size() != write + 1) || (u_axil.w_taken.size() != write + 1) || !s_axil_bvalid ||
          (s_axil_awvalid != (round != 2)) || (s_axil_wvalid != (round != 1))) begin
        dzg_tb_pkg::report_error($sformatf("%s: with the response of write %0d held, %0d addresses and %0d data taken, bvalid %0b, next write offered %0b%0b",
                                           where, write, u_axil.aw_taken.size() - write, u_axil.w_taken.size() - write,
                                           s_axil_bvalid, s_axil_awvalid, s_axil_wvalid));
      end
      u_axil.b_hold = 1'b0;
      u_axil.post_read(REG_CTRL, 0);
      u_axil.post_read(REG_CTRL, 4);
      overlap_check($sformatf("%s, response held, round %0d", where, round));
      if (test_over) return;
      u_axil.post_read(REG_CTRL, 0);
      overlap_check($sformatf("%s, after the held writes, round %0d", where, round));
      if (test_over) return;
    end

    // a read and a write of CTRL in the same cycle
    for (int round = 0; round < 4; round++) begin
      int unsigned write;
      int unsigned read;
      write = u_axil.write_addr.size();
      read  = u_axil.read_addr.size();
      u_axil.post_write(REG_CTRL, overlap_flip(overlap_ctrl[0]), 4'hF, round / 2, round / 2);
      u_axil.post_read(REG_CTRL, round / 2);
      overlap_check($sformatf("%s, read and write together, round %0d", where, round));
      if (test_over) return;
      if ((u_axil.ar_taken[read] != u_axil.aw_taken[write]) || (u_axil.ar_taken[read] != u_axil.w_taken[write])) begin
        dzg_tb_pkg::report_error($sformatf("%s: read and write offered together taken in cycles %0d, %0d and %0d",
                                           where, u_axil.ar_taken[read], u_axil.aw_taken[write], u_axil.w_taken[write]));
      end
    end

    // reads around the rise of bvalid, on CTRL and on ERR_STATUS
    for (shift = -8; shift <= 8; shift++) begin
      overlap_read_around(REG_CTRL, overlap_flip(overlap_ctrl[0]), shift,
                          $sformatf("%s, read %0d cycles after the write", where, shift));
      if (test_over) return;
    end
    shift = -4;
    bits  = overlap_err & OVERLAP_ERR_BITS;
    for (int bit_index = 1; bit_index < 12; bit_index++) begin
      if (!bits[bit_index]) continue;
      overlap_read_around(REG_ERR_STATUS, 32'h1 << bit_index, shift,
                          $sformatf("%s, ERR_STATUS bit %0d cleared %0d cycles around a read", where, bit_index, shift));
      if (test_over) return;
      shift++;
    end
    for (int offset = -OVERLAP_SPAN; offset <= OVERLAP_SPAN; offset++) begin
      if (!overlap_ctrl_offsets.exists(offset) || !overlap_err_offsets.exists(offset)) begin
        dzg_tb_pkg::report_error($sformatf("%s: no read taken %0d cycles from the rise of bvalid on both registers",
                                           where, offset));
      end
    end

    // random mixes with random ready on B and R
    for (int batch = 0; batch < OVERLAP_BATCHES; batch++) begin
      int unsigned percents[4] = '{100, 60, 30, 10};
      bit          hold;
      u_axil.b_ready_percent = percents[$urandom_range(3)];
      u_axil.r_ready_percent = percents[$urandom_range(3)];
      hold                   = ($urandom_range(3) == 0);
      u_axil.b_hold          = hold;
      repeat ($urandom_range(1, 12)) begin
        if ($urandom_range(1)) begin
          u_axil.post_write(overlap_random_addr(), $urandom(), 4'($urandom()), $urandom_range(4), $urandom_range(4));
        end else begin
          u_axil.post_read(overlap_random_addr(), $urandom_range(4));
        end
        repeat ($urandom_range(2)) @(posedge aclk);
      end
      if (hold) begin
        repeat ($urandom_range(4, 30)) @(posedge aclk);
        u_axil.b_hold = 1'b0;
      end
      overlap_check($sformatf("%s, random batch %0d", where, batch));
      if (test_over) return;
    end

    u_axil.b_ready_percent = 100;
    u_axil.r_ready_percent = 100;
    u_axil.overlap_stop();

    // waiting mode again, leaving soft reset
    check_read(REG_CTRL, overlap_ctrl, '1, RESP_OKAY, 1'b0, {where, ", CTRL in waiting mode"});
    check_read(REG_ERR_STATUS, overlap_err, '1, RESP_OKAY, 1'b0, {where, ", ERR_STATUS in waiting mode"});
    check_write(REG_CTRL, 32'h0, 4'hF, RESP_OKAY, where);
    check_read(REG_CTRL, 32'h0, '1, RESP_OKAY, 1'b0, {where, ", CTRL after the release"});
    begin
      int ctrl_low;
      int ctrl_high;
      int err_low;
      int err_high;
      ctrl_low  = 0;
      ctrl_high = 0;
      err_low   = 0;
      err_high  = 0;
      foreach (overlap_ctrl_offsets[offset]) begin
        if (offset < ctrl_low) ctrl_low = offset;
        if (offset > ctrl_high) ctrl_high = offset;
      end
      foreach (overlap_err_offsets[offset]) begin
        if (offset < err_low) err_low = offset;
        if (offset > err_high) err_high = offset;
      end
      $display("TB overlap: %0d writes, %0d reads, reads from %0d to %0d cycles after bvalid rose on CTRL and from %0d to %0d on ERR_STATUS",
               u_axil.write_addr.size(), u_axil.read_addr.size(), ctrl_low, ctrl_high, err_low, err_high);
    end
  endtask

  // ===========================================================================
  // Final register checks
  // ===========================================================================

  task automatic final_register_checks();
    string where;
    where = "final registers";
    check_read(REG_STATUS, 32'h0, 32'hF, RESP_OKAY, 1'b1, {where, ", STATUS"});
    check_read(REG_ID, ID_VALUE, '1, RESP_OKAY, 1'b0, {where, ", ID"});
    check_read(REG_VERSION, VERSION_VALUE, '1, RESP_OKAY, 1'b0, {where, ", VERSION"});
    check_read(REG_CONFIG, 32'(z_max), '1, RESP_OKAY, 1'b0, {where, ", CONFIG"});
    check_read(REG_CTRL, 32'h0, '1, RESP_OKAY, 1'b0, {where, ", CTRL"});
    check_read(REG_JOBS_IN, 32'(u_source.headers - jobs_in_base), '1, RESP_OKAY, 1'b0, {where, ", JOBS_IN"});
    check_read(REG_JOBS_OUT, 32'(u_scoreboard.status_beats), '1, RESP_OKAY, 1'b0, {where, ", JOBS_OUT"});
    check_read(REG_JOBS_ERR, 32'(u_scoreboard.rejected_jobs), '1, RESP_OKAY, 1'b0, {where, ", JOBS_ERR"});
    check_read(REG_JOBS_ABORTED, 32'(u_scoreboard.aborted_jobs), '1, RESP_OKAY, 1'b0, {where, ", JOBS_ABORTED"});
    check_read(REG_ITERATIONS, 32'(u_scoreboard.iteration_sum), '1, RESP_OKAY, 1'b0, {where, ", ITERATIONS"});
    check_read(REG_NOT_CONVERGED, 32'(u_scoreboard.not_converged), '1, RESP_OKAY, 1'b0, {where, ", NOT_CONVERGED"});
    check_read(REG_CRC_FAILS, 32'(u_scoreboard.crc_fail_jobs), '1, RESP_OKAY, 1'b0, {where, ", CRC_FAILS"});
    check_read(REG_ERR_STATUS, u_scoreboard.err_bits, '1, RESP_OKAY, 1'b0, {where, ", ERR_STATUS"});
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string problem;
    read_settings();
    u_source.gap_percent = gap_percent;
    u_sink.ready_percent = ready_percent;

    problem = load_input({vector_dir, "/inputs.txt"});
    if (problem == "") problem = load_expected({vector_dir, "/expected.txt"});
    if (problem == "") problem = load_jobs({vector_dir, "/jobs.txt"});
    if (problem == "") problem = u_scoreboard.check_vectors();
    if ((problem == "") && (input_jobs != u_scoreboard.job_count)) begin
      problem = $sformatf("inputs.txt holds %0d jobs but expected.txt %0d", input_jobs, u_scoreboard.job_count);
    end
    if (problem == "") problem = load_commands({vector_dir, "/commands.txt"});
    if (problem == "") problem = load_reset_plan();
    if ((problem == "") && (rate_min != 0) && (gap_percent != 0)) problem = "+RATE_MIN needs +GAP=0";
    if (problem != "") finish_test(problem);
`ifndef DZG_LDPC_GLS
    u_dut.u_soft_reset_monitor.check_isolation = isolation;
`endif

    // reset
    #1ns;
    aresetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (4) @(posedge aclk);

    // traffic
    run_commands_with("pre");
    if (load_group != 0) begin
      fork
        offer_in_groups();
      join_none
    end
    u_source.enable = 1'b1;
    run_timed_commands();
    while (!(u_scoreboard.done() && u_source.idle()) && !test_over) @(posedge aclk);
    if (regs_required) final_register_checks();
    run_commands_with("post");
    repeat (DRAIN_CYCLES) @(posedge aclk);

    // summary
    $display("TB %0d input beats sent, %0d of %0d output beats received, %0d mismatches, %0d register checks, %0d cycles",
             u_source.sent, u_scoreboard.received, u_scoreboard.expected_total, u_scoreboard.mismatches,
             register_checks, cycle);
    $display("TB jobs: %0d output, %0d aborted, %0d dropped, %0d lost; %0d hard resets, %0d soft resets",
             u_scoreboard.total_output, u_scoreboard.total_aborted, u_scoreboard.total_dropped,
             u_scoreboard.total_lost, hard_resets, soft_resets);
    if (in_soft_reset) finish_test("soft reset still in force at the end");
    if (header_edge_hits < header_edge_min) begin
      finish_test($sformatf("%0d headers taken at the edge where bvalid of the soft reset write rose, %0d asked for",
                            header_edge_hits, header_edge_min));
    end
    if (status_edge_hits < status_edge_min) begin
      finish_test($sformatf("%0d soft resets with a status beat taken and the next loaded where bvalid rose, %0d asked for",
                            status_edge_hits, status_edge_min));
    end
`ifndef DZG_LDPC_GLS
    if (isolation) begin
      $display("TB isolation: %0d datapath reset falls checked over %0d soft resets",
               u_dut.u_soft_reset_monitor.falls_checked, soft_resets);
      if ((soft_resets == 0) || (u_dut.u_soft_reset_monitor.falls_checked != soft_resets)) begin
        finish_test($sformatf("%0d datapath reset falls checked for %0d soft resets",
                              u_dut.u_soft_reset_monitor.falls_checked, soft_resets));
      end
    end
`else
    if (isolation) finish_test("no datapath reset net in the netlist for the isolation checks");
`endif
`ifndef DZG_LDPC_GLS
    $display("INFLIGHT edges peak %0d of %0d, held %0d cycles; layers held %0d cycles, closest approach %s",
             edges_peak, dzg_ldpc_pkg::EDGES_INFLIGHT, edge_holds, layer_holds,
             (layers_closest < 0) ? "none" : $sformatf("%0d cycles", layers_closest));
`endif

    // per job, then the lowest of each graph
    if (rate_min != 0) begin
      real   lowest[2];
      int    sizes[2];
      string missed;
      lowest = '{1.0, 1.0};
      sizes  = '{0, 0};
      missed = "";
      foreach (rates[i]) begin
        real rate;
        rate = real'(rates[i].accepted) / real'(rates[i].offered);
        $display("INPUT RATE base graph %0d Z %3d: %6.1f per mille, %0d beats in %0d cycles with a bank free",
                 rates[i].bg, rates[i].z, 1000.0 * rate, rates[i].accepted, rates[i].offered);
        if (rate < lowest[rates[i].bg-1]) lowest[rates[i].bg-1] = rate;
        sizes[rates[i].bg-1]++;
        if (1000.0 * rate < real'(rate_min)) missed = {missed, $sformatf(" BG%0d Z %0d", rates[i].bg, rates[i].z)};
      end
      for (int graph = 0; graph < 2; graph++) begin
        if (sizes[graph] != 0) begin
          $display("INPUT RATE base graph %0d lowest %0.1f per mille over %0d jobs (minimum %0d)", graph + 1,
                   1000.0 * lowest[graph], sizes[graph], rate_min);
        end
      end
      if (rates.size() == 0) begin
        finish_test("input rate not measured, no decoded job with Z of 16 or more");
      end else if (missed != "") begin
        finish_test({"input rate below the minimum at", missed});
      end
    end

    if (interval_limit != 0) begin
      real    mean;
      longint worst;
      mean  = u_scoreboard.interval_mean(interval_warmup);
      worst = u_scoreboard.interval_max(interval_warmup);
      $display("THROUGHPUT status beat interval mean %0.1f cycles, longest %0d, over %0d intervals after %0d jobs (limit %0d)",
               mean, worst, u_scoreboard.interval_count(interval_warmup), interval_warmup, interval_limit);
      if (u_scoreboard.interval_count(interval_warmup) == 0) begin
        finish_test("too few status beats to measure the interval");
      end else if (worst > longint'(interval_limit)) begin
        finish_test($sformatf("status beat interval %0d cycles above %0d", worst, interval_limit));
      end
    end

    // consecutive jobs with one tag form a pair, the second one's interval is
    // the steady-state time of a block
    if (sweep) begin
      int unsigned pairs;
      pairs = 0;
      for (int job = 1; job < u_scoreboard.status_cycles.size(); job++) begin
        status_t earlier;
        status_t first;
        status_t second;
        longint  block;
        earlier = u_scoreboard.status_of((job > 1) ? job - 2 : 0);
        first   = u_scoreboard.status_of(job - 1);
        second  = u_scoreboard.status_of(job);
        if ((first.tag != second.tag) || ((job > 1) && (earlier.tag == first.tag))) begin
          continue;
        end
        block = u_scoreboard.status_cycles[job] - u_scoreboard.status_cycles[job-1];
        $display("SWEEP base graph %0d M %2d: %5d cycles per block of %0d iterations, %6.1f per iteration",
                 second.tag[15:8], second.tag[7:0], block, second.iterations,
                 real'(block) / real'(second.iterations));
        pairs++;
      end
      if (pairs == 0) finish_test("sweep asked for, no pair of jobs found");
    end

    if (u_scoreboard.expected_total + register_checks == 0) finish_test("nothing was checked");
    finish_test("");
  end

endmodule
