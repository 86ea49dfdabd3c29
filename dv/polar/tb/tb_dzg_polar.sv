// =============================================================================
// tb_dzg_polar.sv : top-level testbench of the polar decoder
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME

  import dzg_polar_tb_pkg::*;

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

  dzg_polar u_dut (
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

  dzg_polar_scoreboard u_scoreboard (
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

  bind dzg_polar dzg_axis_checker #(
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

  bind dzg_polar dzg_axis_checker #(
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

  bind dzg_polar dzg_axil_checker u_axil_checker (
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
  int unsigned l_max           = 8;
  int unsigned p_build         = 32;
  int unsigned n_max_log       = 10;
  int unsigned interval_limit  = 0;
  int unsigned interval_warmup = 2;
  int unsigned interval_stride = 1;
  int unsigned latency_limit   = 0;
  int unsigned rate_min        = 0;
  int unsigned load_group      = 0;
  int unsigned soft_hold       = 40;
  int unsigned hard_low        = 6;
  int unsigned release_delay   = 0;
  int unsigned start_low       = RESET_CYCLES;
  int unsigned assert_from     = 0;

  int unsigned register_checks = 0;
  int unsigned input_jobs      = 0;
  int unsigned job_a[$];
  int unsigned job_n[$];
  longint      header_cycles[int unsigned];
  longint      tlast_cycles[int unsigned];
  longint      first_valid_cycles[int unsigned];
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
    void'($value$plusargs("LMAX=%d", l_max));
    void'($value$plusargs("P=%d", p_build));
    void'($value$plusargs("NMAX_LOG=%d", n_max_log));
    void'($value$plusargs("INTERVAL_MAX=%d", interval_limit));
    void'($value$plusargs("INTERVAL_WARMUP=%d", interval_warmup));
    void'($value$plusargs("INTERVAL_STRIDE=%d", interval_stride));
    void'($value$plusargs("LATENCY_MAX=%d", latency_limit));
    void'($value$plusargs("RATE_MIN=%d", rate_min));
    void'($value$plusargs("LOAD_GROUP=%d", load_group));
    void'($value$plusargs("RESET=%s", reset_plan));
    void'($value$plusargs("SOFT_HOLD=%d", soft_hold));
    void'($value$plusargs("RESET_LOW=%d", hard_low));
    void'($value$plusargs("RELEASE_DELAY=%d", release_delay));
    void'($value$plusargs("START_LOW=%d", start_low));
    void'($value$plusargs("ASSERT_FROM=%d", assert_from));
    regs_required = $test$plusargs("REGS");
    if (gap_percent > 99) gap_percent = 99;
    if (ready_percent < 1) ready_percent = 1;
    if (ready_percent > 100) ready_percent = 100;
    if (interval_stride < 1) interval_stride = 1;
    $display("TB test %s vectors %s gap %0d%% ready %0d%% watchdog %0d L_MAX %0d", test_name, vector_dir,
             gap_percent, ready_percent, watchdog_cycles, l_max);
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
        job_a.push_back(int'(data[31:16]));
        job_n.push_back(0);
      end else begin
        job_n[$] += 16;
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
    int    crc_pass;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    count = 0;
    while ($fgets(line, fd) != 0) begin
      if ((line.len() < 3) || (line[0] == "#")) continue;
      if ($sscanf(line, "%h %d %d %d %d %d %d %d %d", job.tag, job.a, job.e, job.list, job.err, crc_pass,
                  job.rank, job.metric, job.decode_cycles) != 9) begin
        $fclose(fd);
        return $sformatf("%s: bad line %0d", path, count + 1);
      end
      job.crc_pass = (crc_pass != 0);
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
  // the phase the reset must fall in: d decoding, i input, o output. The
  // kinds soft_status, soft_payload and soft_last first hold the output
  // until a status-only beat, the first payload beat of a decoded job or its
  // status beat is valid, then soft reset with that beat not taken. The
  // kind soft_flow writes the soft reset while a long packet flows, and an
  // h trigger asks for the input phase.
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
        "h":     phases = 1 << PHASE_INPUT;
        default: phases = 0;
      endcase
      if (kind == "hard") begin
        commands.push_back(make_command(trigger, "H", 12'(hard_low), '0, phases, where));
      end else if ((kind == "soft") || (kind == "soft_status") || (kind == "soft_payload") || (kind == "soft_last") ||
                   (kind == "soft_flow")) begin
        if (kind == "soft_flow") phases |= 1 << HELD_FLOWING;
        if (kind == "soft_status") phases |= 1 << HELD_STATUS_ONLY;
        if (kind == "soft_payload") phases |= 1 << HELD_FIRST_PAYLOAD;
        if (kind == "soft_last") phases |= 1 << HELD_LAST_STATUS;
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

  function automatic logic [31:0] config_value();
    return {16'h0, 4'(n_max_log), 8'(p_build), 4'(l_max)};
  endfunction

  function automatic logic [31:0] tallied_value(input string name, output bit known);
    known = 1'b1;
    case (name)
      "@config":        return config_value();
      "@jobs_in":       return 32'(u_source.headers - jobs_in_base);
      "@jobs_out":      return 32'(u_scoreboard.status_beats);
      "@jobs_err":      return 32'(u_scoreboard.rejected_jobs);
      "@jobs_aborted":  return 32'(u_scoreboard.aborted_jobs);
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
      "B":     output_stall_until_backpressure(int'(command.addr), command.where);
      "T":     output_stall_until_loaded(int'(command.addr), command.where);
      "E":     u_source.packet_budget = int'(value);
      "O":     axil_overlap(command.where);
      "K":     u_sink.hold = value[0];
      "Q":     check_jobs_inside(int'(command.addr), command.where);
      "M":     status_handover_sweep(int'(command.addr), command.where);
      "I":     isolation_sweep(int'(command.addr), command.where);
      default: dzg_tb_pkg::report_error({command.where, ": unknown operation ", command.op});
    endcase
  endtask

  task automatic run_commands_with(input string trigger);
    foreach (commands[i]) begin
      if (commands[i].trigger == trigger) run_command(commands[i]);
    end
  endtask

  // Event counts of the triggers: s counts status beats from the start, the
  // others count from the end of the previous command. After its count, an i
  // trigger also waits for an input packet with four beats or more to go,
  // an o trigger for an output packet with a payload beat sent and three
  // or more to go, and a d trigger counts cycles only while a job is being
  // decoded. An h trigger counts headers and fires while the last one's
  // packet is open. An a trigger waits for a header after the command
  // starts and fires N cycles after that job's decode-end bound.
  function automatic longint event_count(input byte kind);
    case (kind)
      "s":     return longint'(u_scoreboard.job_index);
      "i":     return longint'(u_source.beats_accepted);
      "o":     return longint'(u_scoreboard.received);
      "c":     return cycle;
      "d":     return decode_cycles;
      "h":     return longint'(u_source.packets_accepted);
      "a":     return longint'(u_source.packets_accepted);
      default: return -1;
    endcase
  endfunction

  always @(posedge aclk) begin
    if (u_scoreboard.decoding(m_axis_tvalid)) decode_cycles <= decode_cycles + 1;
  end

  function automatic bit trigger_ready(input byte kind, input longint base, input int unsigned amount);
    if (kind == "a") return (event_count(kind) > base) && after_decode_bound(amount);
    if (event_count(kind) - base < longint'(amount)) return 1'b0;
    if (kind == "h") return u_source.in_packet;
    if (kind == "i") return u_source.in_packet && (u_source.beats_to_last() >= 4);
    if (kind == "o") return (u_scoreboard.beat_in_job != 0) && (u_scoreboard.beats_left() >= 3);
    if (kind == "d") return u_scoreboard.decoding(m_axis_tvalid);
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
      base = (kind == "s") ? 0 : event_count(kind);
      // a d trigger at zero still waits for a job in decoding
      if ((kind == "d") && (amount == 0)) amount = 1;
      while (!test_over && !trigger_ready(kind, base, amount)) @(posedge aclk);
      if (kind == "a") check_before_output(commands[i].where);
      run_command(commands[i]);
    end
  endtask

  // ===========================================================================
  // Input tracking
  // ===========================================================================

  // Job index of the packet on the input, the jobs whose input is complete,
  // the cycle each header was taken in, and per job the beats taken over the
  // cycles in which a beat was offered. The input rate is measured only with
  // +LOAD_GROUP of one or two, which offers a group once every job before it
  // has left, so both channel banks are free when the group loads.
  typedef struct {
    int unsigned n;
    int unsigned a;
    longint      offered;
    longint      accepted;
  } rate_t;

  int unsigned input_job;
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
    if ((hard_resets + soft_resets != 0) || (job >= job_n.size())) return 1'b0;
    return job_good(job);
  endfunction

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
      counted = (reset_edges >= INPUT_FIRST_EDGE) && !in_soft_reset;
      if (s_axis_tready && !u_source.in_packet) header_cycles[job] = cycle;
      if (s_axis_tready && s_axis_tlast) begin
        tlast_cycles[job] = cycle;
        u_scoreboard.input_done(job);
        if (rate_measured(job)) begin
          rates.push_back('{job_n[job], job_a[job], rate_offered + longint'(counted), rate_accepted + 1});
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

  // Hold the output, taking one beat at a time, until the next expected beat
  // is of the given kind and valid.
  task automatic hold_output_at(input int kind, input string where);
    int unsigned saved;
    longint      start;
    saved                = u_sink.ready_percent;
    u_sink.ready_percent = 100;
    u_sink.hold          = 1'b1;
    @(posedge aclk);
    @(negedge aclk);
    start = cycle;
    while (!test_over && (cycle - start < STALL_LIMIT)) begin
      if (m_axis_tvalid && (u_scoreboard.next_kind() == kind)) break;
      if (m_axis_tvalid) begin
        u_sink.hold = 1'b0;
        @(negedge aclk);
        u_sink.hold = 1'b1;
      end
      @(negedge aclk);
    end
    u_sink.ready_percent = saved;
    if (!(m_axis_tvalid && (u_scoreboard.next_kind() == kind))) begin
      dzg_tb_pkg::report_error($sformatf("%s: no beat of kind %0d held on the output within %0d cycles", where, kind,
                                         STALL_LIMIT));
    end else begin
      $display("TB output held at cycle %0d on beat %0d of job %0d, %016h", cycle, u_scoreboard.beat_in_job,
               u_scoreboard.current_job, m_axis_tdata);
    end
  endtask

  // The output is frozen around the write so that the beat on the bus when
  // the soft reset takes hold is known. The reset takes hold at most three
  // cycles after the write response, and no beat can become valid after
  // that, so the beat valid four cycles after the response is the one that
  // must stay.
  task automatic soft_reset_begin(input logic [31:0] phases, input string where);
    logic [1:0]  resp;
    int          held_kind;
    logic [63:0] held_data;
    bit          held_valid;
    if (in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset already in force"});
    if (phases[HELD_FLOWING]) begin
      soft_reset_flowing(where);
      return;
    end
    held_kind = -1;
    for (int kind = HELD_STATUS_ONLY; kind <= HELD_LAST_STATUS; kind++) if (phases[kind]) held_kind = kind;
    if (held_kind >= 0) begin
      hold_output_at(held_kind, where);
    end else begin
      u_sink.hold = 1'b1;
      @(posedge aclk);
      @(negedge aclk);
    end
    check_phase("soft reset", phases, where);
    held_valid = m_axis_tvalid;
    held_data  = m_axis_tdata;
    u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    repeat (4) @(negedge aclk);
    if (held_valid && !(m_axis_tvalid && (m_axis_tdata == held_data))) begin
      dzg_tb_pkg::report_error($sformatf("%s: beat %016h held before the soft reset not kept valid, valid %0b data %016h",
                                         where, held_data, m_axis_tvalid, m_axis_tdata));
    end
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
    @(negedge aclk);
    u_scoreboard.soft_reset_end(u_source.packets_accepted);
    force_ports("soft reset", where);
    u_axil.delay_max = release_delay;
    @(posedge aclk);
    in_soft_reset = 1'b0;
    fork
      begin
        u_axil.write(REG_CTRL, 32'h0, 4'hF, resp);
        u_axil.write(REG_ERR_STATUS, 32'h0, 4'hF, bresp);
      end
      begin
        bit     address_taken;
        bit     data_taken;
        longint address_edge;
        longint data_edge;
        address_taken = 1'b0;
        data_taken    = 1'b0;
        while (!(address_taken && data_taken)) begin
          @(posedge aclk);
          if (!address_taken && s_axil_awvalid && s_axil_awready) address_edge = cycle;
          if (!data_taken && s_axil_wvalid && s_axil_wready) data_edge = cycle;
          address_taken |= s_axil_awvalid && s_axil_awready;
          data_taken    |= s_axil_wvalid && s_axil_wready;
        end
        u_axil.delay_max = 0;
        if (release_delay != 0) begin
          $display("TB soft reset release: address taken at cycle %0d, data at cycle %0d", address_edge, data_edge);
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

  // Hold the output until the input has been refused for the given number of
  // cycles in a row, then release it.
  task automatic output_stall_until_backpressure(input int unsigned refused_cycles, input string where);
    int unsigned run;
    longint      start;
    u_sink.hold = 1'b1;
    start       = cycle;
    run         = 0;
    while ((run < refused_cycles) && (cycle - start < STALL_LIMIT) && !u_source.idle() && !test_over) begin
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

  // Hold the output until every input beat has been taken, or the input has
  // been refused for LOADED_REFUSALS cycles in a row, and the given number of
  // cycles more, so that decoded jobs pile up behind it.
  localparam int LOADED_REFUSALS = 1000;

  task automatic output_stall_until_loaded(input int unsigned extra_cycles, input string where);
    longint      start;
    int unsigned run;
    u_sink.hold = 1'b1;
    start       = cycle;
    run         = 0;
    while (!u_source.idle() && (run < LOADED_REFUSALS) && (cycle - start < STALL_LIMIT) && !test_over) begin
      @(posedge aclk);
      run = (s_axis_tvalid && !s_axis_tready) ? run + 1 : 0;
    end
    repeat (extra_cycles) @(posedge aclk);
    u_sink.hold = 1'b0;
    $display("TB output held %0d cycles, %0d cycles after the input %s, %0d jobs out, %0d input beats queued",
             cycle - start, extra_cycles, u_source.idle() ? "was taken" : "stopped", u_scoreboard.job_index,
             u_source.beats.size());
  endtask

  // ===========================================================================
  // Resets placed by the decode time and the output flow
  // ===========================================================================

  // Margins on the construction and decode bounds: the constructor takes a
  // descriptor a few cycles after its header, and the decode starts in the
  // cycle after the last of its conditions.
  localparam int CONSTRUCT_START = 4;
  localparam int DECODE_SLACK    = 4;
  localparam int FLOW_WINDOW     = 4;
  localparam int FLOW_BEATS_MIN  = 16;

  bit bound_used;

  always @(posedge aclk) begin
    if (aresetn && m_axis_tvalid && (u_scoreboard.beat_in_job == 0) && u_scoreboard.pending(u_scoreboard.current_job) &&
        !first_valid_cycles.exists(u_scoreboard.current_job)) begin
      first_valid_cycles[u_scoreboard.current_job] = cycle;
    end
  end

  // Latest cycle in which the decode of a job can end when the block holds
  // no other job under construction or decode: construction within N / 4 +
  // 16 cycles of its header, then the model's decode time.
  function automatic longint decode_end_bound(input int unsigned job);
    longint built;
    built = header_cycles[job] + CONSTRUCT_START + longint'(job_n[job] / 4 + 16);
    if (tlast_cycles[job] + 1 > built) built = tlast_cycles[job] + 1;
    return built + 1 + longint'(u_scoreboard.jobs[job].decode_cycles) + DECODE_SLACK;
  endfunction

  function automatic bit after_decode_bound(input int unsigned amount);
    int unsigned job;
    if (u_source.packets_accepted == 0) return 1'b0;
    job = u_source.packets_accepted - 1;
    if (!tlast_cycles.exists(job) || !header_cycles.exists(job)) return 1'b0;
    return cycle >= decode_end_bound(job) + longint'(amount);
  endfunction

  // The job must still be inside the block, with no beat shown yet.
  function automatic void check_before_output(input string where);
    int unsigned job;
    job        = u_source.packets_accepted - 1;
    bound_used = 1'b1;
    $display("TB cycle %0d: job %0d decode ends by cycle %0d (header %0d, last beat %0d, model decode %0d cycles)",
             cycle, job, decode_end_bound(job), header_cycles[job], tlast_cycles[job],
             u_scoreboard.jobs[job].decode_cycles);
    if (!u_scoreboard.pending(job) || first_valid_cycles.exists(job)) begin
      dzg_tb_pkg::report_error($sformatf("%s: job %0d left its first beat before cycle %0d, so the reset misses its traceback",
                                         where, job, cycle));
    end
  endfunction

  // For the jobs that left undisturbed, the cycles from the decode bound to
  // the first beat show how much of the traceback a trigger can reach.
  function automatic void report_decode_bounds();
    if (!bound_used) return;
    foreach (first_valid_cycles[job]) begin
      if (!job_good(job) || !header_cycles.exists(job) || !tlast_cycles.exists(job)) continue;
      $display("TB job %0d: first beat %0d cycles after its decode bound, K %0d", job,
               first_valid_cycles[job] - decode_end_bound(job), u_scoreboard.jobs[job].a +
               ((u_scoreboard.jobs[job].a <= 19) ? 6 : 11));
    end
  endfunction

  function automatic void check_jobs_inside(input int unsigned minimum, input string where);
    int unsigned held;
    held = 0;
    for (int unsigned job = 0; job < u_source.packets_accepted; job++) held += u_scoreboard.pending(job);
    register_checks++;
    $display("TB cycle %0d: %0d jobs inside the block, %0d headers accepted", cycle, held, u_source.packets_accepted);
    if (held < minimum) begin
      dzg_tb_pkg::report_error($sformatf("%s: %0d jobs inside the block at cycle %0d, expected %0d or more", where,
                                         held, cycle, minimum));
    end
  endfunction

  // Step the output beat by beat to a packet with FLOW_BEATS_MIN beats or
  // more to go, then let it flow and write the soft reset at once. Payload
  // beats may go on until the reset takes effect, which is at most three
  // cycles after the response, and the packet must then be closed by its
  // aborted status beat with no payload beat after it.
  task automatic soft_reset_flowing(input string where);
    logic [1:0]  resp;
    longint      start;
    longint      response_edge;
    int unsigned job;
    int unsigned late_beats;
    int unsigned window_beats;
    int unsigned saved_delay;
    u_sink.ready_percent = 100;
    u_sink.hold          = 1'b1;
    @(posedge aclk);
    @(negedge aclk);
    start = cycle;
    while (!test_over && (cycle - start < STALL_LIMIT)) begin
      if (m_axis_tvalid && !m_axis_tlast && (u_scoreboard.beats_left() >= FLOW_BEATS_MIN)) break;
      if (m_axis_tvalid) begin
        u_sink.hold = 1'b0;
        @(negedge aclk);
        u_sink.hold = 1'b1;
      end
      @(negedge aclk);
    end
    if (!(m_axis_tvalid && !m_axis_tlast && (u_scoreboard.beats_left() >= FLOW_BEATS_MIN))) begin
      dzg_tb_pkg::report_error($sformatf("%s: no packet with %0d beats to go held within %0d cycles", where,
                                         FLOW_BEATS_MIN, STALL_LIMIT));
      return;
    end
    job = u_scoreboard.current_job;
    check_phase("soft reset", '0, where);
    u_scoreboard.soft_reset_flowing();
    saved_delay      = u_axil.delay_max;
    u_axil.delay_max = 0;
    u_sink.hold      = 1'b0;
    u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
    response_edge    = cycle;
    $display("TB soft reset in flow: %0d payload beats of job %0d taken by the write response", u_scoreboard.beat_in_job,
             job);
    u_axil.delay_max = saved_delay;
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));

    // payload beats taken after the window, and the close of the packet
    late_beats   = 0;
    window_beats = 0;
    start        = cycle;
    while (!test_over && u_scoreboard.pending(job) && (cycle - start < 1000)) begin
      @(posedge aclk);
      if (m_axis_tvalid && m_axis_tready && !m_axis_tlast) begin
        if (cycle - response_edge > FLOW_WINDOW) late_beats++;
        else window_beats++;
      end
    end
    soft_resets++;
    $display("TB soft reset in flow: write response at cycle %0d, %0d payload beats of job %0d taken in the next %0d cycles, packet closed at cycle %0d",
             response_edge, window_beats, job, FLOW_WINDOW, cycle);
    if (u_scoreboard.pending(job)) begin
      dzg_tb_pkg::report_error($sformatf("%s: job %0d not closed within 1000 cycles of the soft reset", where, job));
    end
    if (late_beats != 0) begin
      dzg_tb_pkg::report_error($sformatf("%s: %0d payload beats of job %0d taken more than %0d cycles after the soft reset response",
                                         where, late_beats, job, FLOW_WINDOW));
    end
    @(negedge aclk);
    in_soft_reset = 1'b1;
    check_read(REG_STATUS, 32'(1 << STATUS_IN_RESET), 32'(1 << STATUS_IN_RESET), RESP_OKAY, 1'b0, where);
    check_read(REG_CTRL, 32'h1, '1, RESP_OKAY, 1'b0, where);
  endtask

  // ===========================================================================
  // Soft resets swept against traffic
  // ===========================================================================

  // Port values at each falling edge, so that the rising edge in between can
  // be judged from the values on either side of it.
  typedef struct packed {
    logic        aresetn;
    logic        rst_n;
    logic        s_ready;
    logic        m_valid;
    logic        m_ready;
    logic        m_last;
    logic        m_user;
    logic [63:0] m_data;
    logic        bvalid;
  } ports_t;

  localparam int DRAIN_QUIET      = 4;
  localparam int HANDOVER_OFFSETS = 8;
  localparam int HANDOVER_HOLD    = 12;
  localparam int ISOLATION_LEAD   = 8;
  localparam int LEAD_STEP        = 37;
  localparam int LEAD_SPAN        = 160;
  localparam int BEAT_OFFSETS     = 6;
  localparam int HOLD_STEP        = 7;
  localparam int HOLD_SPAN        = 24;

  ports_t      seen;
  bit          commit_watch;
  bit          commit_seen;
  bit          commit_handover;
  longint      commit_cycle;
  logic [15:0] handover_from;
  logic [15:0] handover_to;
  bit          isolation_on;
  int unsigned datapath_falls;
  int unsigned ready_at_fall;
  int unsigned loads_at_fall;
  bit          quiet_arm;
  bit          quiet_on;
  bit          quiet_held;
  bit          quiet_closed;
  ports_t      quiet_beat;

  function automatic ports_t sample_ports();
    ports_t now;
    now.aresetn = aresetn;
    // The netlist keeps no datapath reset net by name, so the gate-level
    // run leaves it unknown and refuses the isolation sweep that reads it.
`ifdef DZG_POLAR_GLS
    now.rst_n   = 1'bx;
`else
    now.rst_n   = u_dut.rst_n;
`endif
    now.s_ready = s_axis_tready;
    now.m_valid = m_axis_tvalid;
    now.m_ready = m_axis_tready;
    now.m_last  = m_axis_tlast;
    now.m_user  = m_axis_tuser;
    now.m_data  = m_axis_tdata;
    now.bvalid  = s_axil_bvalid;
    return now;
  endfunction

  function automatic bit same_beat(input ports_t first, input ports_t second);
    return {first.m_last, first.m_user, first.m_data} === {second.m_last, second.m_user, second.m_data};
  endfunction

  function automatic bit aborted_close(input ports_t beat);
    status_t word;
    word = status_t'(beat.m_data);
    return (beat.m_last === 1'b1) && (beat.m_user === 1'b1) && (word.aborted === 1'b1) &&
           (word.err === 4'(ERR_ABORTED));
  endfunction

  always @(negedge aclk) begin
    ports_t now;
    now = sample_ports();
    if ((seen.aresetn === 1'b1) && (now.aresetn === 1'b1)) begin

      // commit edge of a soft-reset write
      if (commit_watch && (seen.bvalid === 1'b0) && (now.bvalid === 1'b1)) begin
        commit_watch    = 1'b0;
        commit_seen     = 1'b1;
        commit_cycle    = cycle;
        commit_handover = (seen.m_valid && seen.m_ready && seen.m_last && (seen.m_data[15:0] == handover_from) &&
                           now.m_valid && now.m_last && (now.m_data[15:0] == handover_to)) === 1'b1;
      end

      // edge at which the datapath reset falls
      if (isolation_on && (seen.rst_n === 1'b1) && (now.rst_n === 1'b0)) begin
        datapath_falls++;
        if (seen.s_ready !== 1'b0) begin
          ready_at_fall++;
          dzg_tb_pkg::report_error($sformatf("datapath reset fell at cycle %0d with s_axis_tready high in the cycle before",
                                             cycle));
        end
        if ((now.m_valid !== 1'b0) && !(seen.m_valid && !seen.m_ready && same_beat(seen, now))) begin
          loads_at_fall++;
          dzg_tb_pkg::report_error($sformatf("datapath reset fell at cycle %0d as beat %016h entered the output, valid before %0b ready %0b data %016h",
                                             cycle, now.m_data, seen.m_valid, seen.m_ready, seen.m_data));
        end
      end

      // Once the reset is in force only the beat it found valid and one
      // aborted close may leave. The beat is taken here rather than in the
      // task, which may wake before or after this block at the same edge.
      if (quiet_arm) begin
        quiet_arm    = 1'b0;
        quiet_on     = 1'b1;
        quiet_beat   = now;
        quiet_held   = now.m_valid;
        quiet_closed = 1'b0;
      end
      if (quiet_on && (now.m_valid === 1'b1) && (now.m_ready === 1'b1)) begin
        if (quiet_held) begin
          if (!same_beat(now, quiet_beat)) begin
            dzg_tb_pkg::report_error($sformatf("beat %016h taken at cycle %0d in soft reset in place of the held beat %016h",
                                               now.m_data, cycle, quiet_beat.m_data));
          end
          quiet_held = 1'b0;
        end else if (!quiet_closed && aborted_close(now)) begin
          quiet_closed = 1'b1;
        end else begin
          dzg_tb_pkg::report_error($sformatf("beat %016h user %0b last %0b taken at cycle %0d in soft reset after the held beat",
                                             now.m_data, now.m_user, now.m_last, cycle));
        end
      end
    end
    seen = now;
  end

  // AW and W go together and the response is taken at once. Four cycles
  // after the response the reset is in force, as soft_reset_begin also takes
  // it, and the beat valid then is the only one that may stay.
  task automatic soft_reset_write(input string where);
    logic [1:0]  resp;
    int unsigned delay_before;
    u_scoreboard.soft_reset_window();
    delay_before     = u_axil.delay_max;
    u_axil.delay_max = 0;
    commit_seen      = 1'b0;
    commit_handover  = 1'b0;
    commit_watch     = 1'b1;
    u_axil.write(REG_CTRL, 32'h1, 4'hF, resp);
    u_axil.delay_max = delay_before;
    commit_watch     = 1'b0;
    soft_resets++;
    register_checks++;
    if (resp !== RESP_OKAY) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    if (!commit_seen) dzg_tb_pkg::report_error({where, ": no rise of s_axil_bvalid seen for the soft reset write"});
    repeat (4) @(negedge aclk);
    quiet_arm     = 1'b1;
    in_soft_reset = 1'b1;
  endtask

  // Take every beat until the output has been idle a few cycles, with no
  // packet left open.
  task automatic drain_output(input string where);
    int unsigned quiet;
    longint      start;
    u_sink.ready_percent = 100;
    quiet = 0;
    start = cycle;
    while ((quiet < DRAIN_QUIET) && (cycle - start < STALL_LIMIT) && !test_over) begin
      @(negedge aclk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
    if (quiet < DRAIN_QUIET) dzg_tb_pkg::report_error({where, ": output still valid in soft reset"});
    if (u_scoreboard.beat_in_job != 0) begin
      dzg_tb_pkg::report_error($sformatf("%s: packet of job %0d left open in soft reset after %0d beats", where,
                                         u_scoreboard.current_job, u_scoreboard.beat_in_job));
    end
  endtask

  // With the block at rest every header is counted in JOBS_IN, every status
  // beat sent in JOBS_OUT, and every job whose own status beat was not sent
  // once in JOBS_ABORTED.
  task automatic check_job_balance(input string where);
    int unsigned jobs_in;
    int unsigned sent;
    int unsigned own_status;
    jobs_in    = u_source.headers - jobs_in_base;
    sent       = u_scoreboard.status_beats;
    own_status = sent - u_scoreboard.aborted_beats;
    $display("TB %s at cycle %0d: %0d headers taken, %0d status beats sent, %0d of them aborted closes", where, cycle,
             jobs_in, sent, u_scoreboard.aborted_beats);
    check_read(REG_JOBS_IN, 32'(jobs_in), '1, RESP_OKAY, 1'b0, {where, ", JOBS_IN"});
    check_read(REG_JOBS_OUT, 32'(sent), '1, RESP_OKAY, 1'b0, {where, ", JOBS_OUT"});
    check_read(REG_JOBS_ABORTED, 32'(jobs_in - own_status), '1, RESP_OKAY, 1'b0, {where, ", JOBS_ABORTED"});
  endtask

  // Pairs of a decoded job and a rejected job, offered one pair at a time.
  // The soft reset is written a swept number of cycles after the decoded
  // job's first beat is presented, so that at some commit edge its status
  // beat is taken as the rejected job's status beat is loaded. The counters
  // are cleared after each pair, so that each pair is judged alone.
  task automatic status_handover_sweep(input int unsigned pairs, input string where);
    int unsigned hits;
    hits = 0;
    if (input_jobs != 2 * pairs) begin
      dzg_tb_pkg::report_error($sformatf("%s: %0d jobs for %0d pairs", where, input_jobs, pairs));
      return;
    end
    for (int unsigned pair = 0; (pair < pairs) && !test_over; pair++) begin
      int unsigned first;
      int unsigned offset;
      longint      start;
      string       here;
      first  = 2 * pair;
      offset = pair % HANDOVER_OFFSETS;
      here   = $sformatf("%s, pair %0d", where, pair);
      u_source.packet_budget = int'(first) + 2;

      // first beat of the decoded job
      start = cycle;
      while (!test_over && (cycle - start < STALL_LIMIT) &&
             !(m_axis_tvalid && (u_scoreboard.current_job == first) && (u_scoreboard.beat_in_job == 0))) begin
        @(negedge aclk);
      end
      if (!(m_axis_tvalid && (u_scoreboard.current_job == first))) begin
        dzg_tb_pkg::report_error({here, ": no first beat of the decoded job"});
        return;
      end
      repeat (offset) @(negedge aclk);

      handover_from = 16'(u_scoreboard.jobs[first].tag);
      handover_to   = 16'(u_scoreboard.jobs[first+1].tag);
      soft_reset_write(here);
      hits += commit_handover;
      $display("TB %s: soft reset written %0d cycles after the first beat, commit edge before cycle %0d%s", here,
               offset, commit_cycle, commit_handover ? ", status beats handed over at it" : "");

      // the held beat taken at the slow rate, then the rest at once
      repeat (HANDOVER_HOLD) @(negedge aclk);
      drain_output(here);
      quiet_on = 1'b0;
      u_scoreboard.soft_reset_end(u_source.packets_accepted);
      in_soft_reset = 1'b0;
      check_write(REG_CTRL, 32'h0, 4'hF, RESP_OKAY, {here, ", release"});
      check_read(REG_STATUS, 32'h0, 32'h1, RESP_OKAY, 1'b1, {here, ", STATUS idle"});
      check_job_balance(here);
      check_write(REG_CTRL, 32'(1 << CTRL_CLEAR), 4'hF, RESP_OKAY, {here, ", clear_counters"});
      u_sink.ready_percent = ready_percent;
    end
    u_source.packet_budget = -1;
    $display("TB %s: status beats handed over at the commit edge in %0d of %0d pairs", where, hits, pairs);
    if (hits == 0) begin
      dzg_tb_pkg::report_error($sformatf("%s: in none of %0d pairs was the decoded job's status beat taken at the commit edge with the rejected job's loaded",
                                         where, pairs));
    end
  endtask

  // Soft resets under full input and a throttled output, each a swept time
  // after the previous release and held for a swept time. The decoder keeps
  // the output idle most of the time, so even ones also wait for a beat to
  // be presented and a swept number of cycles more. Every fall of the
  // datapath reset is checked above.
  task automatic isolation_sweep(input int unsigned resets, input string where);
`ifdef DZG_POLAR_GLS
    finish_test({where, ": no datapath reset net in the netlist for the isolation sweep"});
`else
    datapath_falls = 0;
    ready_at_fall  = 0;
    loads_at_fall  = 0;
    isolation_on   = 1'b1;
    for (int unsigned round = 0; (round < resets) && !test_over; round++) begin
      int unsigned falls;
      longint      start;
      string       here;
      here = $sformatf("%s, soft reset %0d", where, round);
      repeat (ISOLATION_LEAD + (round * LEAD_STEP) % LEAD_SPAN) @(negedge aclk);
      if (round % 2 == 0) begin
        start = cycle;
        while (!m_axis_tvalid && (cycle - start < STALL_LIMIT) && !test_over) @(negedge aclk);
        repeat ((round / 2) % BEAT_OFFSETS) @(negedge aclk);
      end
      check_phase("soft reset", '0, here);
      falls = datapath_falls;
      soft_reset_write(here);
      repeat ((round * HOLD_STEP) % HOLD_SPAN) @(negedge aclk);
      drain_output(here);
      if (datapath_falls != falls + 1) begin
        dzg_tb_pkg::report_error($sformatf("%s: datapath reset fell %0d times", here, datapath_falls - falls));
      end
      check_read(REG_STATUS, 32'(1 << STATUS_IN_RESET), 32'(1 << STATUS_IN_RESET), RESP_OKAY, 1'b0, here);
      check_job_balance(here);
      quiet_on             = 1'b0;
      u_sink.ready_percent = ready_percent;
      soft_reset_end(here);
    end
    isolation_on = 1'b0;
    $display("TB %s: datapath reset fell %0d times for %0d soft resets, %0d with s_axis_tready high before, %0d with a beat loaded at the edge",
             where, datapath_falls, resets, ready_at_fall, loads_at_fall);
    if (datapath_falls != resets) begin
      dzg_tb_pkg::report_error($sformatf("%s: datapath reset fell %0d times for %0d soft resets", where,
                                         datapath_falls, resets));
    end
`endif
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
  localparam logic [31:0] OVERLAP_ERR_BITS   = 32'h0000_00FE;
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
      default: word = REG_CRC_FAILS + 12'(4 * $urandom_range(1, 1013));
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
    // Six bits can be set, so the shifts start late enough for the reads to
    // span the rise of bvalid.
    shift = -1;
    bits  = overlap_err & OVERLAP_ERR_BITS;
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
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
    check_read(REG_CONFIG, config_value(), '1, RESP_OKAY, 1'b0, {where, ", CONFIG"});
    check_read(REG_CTRL, 32'h0, '1, RESP_OKAY, 1'b0, {where, ", CTRL"});
    check_read(REG_JOBS_IN, 32'(u_source.headers - jobs_in_base), '1, RESP_OKAY, 1'b0, {where, ", JOBS_IN"});
    check_read(REG_JOBS_OUT, 32'(u_scoreboard.status_beats), '1, RESP_OKAY, 1'b0, {where, ", JOBS_OUT"});
    check_read(REG_JOBS_ERR, 32'(u_scoreboard.rejected_jobs), '1, RESP_OKAY, 1'b0, {where, ", JOBS_ERR"});
    check_read(REG_JOBS_ABORTED, 32'(u_scoreboard.aborted_jobs), '1, RESP_OKAY, 1'b0, {where, ", JOBS_ABORTED"});
    check_read(REG_CRC_FAILS, 32'(u_scoreboard.crc_fail_jobs), '1, RESP_OKAY, 1'b0, {where, ", CRC_FAILS"});
    check_read(REG_ERR_STATUS, u_scoreboard.err_bits, '1, RESP_OKAY, 1'b0, {where, ", ERR_STATUS"});
  endtask

  // ===========================================================================
  // Job report
  // ===========================================================================

  function automatic void report_jobs();
    longint previous;
    previous = -1;
    foreach (u_scoreboard.job_status_cycle[job]) begin
      job_t   want;
      longint status;
      want   = u_scoreboard.jobs[job];
      status = u_scoreboard.job_status_cycle[job];
      if ((hard_resets + soft_resets == 0) && (want.err == ERR_NONE)) begin
        $display("JOB %0d tag %04h A %0d E %0d list %0d: rank %0d metric %0d crc_pass %0b, model decode %0d cycles, %s",
                 job, want.tag, want.a, want.e, want.list, want.rank, want.metric, want.crc_pass, want.decode_cycles,
                 (previous < 0) ? "first status beat" : $sformatf("%0d cycles after the previous status beat",
                                                                 status - previous));
      end
      previous = status;
    end
  endfunction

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

    // reset
    if (assert_from != 0) $assertoff(0);
    #1ns;
    aresetn = 1'b0;
    repeat (start_low) @(posedge aclk);
    aresetn <= 1'b1;
    if (assert_from != 0) begin
      fork
        begin
          repeat (assert_from) @(posedge aclk);
          $asserton(0);
          $display("TB assertions on at cycle %0d", cycle);
        end
      join_none
    end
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

    // per job, then the lowest of each code length
    if (rate_min != 0) begin
      real   lowest[int unsigned];
      int    sizes[int unsigned];
      string missed;
      missed = "";
      if ((load_group == 0) || (load_group > 2)) finish_test("+RATE_MIN needs +LOAD_GROUP of 1 or 2");
      foreach (rates[i]) begin
        real rate;
        rate = real'(rates[i].accepted) / real'(rates[i].offered);
        $display("INPUT RATE N %4d A %4d: %6.1f per mille, %0d beats in %0d cycles offered", rates[i].n,
                 rates[i].a, 1000.0 * rate, rates[i].accepted, rates[i].offered);
        if (!lowest.exists(rates[i].n) || (rate < lowest[rates[i].n])) lowest[rates[i].n] = rate;
        sizes[rates[i].n]++;
        if (1000.0 * rate < real'(rate_min)) missed = {missed, $sformatf(" N %0d A %0d", rates[i].n, rates[i].a)};
      end
      foreach (lowest[n]) begin
        $display("INPUT RATE N %4d lowest %0.1f per mille over %0d jobs (minimum %0d)", n, 1000.0 * lowest[n],
                 sizes[n], rate_min);
      end
      if (rates.size() == 0) begin
        finish_test("input rate not measured, no decoded job");
      end else if (missed != "") begin
        finish_test({"input rate below the minimum at", missed});
      end
    end

    // model decode time beside the measured status interval of each job
    report_jobs();
    report_decode_bounds();

    if (latency_limit != 0) begin
      longint worst;
      int     measured;
      worst    = 0;
      measured = 0;
      foreach (u_scoreboard.job_status_cycle[job]) begin
        longint latency;
        if (!job_good(job) || !header_cycles.exists(job)) continue;
        latency = u_scoreboard.job_status_cycle[job] - header_cycles[job];
        $display("LATENCY job %0d A %0d N %0d: %0d cycles from header to status beat (model decode %0d)", job,
                 job_a[job], job_n[job], latency, u_scoreboard.jobs[job].decode_cycles);
        if (latency > worst) worst = latency;
        measured++;
      end
      $display("LATENCY longest %0d cycles over %0d jobs (limit %0d)", worst, measured, latency_limit);
      if (measured == 0) begin
        finish_test("latency not measured, no decoded job");
      end else if (worst > longint'(latency_limit)) begin
        finish_test($sformatf("latency %0d cycles above %0d", worst, latency_limit));
      end
    end

    if (interval_limit != 0) begin
      real    mean;
      longint worst;
      int     count;
      mean  = u_scoreboard.interval_mean(interval_warmup, interval_stride);
      worst = u_scoreboard.interval_max(interval_warmup, interval_stride);
      count = u_scoreboard.interval_count(interval_warmup, interval_stride);
      $display("THROUGHPUT interval over %0d status beats mean %0.1f cycles, longest %0d, over %0d intervals after %0d jobs, ready %0d%% (limit %0d)",
               interval_stride, mean, worst, count, interval_warmup, ready_percent, interval_limit);
      if (count == 0) begin
        finish_test("too few status beats to measure the interval");
      end else if (worst > longint'(interval_limit)) begin
        finish_test($sformatf("status beat interval %0d cycles above %0d", worst, interval_limit));
      end
    end

    if (u_scoreboard.expected_total + register_checks == 0) finish_test("nothing was checked");
    finish_test("");
  end

endmodule
