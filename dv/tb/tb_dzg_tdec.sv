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

  // rst_n is the output of the datapath reset synchronizer. The netlist shell
  // has no such net, so there the connection makes an undriven one that never
  // falls.
  bind dzg_tdec dzg_soft_reset_monitor u_soft_reset_monitor (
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
  int          rate_job        = -1;
  int unsigned rate_min        = 990;
  int unsigned reset_cycles    = RESET_CYCLES;
  int          assert_edge     = -1;
  bit          isolation       = 1'b0;
  int unsigned header_edge_min = 0;

  int unsigned register_checks = 0;
  int unsigned input_jobs      = 0;
  int unsigned packet_beats[$];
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
    void'($value$plusargs("RATE_JOB=%d", rate_job));
    void'($value$plusargs("RATE_MIN=%d", rate_min));
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("ASSERT_EDGE=%d", assert_edge));
    void'($value$plusargs("HEADER_EDGE_MIN=%d", header_edge_min));
    isolation     = $test$plusargs("ISOLATION");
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
    int           packet_length;
    packet_length = 0;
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
      if (last) begin
        input_jobs++;
        packet_beats.push_back(packet_length + 1);
        packet_length = 0;
      end else begin
        packet_length++;
      end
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
    $display("TB %0d expected output beats (%0d jobs) from %s", count, u_scoreboard.job_count, path);
    return "";
  endfunction

  // ===========================================================================
  // Register commands
  // ===========================================================================

  // One command a line: trigger (pre, post, sN after N status beats, or hN,
  // iN, oN, cN counted from the previous command), op (W write, R read, P
  // poll until equal, D idle cycles, H hard reset, S soft reset, F soft
  // reset with the output flowing, X soft reset around a header, B output
  // stall, E input packet limit), address, data, mask (wstrb for W, phases
  // for H, S and F) and response. Read data may be @name for a value the
  // testbench tallies itself. The full format is kept with the recipes.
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

  // ERR_STATUS bit 11 is left out while jobs were dropped but no aborted
  // status beat was sent, since a drop has no error code of its own.
  function automatic logic [31:0] tallied_mask(input string name);
    if ((name == "@err_status") && (u_scoreboard.dropped_jobs != 0) && (u_scoreboard.aborted_beats == 0)) begin
      return ~(32'd1 << ERR_ABORTED);
    end
    return '1;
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
    logic [31:0] mask;
    bit          known;
    string       where;
    where = $sformatf("regs.txt line %0d", command.line);
    mask  = command.mask;
    if (command.data.len() > 0 && command.data[0] == "@") begin
      value = tallied_value(command.data, known);
      mask &= tallied_mask(command.data);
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
          if ((command.op == "R") || (((rdata ^ value) & mask) == '0) || (polls >= 10000)) break;
        end
        register_checks++;
        if (resp !== command.resp) begin
          dzg_tb_pkg::report_error($sformatf("%s: read %03h answered %0d, expected %0d", where, command.addr,
                                             resp, command.resp));
        end
        if (((rdata ^ value) & mask) != '0) begin
          dzg_tb_pkg::report_error($sformatf("%s: read %03h gave %08h, expected %08h under mask %08h", where,
                                             command.addr, rdata, value, mask));
        end
      end
      "D": u_axil.idle_cycles(int'(command.addr));
      "H": hard_reset(int'(command.addr), value, command.mask, where);
      "S": begin
        if (value[0]) soft_reset_begin(command.mask, where);
        else soft_reset_end(where);
      end
      "F": soft_reset_flowing(command.mask, where);
      "X": soft_reset_header(int'(command.addr), int'(value), where);
      "B": output_stall_until_backpressure(int'(command.addr), where);
      "E": u_source.packet_budget = int'(value);
      "O": axil_overlap(where);
      default: dzg_tb_pkg::report_error({where, ": unknown operation ", command.op});
    endcase
  endtask

  task automatic run_commands_with(input string trigger);
    foreach (commands[i]) begin
      if (commands[i].trigger == trigger) run_command(commands[i]);
    end
  endtask

  // Event counts for the triggers: s counts status beats from the start, the
  // others count from the end of the previous command. After its count, an i
  // trigger also waits for an input packet with four beats or more to go,
  // and an o trigger for an output packet with a hard-bit beat sent and three
  // or more to go.
  function automatic longint event_count(input byte kind);
    case (kind)
      "s":     return longint'(u_scoreboard.job_index);
      "h":     return longint'(u_dut.u_tdec_checker.pulses);
      "i":     return longint'(u_source.beats_accepted);
      "o":     return longint'(u_scoreboard.received);
      "c":     return cycle;
      default: return -1;
    endcase
  endfunction

  function automatic bit trigger_ready(input byte kind, input longint base, input int unsigned amount);
    if (event_count(kind) - base < longint'(amount)) return 1'b0;
    if (kind == "i") return u_source.in_packet && (u_source.beats_to_last() >= 4);
    if (kind == "o") return (u_scoreboard.beat_in_job != 0) && (u_scoreboard.beats_left() >= 3);
    return 1'b1;
  endfunction

  task automatic run_status_commands();
    foreach (commands[i]) begin
      int unsigned amount;
      byte         kind;
      longint      base;
      if ((commands[i].trigger == "pre") || (commands[i].trigger == "post")) continue;
      kind = commands[i].trigger[0];
      if ((commands[i].trigger.len() < 2) || (event_count(kind) < 0) ||
          ($sscanf(commands[i].trigger.substr(1, commands[i].trigger.len() - 1), "%d", amount) != 1)) begin
        dzg_tb_pkg::report_error($sformatf("regs.txt line %0d: unknown trigger %s", commands[i].line,
                                           commands[i].trigger));
        continue;
      end
      base = (kind == "s") ? 0 : event_count(kind);
      while (!test_over && !trigger_ready(kind, base, amount)) @(posedge aclk);
      run_command(commands[i]);
    end
  endtask

  // ===========================================================================
  // Resets and output stalls
  // ===========================================================================

  localparam logic [11:0] ADDR_ID           = 12'h000;
  localparam logic [11:0] ADDR_CTRL         = 12'h00C;
  localparam logic [11:0] ADDR_CRC_POLY_A   = 12'h014;
  localparam logic [11:0] ADDR_JOBS_IN      = 12'h020;
  localparam logic [11:0] ADDR_JOBS_OUT     = 12'h024;
  localparam logic [11:0] ADDR_JOBS_ABORTED = 12'h02C;
  localparam logic [31:0] ID_VALUE          = 32'h445A_4754;
  localparam longint      DECODING_RECENT   = 300;
  localparam longint      STALL_LIMIT       = 400_000;

  // phase bits of the mask field of H, S and F commands
  localparam int PHASE_INPUT    = 0;
  localparam int PHASE_OUTPUT   = 1;
  localparam int PHASE_DECODING = 2;

  bit          in_soft_reset;
  int unsigned hard_resets;
  int unsigned soft_resets;
  longint      last_pulse_cycle;
  int unsigned last_pulses;

  initial begin
    last_pulse_cycle = -1_000_000;
    last_pulses      = 0;
  end

  always @(posedge aclk) begin
    if (u_dut.u_tdec_checker.pulses != last_pulses) begin
      last_pulses      <= u_dut.u_tdec_checker.pulses;
      last_pulse_cycle <= cycle;
    end
  end

  always @(posedge aclk) begin
    if (in_soft_reset && s_axis_tready) dzg_tb_pkg::report_error("s_axis_tready high in soft reset");
  end

  // Check that the block is in the phases the command asks for, and print
  // where the reset falls.
  function automatic void check_phase(input string what, input logic [31:0] phases, input string where);
    bit input_open;
    bit output_open;
    bit decoding;
    input_open  = u_source.in_packet;
    output_open = (u_scoreboard.beat_in_job != 0);
    decoding    = (cycle - last_pulse_cycle) < DECODING_RECENT;
    $display("TB %s at cycle %0d: input in packet %0b, output beat %0d of job %0d, last half-iteration pulse %0d cycles ago",
             what, cycle, input_open, u_scoreboard.beat_in_job, u_scoreboard.current_job, cycle - last_pulse_cycle);
    if (phases[PHASE_INPUT] && !input_open) dzg_tb_pkg::report_error({where, ": ", what, " not inside an input packet"});
    if (phases[PHASE_OUTPUT] && !output_open) dzg_tb_pkg::report_error({where, ": ", what, " not inside an output packet"});
    if (phases[PHASE_DECODING] && !decoding) dzg_tb_pkg::report_error({where, ": ", what, " not inside a half-iteration"});
  endfunction

  // aresetn low for the given cycles, then in the first cycle a master may
  // drive: a header offered, output ready, a register write and read issued.
  task automatic hard_reset(input int unsigned low_cycles, input logic [31:0] poly_a, input logic [31:0] phases,
                            input string where);
    int unsigned gap;
    int unsigned ready;
    int unsigned delay;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic [1:0]  bresp;

    @(negedge aclk);
    check_phase("hard reset", phases, where);
    aresetn = 1'b0;
    hard_resets++;
    u_scoreboard.hard_reset(u_source.packets_accepted);
    repeat (low_cycles) @(negedge aclk);
    if (u_source.beats.size() == 0) dzg_tb_pkg::report_error({where, ": no header left to offer after the hard reset"});

    gap                  = u_source.gap_percent;
    ready                = u_sink.ready_percent;
    delay                = u_axil.delay_max;
    u_source.gap_percent = 0;
    u_sink.ready_percent = 100;
    u_axil.delay_max     = 0;
    aresetn              = 1'b1;
    @(posedge aclk);
    fork
      u_axil.write(ADDR_CRC_POLY_A, poly_a, 4'hF, bresp);
      u_axil.read(ADDR_ID, rdata, rresp);
      begin
        @(negedge aclk);
        if (!s_axis_tvalid || !m_axis_tready || !s_axil_awvalid || !s_axil_wvalid || !s_axil_arvalid) begin
          dzg_tb_pkg::report_error({where, ": not every port was driven in the first cycle after the hard reset"});
        end
        u_source.gap_percent = gap;
        u_sink.ready_percent = ready;
      end
    join
    u_axil.delay_max = delay;

    register_checks += 3;
    if (bresp !== 2'b00) dzg_tb_pkg::report_error($sformatf("%s: first write after the hard reset answered %0d", where, bresp));
    if ((rresp !== 2'b00) || (rdata !== ID_VALUE)) begin
      dzg_tb_pkg::report_error($sformatf("%s: first read after the hard reset gave %08h response %0d", where, rdata, rresp));
    end
    u_axil.read(ADDR_CRC_POLY_A, rdata, rresp);
    if (rdata !== poly_a) dzg_tb_pkg::report_error($sformatf("%s: CRC_POLY_A %08h after the first write of %08h", where,
                                                             rdata, poly_a));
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
    u_axil.write(ADDR_CTRL, 32'h1, 4'hF, resp);
    register_checks++;
    if (resp !== 2'b00) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    in_soft_reset = 1'b1;
    soft_resets++;
    u_scoreboard.soft_reset_begin(m_axis_tvalid);
    u_sink.hold = 1'b0;
  endtask

  task automatic soft_reset_end(input string where);
    logic [1:0] resp;
    if (!in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset not in force"});
    output_at_rest(where);
    @(negedge aclk);
    u_scoreboard.soft_reset_end(u_source.packets_accepted);
    check_job_counts(where);
    in_soft_reset = 1'b0;
    u_axil.write(ADDR_CTRL, 32'h0, 4'hF, resp);
    register_checks++;
    if (resp !== 2'b00) dzg_tb_pkg::report_error($sformatf("%s: soft reset release answered %0d", where, resp));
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
  int unsigned header_edge_hits;

  initial begin
    bvalid_rise_edge = -1;
    header_edge      = -1;
  end

  // edge after which bvalid is high, and the edge of the latest header
  always @(posedge aclk) begin
    if (s_axil_bvalid && !bvalid_seen) bvalid_rise_edge <= cycle - 1;
    bvalid_seen <= s_axil_bvalid;
    if (aresetn && s_axis_tvalid && s_axis_tready && !u_source.in_packet) header_edge <= cycle;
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
    u_axil.read(ADDR_JOBS_IN, jobs_in, resp);
    u_axil.read(ADDR_JOBS_OUT, jobs_out, resp);
    u_axil.read(ADDR_JOBS_ABORTED, jobs_aborted, resp);
    register_checks += 4;
    $display("TB job counts at cycle %0d: JOBS_IN %0d, JOBS_OUT %0d, JOBS_ABORTED %0d; expected %0d, %0d, %0d with %0d aborted status beats",
             cycle, jobs_in, jobs_out, jobs_aborted, u_source.headers, u_scoreboard.status_beats,
             u_scoreboard.aborted_jobs, u_scoreboard.aborted_beats);
    if ((jobs_in !== 32'(u_source.headers)) || (jobs_out !== 32'(u_scoreboard.status_beats)) ||
        (jobs_aborted !== 32'(u_scoreboard.aborted_jobs))) begin
      dzg_tb_pkg::report_error($sformatf("%s: JOBS_IN %0d, JOBS_OUT %0d, JOBS_ABORTED %0d at rest in soft reset, expected %0d, %0d, %0d",
                                         where, jobs_in, jobs_out, jobs_aborted, u_source.headers,
                                         u_scoreboard.status_beats, u_scoreboard.aborted_jobs));
    end
    if (jobs_out + jobs_aborted !== jobs_in + 32'(u_scoreboard.aborted_beats)) begin
      dzg_tb_pkg::report_error($sformatf("%s: JOBS_OUT %0d + JOBS_ABORTED %0d is not JOBS_IN %0d + %0d aborted status beats",
                                         where, jobs_out, jobs_aborted, jobs_in, u_scoreboard.aborted_beats));
    end
  endtask

  // The write goes out with address and data together and the output keeps
  // its ready pattern. The scoreboard takes the beat on the bus in the cycle
  // after the datapath reset falls, which must be within FALL_AFTER_MAX
  // cycles of the rise of bvalid.
  task automatic soft_reset_flowing(input logic [31:0] phases, input string where);
    logic [1:0]  resp;
    int unsigned falls;
    int unsigned delay;
    longint      start;
    longint      after;
    if (in_soft_reset) dzg_tb_pkg::report_error({where, ": soft reset already in force"});
    falls            = u_dut.u_soft_reset_monitor.falls;
    delay            = u_axil.delay_max;
    u_axil.delay_max = 0;
    @(negedge aclk);
    check_phase("soft reset", phases, where);
    fork
      u_axil.write(ADDR_CTRL, 32'h1, 4'hF, resp);
      begin
        start = cycle;
        while ((u_dut.u_soft_reset_monitor.falls == falls) && (cycle - start < FALL_LIMIT)) @(negedge aclk);
        u_scoreboard.soft_reset_begin(m_axis_tvalid);
      end
    join
    u_axil.delay_max = delay;
    register_checks++;
    if (resp !== 2'b00) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    after = u_dut.u_soft_reset_monitor.fall_edge - bvalid_rise_edge;
    if (u_dut.u_soft_reset_monitor.falls == falls) begin
      dzg_tb_pkg::report_error($sformatf("%s: datapath reset did not fall within %0d cycles of the soft reset write",
                                         where, FALL_LIMIT));
    end else if ((after < 0) || (after > FALL_AFTER_MAX)) begin
      dzg_tb_pkg::report_error($sformatf("%s: datapath reset fell at edge %0d, %0d edges from the rise of bvalid at edge %0d",
                                         where, u_dut.u_soft_reset_monitor.fall_edge, after, bvalid_rise_edge));
    end
    in_soft_reset = 1'b1;
    soft_resets++;
  endtask

  // With the block idle, one header is offered offset cycles after the CTRL
  // write (before it when negative), and the soft reset is held for hold
  // cycles. A header taken at the edge after which bvalid is high was taken
  // before the write took effect.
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
        u_axil.write(ADDR_CTRL, 32'h1, 4'hF, resp);
      end
    join
    u_axil.delay_max = delay;
    register_checks++;
    if (resp !== 2'b00) dzg_tb_pkg::report_error($sformatf("%s: soft reset write answered %0d", where, resp));
    @(negedge aclk);
    if (header_edge == bvalid_rise_edge) header_edge_hits++;
    $display("TB header offset %0d: latest header taken at edge %0d, bvalid rose at edge %0d", offset,
             header_edge, bvalid_rise_edge);
    in_soft_reset = 1'b1;
    soft_resets++;
    u_scoreboard.soft_reset_begin(m_axis_tvalid);
    repeat ((hold > HEADER_HOLD_MIN) ? hold : HEADER_HOLD_MIN) @(posedge aclk);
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
    while ((run < refused_cycles) && (cycle - start < STALL_LIMIT)) begin
      @(posedge aclk);
      run = (s_axis_tvalid && !s_axis_tready) ? run + 1 : 0;
    end
    u_sink.hold = 1'b0;
    if (run < refused_cycles) begin
      dzg_tb_pkg::report_error($sformatf("%s: input not refused for %0d cycles within %0d cycles of output stall", where,
                                         refused_cycles, STALL_LIMIT));
    end else begin
      $display("TB output held %0d cycles until the input was refused for %0d cycles, %0d input beats queued",
               cycle - start, refused_cycles, u_source.beats.size());
    end
  endtask

  // ===========================================================================
  // Input rate
  // ===========================================================================

  // Accepted beats per cycle between a quarter and three quarters of packet
  // rate_job, counted in packets since the start.
  int unsigned rate_packet;
  int unsigned rate_beat;
  longint      rate_first;
  longint      rate_last;
  int unsigned rate_span;

  initial begin
    rate_first = -1;
    rate_last  = -1;
  end

  always @(posedge aclk) begin
    if (aresetn && s_axis_tvalid && s_axis_tready) begin
      if ((rate_job >= 0) && (rate_packet == rate_job) && (rate_packet < packet_beats.size())) begin
        if (rate_beat == packet_beats[rate_packet] / 4) rate_first <= cycle;
        if (rate_beat == 3 * packet_beats[rate_packet] / 4) begin
          rate_last <= cycle;
          rate_span <= 3 * packet_beats[rate_packet] / 4 - packet_beats[rate_packet] / 4;
        end
      end
      rate_beat   <= s_axis_tlast ? 0 : rate_beat + 1;
      rate_packet <= rate_packet + (s_axis_tlast ? 1 : 0);
    end
  end

  // ===========================================================================
  // Register port with overlapping requests
  // ===========================================================================

  // Model of the registers the test touches. A write takes effect in the
  // cycle its bvalid rises, and a read returns the state of the cycle its
  // address is taken in, the write counting first when both fall together.
  localparam logic [11:0] ADDR_CRC_POLY_B    = 12'h018;
  localparam logic [11:0] ADDR_ERR_STATUS    = 12'h01C;
  localparam logic [11:0] ADDR_LAST          = 12'h030;
  localparam logic [31:0] POLY_A_RESET       = 32'h0086_4CFB;
  localparam logic [31:0] POLY_B_RESET       = 32'h0080_0063;
  localparam logic [31:0] OVERLAP_POLY_BITS  = 32'h00FF_FFFF;
  localparam logic [31:0] OVERLAP_ERR_BITS   = 32'h0000_0FFE;
  localparam longint      OVERLAP_WAIT_LIMIT = 5000;
  localparam int          OVERLAP_BATCHES    = 80;
  localparam int          OVERLAP_SPAN       = 2;

  logic [31:0] overlap_poly_a;
  logic [31:0] overlap_poly_b;
  logic [31:0] overlap_err;
  int unsigned overlap_writes_checked;
  int unsigned overlap_reads_checked;
  int unsigned overlap_poly_offsets[int];
  int unsigned overlap_err_offsets[int];

  function automatic logic [31:0] overlap_lanes(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [1:0] overlap_resp(input logic [11:0] addr);
    return (addr[11:2] <= ADDR_LAST[11:2]) ? 2'b00 : 2'b10;
  endfunction

  function automatic void overlap_model_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] lanes;
    lanes = overlap_lanes(strb);
    case (addr[11:2])
      ADDR_CRC_POLY_A[11:2]: overlap_poly_a = ((overlap_poly_a & ~lanes) | (data & lanes)) & OVERLAP_POLY_BITS;
      ADDR_CRC_POLY_B[11:2]: overlap_poly_b = ((overlap_poly_b & ~lanes) | (data & lanes)) & OVERLAP_POLY_BITS;
      ADDR_ERR_STATUS[11:2]: overlap_err    = overlap_err & ~(data & lanes);
      default: ;
    endcase
  endfunction

  // only ID, the two polynomials, ERR_STATUS and unmapped offsets are used
  function automatic logic [31:0] overlap_model_read(input logic [11:0] addr);
    case (addr[11:2])
      ADDR_ID[11:2]:         return ID_VALUE;
      ADDR_CRC_POLY_A[11:2]: return overlap_poly_a;
      ADDR_CRC_POLY_B[11:2]: return overlap_poly_b;
      ADDR_ERR_STATUS[11:2]: return overlap_err;
      default:               return '0;
    endcase
  endfunction

  function automatic logic [11:0] overlap_random_addr();
    logic [11:0] word;
    case ($urandom_range(5))
      0, 1:    word = ADDR_CRC_POLY_A;
      2:       word = ADDR_CRC_POLY_B;
      3:       word = ADDR_ERR_STATUS;
      4:       word = ADDR_ID;
      default: word = ADDR_LAST + 12'(4 * $urandom_range(1, 1011));
    endcase
    return word | 12'($urandom_range(3));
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
    if (addr[11:2] == ADDR_ERR_STATUS[11:2]) overlap_err_offsets[offset]++;
    else overlap_poly_offsets[offset]++;
  endtask

  task automatic axil_overlap(input string where);
    int unsigned addr_delays[7] = '{0, 0, 0, 4, 8, 1, 0};
    int unsigned data_delays[7] = '{0, 4, 8, 0, 0, 0, 1};
    logic [31:0] rdata;
    logic [1:0]  resp;
    logic [31:0] bits;
    int          shift;

    overlap_poly_a         = POLY_A_RESET;
    overlap_poly_b         = POLY_B_RESET;
    overlap_err            = u_scoreboard.err_bits;
    overlap_writes_checked = 0;
    overlap_reads_checked  = 0;
    overlap_poly_offsets.delete();
    overlap_err_offsets.delete();
    if ((overlap_err & OVERLAP_ERR_BITS) == '0) dzg_tb_pkg::report_error({where, ": no ERR_STATUS bit set to clear"});
    u_axil.overlap_start();

    // values at the start
    u_axil.post_read(ADDR_CRC_POLY_A, 0);
    u_axil.post_read(ADDR_CRC_POLY_B, 0);
    u_axil.post_read(ADDR_ERR_STATUS, 0);
    overlap_check({where, ", start"});

    // address and data apart, in either order, and together
    foreach (addr_delays[i]) begin
      int unsigned write;
      longint      lead;
      write = u_axil.write_addr.size();
      u_axil.post_write(ADDR_CRC_POLY_A, $urandom(), 4'hF, addr_delays[i], data_delays[i]);
      u_axil.post_read(ADDR_CRC_POLY_A, addr_delays[i] + data_delays[i] + 6);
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
      u_axil.post_write(ADDR_CRC_POLY_A, $urandom(), 4'hF, 0, 0);
      u_axil.post_write(ADDR_CRC_POLY_B, $urandom(), 4'hF, (round == 2) ? 30 : 0, (round == 1) ? 30 : 0);
      u_axil.post_write(ADDR_CRC_POLY_A, $urandom(), 4'hF, 0, 0);
      u_axil.post_read(ADDR_CRC_POLY_A, 8);
      u_axil.post_read(ADDR_CRC_POLY_B, 0);
      repeat (24) @(posedge aclk);
      if ((u_axil.aw_taken.size() != write + 1) || (u_axil.w_taken.size() != write + 1) || !s_axil_bvalid ||
          (s_axil_awvalid != (round != 2)) || (s_axil_wvalid != (round != 1))) begin
        dzg_tb_pkg::report_error($sformatf("%s: with the response of write %0d held, %0d addresses and %0d data taken, bvalid %0b, next write offered %0b%0b",
                                           where, write, u_axil.aw_taken.size() - write, u_axil.w_taken.size() - write,
                                           s_axil_bvalid, s_axil_awvalid, s_axil_wvalid));
      end
      u_axil.b_hold = 1'b0;
      u_axil.post_read(ADDR_CRC_POLY_A, 0);
      u_axil.post_read(ADDR_CRC_POLY_B, 0);
      overlap_check($sformatf("%s, response held, round %0d", where, round));
      if (test_over) return;
      u_axil.post_read(ADDR_CRC_POLY_A, 0);
      u_axil.post_read(ADDR_CRC_POLY_B, 0);
      overlap_check($sformatf("%s, after the held writes, round %0d", where, round));
      if (test_over) return;
    end

    // a read and a write of one register in the same cycle
    for (int round = 0; round < 4; round++) begin
      int unsigned write;
      int unsigned read;
      logic [11:0] addr;
      addr  = (round % 2) ? ADDR_CRC_POLY_B : ADDR_CRC_POLY_A;
      write = u_axil.write_addr.size();
      read  = u_axil.read_addr.size();
      u_axil.post_write(addr, $urandom(), 4'hF, round / 2, round / 2);
      u_axil.post_read(addr, round / 2);
      overlap_check($sformatf("%s, read and write together, round %0d", where, round));
      if (test_over) return;
      if ((u_axil.ar_taken[read] != u_axil.aw_taken[write]) || (u_axil.ar_taken[read] != u_axil.w_taken[write])) begin
        dzg_tb_pkg::report_error($sformatf("%s: read and write offered together taken in cycles %0d, %0d and %0d",
                                           where, u_axil.ar_taken[read], u_axil.aw_taken[write], u_axil.w_taken[write]));
      end
    end

    // reads around the rise of bvalid, on a polynomial and on ERR_STATUS
    for (shift = -8; shift <= 8; shift++) begin
      overlap_read_around(ADDR_CRC_POLY_B, $urandom(), shift,
                          $sformatf("%s, read %0d cycles after the write", where, shift));
      if (test_over) return;
    end
    shift = -4;
    bits  = overlap_err & OVERLAP_ERR_BITS;
    for (int bit_index = 1; bit_index < 12; bit_index++) begin
      if (!bits[bit_index]) continue;
      overlap_read_around(ADDR_ERR_STATUS, 32'h1 << bit_index, shift,
                          $sformatf("%s, ERR_STATUS bit %0d cleared %0d cycles around a read", where, bit_index, shift));
      if (test_over) return;
      shift++;
    end
    for (int offset = -OVERLAP_SPAN; offset <= OVERLAP_SPAN; offset++) begin
      if (!overlap_poly_offsets.exists(offset) || !overlap_err_offsets.exists(offset)) begin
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

    // waiting mode again
    for (int i = 0; i < 3; i++) begin
      logic [11:0] addr;
      addr = (i == 0) ? ADDR_CRC_POLY_A : (i == 1) ? ADDR_CRC_POLY_B : ADDR_ERR_STATUS;
      u_axil.read(addr, rdata, resp);
      register_checks++;
      if ((rdata !== overlap_model_read(addr)) || (resp !== 2'b00)) begin
        dzg_tb_pkg::report_error($sformatf("%s: read of %03h in waiting mode gave %08h response %0d, expected %08h",
                                           where, addr, rdata, resp, overlap_model_read(addr)));
      end
    end
    begin
      int poly_low;
      int poly_high;
      int err_low;
      int err_high;
      poly_low  = 0;
      poly_high = 0;
      err_low   = 0;
      err_high  = 0;
      foreach (overlap_poly_offsets[offset]) begin
        if (offset < poly_low) poly_low = offset;
        if (offset > poly_high) poly_high = offset;
      end
      foreach (overlap_err_offsets[offset]) begin
        if (offset < err_low) err_low = offset;
        if (offset > err_high) err_high = offset;
      end
      $display("TB overlap: %0d writes, %0d reads, reads from %0d to %0d cycles after bvalid rose on CRC_POLY_B and from %0d to %0d on ERR_STATUS",
               u_axil.write_addr.size(), u_axil.read_addr.size(), poly_low, poly_high, err_low, err_high);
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
    if ((problem == "") && (input_jobs != u_scoreboard.job_count)) begin
      problem = $sformatf("in.hex holds %0d jobs but out.hex %0d status beats", input_jobs, u_scoreboard.job_count);
    end
    if (problem != "") finish_test(problem);

    // reset, with the assertions held off until assert_edge edges after the
    // release when it is given
    if (assert_edge >= 0) $assertoff(0);
    u_dut.u_soft_reset_monitor.check_isolation = isolation;
    #1ns;
    aresetn = 1'b0;
    repeat (reset_cycles) @(posedge aclk);
    aresetn <= 1'b1;
    if (assert_edge >= 0) begin
      repeat (assert_edge) @(posedge aclk);
      $asserton(0);
      $display("TB assertions on from edge %0d after the reset release, cycle %0d", assert_edge, cycle);
    end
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
    $display("TB jobs: %0d output, %0d aborted, %0d dropped, %0d lost; %0d hard resets, %0d soft resets",
             u_scoreboard.total_output, u_scoreboard.total_aborted, u_scoreboard.total_dropped,
             u_scoreboard.total_lost, hard_resets, soft_resets);
    if (in_soft_reset) finish_test("soft reset still in force at the end");
    if (header_edge_hits < header_edge_min) begin
      finish_test($sformatf("%0d headers taken at the edge where bvalid of the soft reset write rose, %0d asked for",
                            header_edge_hits, header_edge_min));
    end
    if (isolation) begin
      $display("TB isolation: %0d datapath reset falls checked over %0d soft resets",
               u_dut.u_soft_reset_monitor.falls_checked, soft_resets);
      if ((soft_resets == 0) || (u_dut.u_soft_reset_monitor.falls_checked != soft_resets)) begin
        finish_test($sformatf("%0d datapath reset falls checked for %0d soft resets",
                              u_dut.u_soft_reset_monitor.falls_checked, soft_resets));
      end
    end
    if (rate_job >= 0) begin
      if ((rate_first < 0) || (rate_last <= rate_first)) begin
        finish_test($sformatf("input rate of packet %0d not measured", rate_job));
      end else begin
        real rate;
        rate = real'(rate_span) / real'(rate_last - rate_first);
        $display("INPUT RATE %0.4f beats per cycle over %0d beats of packet %0d (minimum %0.3f)", rate, rate_span,
                 rate_job, real'(rate_min) / 1000.0);
        if (rate * 1000.0 < real'(rate_min)) finish_test($sformatf("input rate %0.4f below %0.3f", rate,
                                                                   real'(rate_min) / 1000.0));
      end
    end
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
