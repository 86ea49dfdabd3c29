// =============================================================================
// tb_regs.sv : register unit testbench
// =============================================================================

module tb;
  import dzg_pkg::*;

  // ===========================================================================
  // Clock, resets and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic hard_rst_n;
  logic rst_n;
  logic request_d_q;
  logic datapath_arst_n;
  logic rst_meta_q;
  logic rst_sync_q;

  always #1.302 clk = ~clk;

  logic                s_axil_awvalid = 1'b0;
  logic                s_axil_awready;
  logic    [     11:0] s_axil_awaddr = '0;
  logic    [      2:0] s_axil_awprot = '0;
  logic                s_axil_wvalid = 1'b0;
  logic                s_axil_wready;
  logic    [     31:0] s_axil_wdata = '0;
  logic    [      3:0] s_axil_wstrb = '0;
  logic                s_axil_bvalid;
  logic                s_axil_bready = 1'b0;
  logic    [      1:0] s_axil_bresp;
  logic                s_axil_arvalid = 1'b0;
  logic                s_axil_arready;
  logic    [     11:0] s_axil_araddr = '0;
  logic    [      2:0] s_axil_arprot = '0;
  logic                s_axil_rvalid;
  logic                s_axil_rready = 1'b0;
  logic    [     31:0] s_axil_rdata;
  logic    [      1:0] s_axil_rresp;
  logic                regs_all_soft_reset;
  logic    [CRC_W-1:0] regs_ingress_poly_a;
  logic    [CRC_W-1:0] regs_ingress_poly_b;
  logic                ingress_regs_hdr_accepted = 1'b0;
  logic                ingress_regs_in_packet = 1'b0;
  logic                egress_regs_status_valid = 1'b0;
  status_t             egress_regs_status = '0;
  logic                egress_regs_out_packet = 1'b0;
  logic                iterctl_regs_busy = 1'b0;

  // datapath reset as built at the top level, the clear a cycle behind the
  // request
  always @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) request_d_q <= 1'b0;
    else request_d_q <= regs_all_soft_reset;
  end

  assign datapath_arst_n = hard_rst_n && !(regs_all_soft_reset && request_d_q);

  always @(posedge clk or negedge datapath_arst_n) begin
    if (!datapath_arst_n) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n = rst_sync_q;

  dzg_regs u_dut (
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
      .regs_ingress_poly_a      (regs_ingress_poly_a),
      .regs_ingress_poly_b      (regs_ingress_poly_b),
      .ingress_regs_hdr_accepted(ingress_regs_hdr_accepted),
      .ingress_regs_in_packet   (ingress_regs_in_packet),
      .egress_regs_status_valid (egress_regs_status_valid),
      .egress_regs_status       (egress_regs_status),
      .egress_regs_out_packet   (egress_regs_out_packet),
      .iterctl_regs_busy        (iterctl_regs_busy)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(string what, logic [31:0] got, logic [31:0] expected);
    checks++;
    if (got !== expected) begin
      $error("%s: got %h, expected %h", what, got, expected);
      errors++;
    end
  endtask

  // ===========================================================================
  // Specification values
  // ===========================================================================

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ===========================================================================
  // Register header
  // ===========================================================================

  logic [31:0] hdr[string];

  task automatic load_header(string path);
    int    fd;
    string name;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open header dump %s", path);
      errors++;
      return;
    end
    while ($fscanf(fd, "%s %h\n", name, value) == 2) hdr[name] = value;
    $fclose(fd);
    checks++;
    if (hdr.size() < 30) begin
      $error("header dump has %0d entries", hdr.size());
      errors++;
    end
  endtask

  function automatic logic [11:0] offset(string name);
    if (!hdr.exists(name)) begin
      $error("header has no %s", name);
      return 12'hFFC;
    end
    return hdr[name][11:0];
  endfunction

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  int resp_delay_max = 3;

  // Every channel is driven on the falling edge and sampled for ready there,
  // since ready only changes on the rising edge.
  task automatic send_aw(logic [11:0] addr);
    bit done;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    do begin
      done = s_axil_awready;
      @(negedge clk);
    end while (!done);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 12'($urandom());
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb);
    bit done;
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    do begin
      done = s_axil_wready;
      @(negedge clk);
    end while (!done);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = $urandom();
  endtask

  task automatic send_ar(logic [11:0] addr);
    bit done;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do begin
      done = s_axil_arready;
      @(negedge clk);
    end while (!done);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'($urandom());
  endtask

  task automatic recv_b(output logic [1:0] resp);
    bit done;
    do begin
      s_axil_bready = ($urandom_range(0, resp_delay_max) == 0);
      done          = s_axil_bvalid && s_axil_bready;
      resp          = s_axil_bresp;
      @(negedge clk);
    end while (!done);
    s_axil_bready = 1'b0;
  endtask

  task automatic recv_r(output logic [31:0] data, output logic [1:0] resp);
    bit done;
    do begin
      s_axil_rready = ($urandom_range(0, resp_delay_max) == 0);
      done          = s_axil_rvalid && s_axil_rready;
      data          = s_axil_rdata;
      resp          = s_axil_rresp;
      @(negedge clk);
    end while (!done);
    s_axil_rready = 1'b0;
  endtask

  // order: 0 together, 1 address first, 2 data first
  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       logic [1:0] expected = OKAY, int order = -1);
    logic [1:0] resp;
    if (order < 0) order = $urandom_range(0, 2);
    fork
      begin
        if (order == 2) repeat ($urandom_range(1, 4)) @(negedge clk);
        send_aw(addr);
      end
      begin
        if (order == 1) repeat ($urandom_range(1, 4)) @(negedge clk);
        send_w(data, strb);
      end
    join
    recv_b(resp);
    check($sformatf("bresp of write %h", addr), 32'(resp), 32'(expected));
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data,
                      input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    send_ar(addr);
    recv_r(data, resp);
    check($sformatf("rresp of read %h", addr), 32'(resp), 32'(expected));
  endtask

  task automatic read_check(string what, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    read(addr, data);
    check(what, data, expected);
  endtask

  // ===========================================================================
  // Block events
  // ===========================================================================

  task automatic status_beat(int err, bit aborted, bit checked, bit pass);
    egress_regs_status             = '0;
    egress_regs_status.err         = err_e'(err);
    egress_regs_status.aborted     = aborted;
    egress_regs_status.crc_checked = checked;
    egress_regs_status.crc_pass    = pass;
    egress_regs_status_valid       = 1'b1;
    @(negedge clk);
    egress_regs_status_valid = 1'b0;
    egress_regs_status       = status_t'({$urandom(), $urandom()});
  endtask

  task automatic headers(int n);
    repeat (n) begin
      ingress_regs_hdr_accepted = 1'b1;
      @(negedge clk);
      ingress_regs_hdr_accepted = 1'b0;
    end
  endtask

  task automatic counters_check(string what, int jin, int jout, int jerr, int jab, int fails);
    read_check({what, " JOBS_IN"}, offset("JOBS_IN_OFFSET"), jin);
    read_check({what, " JOBS_OUT"}, offset("JOBS_OUT_OFFSET"), jout);
    read_check({what, " JOBS_ERR"}, offset("JOBS_ERR_OFFSET"), jerr);
    read_check({what, " JOBS_ABORTED"}, offset("JOBS_ABORTED_OFFSET"), jab);
    read_check({what, " CRC_FAILS"}, offset("CRC_FAILS_OFFSET"), fails);
  endtask

  task automatic clear_counters();
    write(offset("CTRL_OFFSET"), hdr["CTRL_CLEAR_COUNTERS"]);
    counters_check("after clear", 0, 0, 0, 0, 0);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    read_check("ID", offset("ID_OFFSET"), 32'h445A_4754);
    read_check("ID header", offset("ID_OFFSET"), hdr["ID_RESET"]);
    read_check("VERSION", offset("VERSION_OFFSET"), 32'h0001_0000);
    read_check("VERSION header", offset("VERSION_OFFSET"), hdr["VERSION_RESET"]);
    read_check("CONFIG", offset("CONFIG_OFFSET"), 32'(NW) & hdr["CONFIG_WORKERS_MASK"]);
    read_check("CTRL", offset("CTRL_OFFSET"), hdr["CTRL_RESET"]);
    read_check("STATUS", offset("STATUS_OFFSET"), hdr["STATUS_RESET"]);
    read_check("CRC_POLY_A", offset("CRC_POLY_A_OFFSET"), 32'h0086_4CFB);
    read_check("CRC_POLY_A header", offset("CRC_POLY_A_OFFSET"), hdr["CRC_POLY_A_RESET"]);
    read_check("CRC_POLY_B", offset("CRC_POLY_B_OFFSET"), 32'h0080_0063);
    read_check("CRC_POLY_B header", offset("CRC_POLY_B_OFFSET"), hdr["CRC_POLY_B_RESET"]);
    read_check("ERR_STATUS", offset("ERR_STATUS_OFFSET"), hdr["ERR_STATUS_RESET"]);
    counters_check("reset", 0, 0, 0, 0, 0);
    check("poly A port", 32'(regs_ingress_poly_a), 32'h0086_4CFB);
    check("poly B port", 32'(regs_ingress_poly_b), 32'h0080_0063);
    check("soft reset port", 32'(regs_all_soft_reset), 0);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    string ro[$] = '{
        "ID",
        "VERSION",
        "CONFIG",
        "STATUS",
        "JOBS_IN",
        "JOBS_OUT",
        "JOBS_ERR",
        "JOBS_ABORTED",
        "CRC_FAILS"
    };

    // read-only registers answer OKAY and keep their value
    foreach (ro[i]) begin
      read(offset({ro[i], "_OFFSET"}), data);
      write(offset({ro[i], "_OFFSET"}), 32'hFFFF_FFFF);
      read_check({ro[i], " after write"}, offset({ro[i], "_OFFSET"}), data);
    end

    // read-write polynomials, reserved bits read zero
    write(offset("CRC_POLY_A_OFFSET"), 32'hFFFF_FFFF);
    read_check("POLY_A ones", offset("CRC_POLY_A_OFFSET"), hdr["CRC_POLY_MASK"]);
    write(offset("CRC_POLY_B_OFFSET"), 32'h1234_5678);
    read_check("POLY_B value", offset("CRC_POLY_B_OFFSET"), 32'h0034_5678);
    check("poly A port", 32'(regs_ingress_poly_a), 32'h00FF_FFFF);
    check("poly B port", 32'(regs_ingress_poly_b), 32'h0034_5678);

    // CTRL: clear_counters reads 0, reserved bits 0
    write(offset("CTRL_OFFSET"), 32'hFFFF_FFFE);
    read_check("CTRL clear reads 0", offset("CTRL_OFFSET"), 32'h0);

    // ERR_STATUS: writes of ones to clear bits do nothing
    write(offset("ERR_STATUS_OFFSET"), 32'hFFFF_FFFF);
    read_check("ERR_STATUS W1C on zero", offset("ERR_STATUS_OFFSET"), 32'h0);
  endtask

  task automatic test_wstrb();
    write(offset("CRC_POLY_A_OFFSET"), 32'h0000_0000);
    write(offset("CRC_POLY_A_OFFSET"), 32'hAABB_CCDD, 4'b0001);
    read_check("strb 0001", offset("CRC_POLY_A_OFFSET"), 32'h0000_00DD);
    write(offset("CRC_POLY_A_OFFSET"), 32'hAABB_CCDD, 4'b0010);
    read_check("strb 0010", offset("CRC_POLY_A_OFFSET"), 32'h0000_CCDD);
    write(offset("CRC_POLY_A_OFFSET"), 32'h1122_3344, 4'b0100);
    read_check("strb 0100", offset("CRC_POLY_A_OFFSET"), 32'h0022_CCDD);
    write(offset("CRC_POLY_A_OFFSET"), 32'hFFFF_FFFF, 4'b1000);
    read_check("strb 1000", offset("CRC_POLY_A_OFFSET"), 32'h0022_CCDD);
    write(offset("CRC_POLY_A_OFFSET"), 32'h5566_7788, 4'b0000);
    read_check("strb 0000", offset("CRC_POLY_A_OFFSET"), 32'h0022_CCDD);
    write(offset("CRC_POLY_A_OFFSET"), 32'h0086_4CFB, 4'b0111);

    // CTRL byte 0 only
    write(offset("CTRL_OFFSET"), hdr["CTRL_SOFT_RESET"], 4'b1110);
    check("soft reset without strobe", 32'(regs_all_soft_reset), 0);
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    logic [11:0] bad  [$] = '{12'h034, 12'h038, 12'h040, 12'h100, 12'h800, 12'hFFC};
    foreach (bad[i]) begin
      write(bad[i], 32'hFFFF_FFFF, 4'hF, SLVERR);
      read(bad[i], data, SLVERR);
      check($sformatf("read of unmapped %h", bad[i]), data, 0);
    end
    // the two low address bits are ignored
    read_check("ID at 0x001", 12'h001, 32'h445A_4754);
    read_check("ID at 0x003", 12'h003, 32'h445A_4754);
    write(offset("CRC_POLY_B_OFFSET") | 12'h2, 32'h0000_0063);
    read_check("POLY_B via 0x01A", offset("CRC_POLY_B_OFFSET"), 32'h0000_0063);
    write(offset("CRC_POLY_B_OFFSET"), 32'h0080_0063);
    read(12'h033, data, OKAY);
    read(12'h034, data, SLVERR);
    read(12'h030, data, OKAY);
  endtask

  // Runs one event exactly in the cycle the next write takes effect
  task automatic write_with_event(logic [11:0] addr, logic [31:0] data, int kind, int err);
    fork
      write(addr, data);
      begin
        while (!u_dut.write_commit) @(negedge clk);
        if (kind == 0) begin
          status_beat(err, err == 11, 0, 0);
        end else begin
          ingress_regs_hdr_accepted      = 1'b1;
          egress_regs_status_valid       = 1'b1;
          egress_regs_status             = '0;
          egress_regs_status.err         = err_e'(err);
          egress_regs_status.crc_checked = 1'b1;
          @(negedge clk);
          ingress_regs_hdr_accepted = 1'b0;
          egress_regs_status_valid  = 1'b0;
        end
      end
    join
  endtask

  task automatic test_w1c();
    // set bits 1, 5, 10 and 11
    status_beat(1, 0, 0, 0);
    status_beat(5, 0, 0, 0);
    status_beat(10, 0, 0, 0);
    status_beat(11, 1, 0, 0);
    read_check("ERR_STATUS set", offset("ERR_STATUS_OFFSET"),
               hdr["ERR_STATUS_K"] | 32'h20 | hdr["ERR_STATUS_LONG"] | hdr["ERR_STATUS_ABORTED"]);
    write(offset("ERR_STATUS_OFFSET"), 32'h0000_0020);
    read_check("ERR_STATUS clear 5", offset("ERR_STATUS_OFFSET"), 32'h0000_0C02);
    // byte 1 not strobed: bits 10 and 11 stay
    write(offset("ERR_STATUS_OFFSET"), 32'hFFFF_FFFF, 4'b0001);
    read_check("ERR_STATUS clear byte 0", offset("ERR_STATUS_OFFSET"), 32'h0000_0C00);
    // set and clear of bit 10 in the same cycle: set wins
    write_with_event(offset("ERR_STATUS_OFFSET"), 32'h0000_0C00, 0, 10);
    read_check("ERR_STATUS set wins", offset("ERR_STATUS_OFFSET"), 32'h0000_0400);
    write(offset("ERR_STATUS_OFFSET"), 32'hFFFF_FFFF);
    read_check("ERR_STATUS all clear", offset("ERR_STATUS_OFFSET"), 32'h0);
    for (int e = 1; e <= 11; e++) begin
      status_beat(e, e == 11, 0, 0);
      read_check($sformatf("ERR_STATUS code %0d", e), offset("ERR_STATUS_OFFSET"), 32'(1) << e);
      write(offset("ERR_STATUS_OFFSET"), 32'(1) << e);
    end
    status_beat(0, 0, 1, 1);
    read_check("ERR_STATUS code 0", offset("ERR_STATUS_OFFSET"), 32'h0);
  endtask

  task automatic test_counters();
    clear_counters();
    headers(5);
    status_beat(0, 0, 1, 1);  // pass
    status_beat(0, 0, 1, 0);  // CRC fail
    status_beat(0, 0, 0, 0);  // unchecked
    status_beat(3, 0, 0, 0);  // rejected
    status_beat(10, 0, 0, 0);  // rejected
    status_beat(11, 1, 0, 0);  // aborted
    counters_check("events", 5, 6, 2, 1, 1);

    // same-cycle events and clear: the clear wins
    write_with_event(offset("CTRL_OFFSET"), hdr["CTRL_CLEAR_COUNTERS"], 1, 2);
    counters_check("clear with events", 0, 0, 0, 0, 0);

    // event in the cycle after the clear is counted
    fork
      write(offset("CTRL_OFFSET"), hdr["CTRL_CLEAR_COUNTERS"]);
      begin
        while (!u_dut.write_commit) @(negedge clk);
        @(negedge clk);
        headers(1);
      end
    join
    counters_check("event after clear", 1, 0, 0, 0, 0);
    clear_counters();
  endtask

  task automatic test_status_bits();
    iterctl_regs_busy = 1'b1;
    @(negedge clk);
    read_check("STATUS busy", offset("STATUS_OFFSET"), hdr["STATUS_BUSY"]);
    iterctl_regs_busy      = 1'b0;
    ingress_regs_in_packet = 1'b1;
    @(negedge clk);
    read_check("STATUS in packet", offset("STATUS_OFFSET"), hdr["STATUS_IN_PACKET"]);
    ingress_regs_in_packet = 1'b0;
    egress_regs_out_packet = 1'b1;
    @(negedge clk);
    read_check("STATUS out packet", offset("STATUS_OFFSET"), hdr["STATUS_OUT_PACKET"]);
    egress_regs_out_packet = 1'b0;
    @(negedge clk);
    read_check("STATUS idle", offset("STATUS_OFFSET"), 32'h0);
  endtask

  task automatic test_soft_reset();
    // start from an empty block so that every job is accounted for
    hard_reset_pulse();
    repeat (3) @(negedge clk);

    // five jobs in, one out, the second one has its packet open
    headers(5);
    status_beat(0, 0, 0, 0);
    egress_regs_out_packet = 1'b1;
    write(offset("CTRL_OFFSET"), hdr["CTRL_SOFT_RESET"]);
    check("soft reset port", 32'(regs_all_soft_reset), 1);
    repeat (4) @(negedge clk);
    check("datapath reset", 32'(rst_n), 0);

    // the busy flag of a datapath in reset is not read
    iterctl_regs_busy = 1'b1;
    read_check("STATUS in soft reset", offset("STATUS_OFFSET"),
               hdr["STATUS_SOFT_RESET"] | hdr["STATUS_OUT_PACKET"]);
    iterctl_regs_busy = 1'b0;
    read_check("CTRL soft reset", offset("CTRL_OFFSET"), hdr["CTRL_SOFT_RESET"]);
    read_check("POLY_A kept", offset("CRC_POLY_A_OFFSET"), 32'h0086_4CFB);
    counters_check("dropped", 5, 1, 0, 3, 0);

    // the open packet ends with its aborted status beat
    egress_regs_out_packet = 1'b0;
    status_beat(11, 1, 0, 0);
    repeat (3) @(negedge clk);
    counters_check("aborted beat", 5, 2, 0, 4, 0);
    write(offset("CTRL_OFFSET"), 32'h0);
    repeat (4) @(negedge clk);
    check("datapath out of reset", 32'(rst_n), 1);
    read_check("STATUS after soft reset", offset("STATUS_OFFSET"), 32'h0);

    // no jobs left: a second soft reset drops nothing
    write(offset("CTRL_OFFSET"), hdr["CTRL_SOFT_RESET"]);
    repeat (4) @(negedge clk);
    write(offset("CTRL_OFFSET"), 32'h0);
    repeat (4) @(negedge clk);
    counters_check("second soft reset", 5, 2, 0, 4, 0);

    // two jobs, nothing open: both are dropped
    headers(2);
    write(offset("CTRL_OFFSET"), hdr["CTRL_SOFT_RESET"]);
    repeat (4) @(negedge clk);
    write(offset("CTRL_OFFSET"), 32'h0);
    repeat (4) @(negedge clk);
    counters_check("third soft reset", 7, 2, 0, 6, 0);
    read_check("ERR_STATUS aborted", offset("ERR_STATUS_OFFSET"), hdr["ERR_STATUS_ABORTED"]);
    write(offset("ERR_STATUS_OFFSET"), 32'hFFFF_FFFF);
    clear_counters();
  endtask

  task automatic test_simultaneous();
    logic [31:0] data;
    // write and read of the same register in one cycle: the read sees the old value
    write(offset("CRC_POLY_B_OFFSET"), 32'h0011_1111);
    fork
      write(offset("CRC_POLY_B_OFFSET"), 32'h0022_2222, 4'hF, OKAY, 0);
      read(offset("CRC_POLY_B_OFFSET"), data);
    join
    check("read in the write cycle", data, 32'h0011_1111);
    read_check("read after the write", offset("CRC_POLY_B_OFFSET"), 32'h0022_2222);

    // back-to-back writes and reads without gaps
    resp_delay_max = 0;
    for (int i = 0; i < 8; i++) begin
      write(offset("CRC_POLY_A_OFFSET"), 32'(i * 32'h0001_0101), 4'hF, OKAY, i % 3);
    end
    read_check("back-to-back last", offset("CRC_POLY_A_OFFSET"), 32'h0007_0707);
    for (int i = 0; i < 8; i++) read_check("back-to-back read", offset("ID_OFFSET"), 32'h445A_4754);

    // concurrent streams of writes and reads
    fork
      for (int i = 0; i < 20; i++) write(offset("CRC_POLY_A_OFFSET"), 32'(i));
      for (int i = 0; i < 20; i++) read_check("concurrent ID", offset("ID_OFFSET"), 32'h445A_4754);
    join
    read_check("concurrent last", offset("CRC_POLY_A_OFFSET"), 32'd19);
    resp_delay_max = 3;
    write(offset("CRC_POLY_A_OFFSET"), 32'h0086_4CFB);
    write(offset("CRC_POLY_B_OFFSET"), 32'h0080_0063);
  endtask

  task automatic hard_reset_pulse();
    hard_rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check("awready in reset", 32'(s_axil_awready), 0);
      check("wready in reset", 32'(s_axil_wready), 0);
      check("arready in reset", 32'(s_axil_arready), 0);
      check("bvalid in reset", 32'(s_axil_bvalid), 0);
      check("rvalid in reset", 32'(s_axil_rvalid), 0);
    end
    hard_rst_n = 1'b1;
  endtask

  task automatic test_reset_mid_transaction();
    logic [31:0] data;

    // address accepted, data never sent, then a reset
    write(offset("CRC_POLY_A_OFFSET"), 32'h0055_5555);
    send_aw(offset("CRC_POLY_A_OFFSET"));
    repeat (2) @(negedge clk);
    hard_reset_pulse();

    // access in the first cycle after reset
    fork
      write(offset("CRC_POLY_B_OFFSET"), 32'h0012_3456, 4'hF, OKAY, 0);
      read(offset("CRC_POLY_A_OFFSET"), data);
    join
    check("POLY_A after reset", data, 32'h0086_4CFB);
    read_check("POLY_B written after reset", offset("CRC_POLY_B_OFFSET"), 32'h0012_3456);

    // response pending at reset
    fork
      begin
        send_aw(offset("CRC_POLY_A_OFFSET"));
      end
      begin
        send_w(32'h0000_0001, 4'hF);
      end
    join
    repeat (3) @(negedge clk);
    check("bvalid pending", 32'(s_axil_bvalid), 1);
    send_ar(offset("ID_OFFSET"));
    hard_reset_pulse();
    @(negedge clk);
    check("bvalid after reset", 32'(s_axil_bvalid), 0);
    check("rvalid after reset", 32'(s_axil_rvalid), 0);
    test_reset_values();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  string header_path;
  string test_name;

  initial begin
    // a falling edge starts the reset whatever the initial state
    hard_rst_n = 1'b1;
    #0.1;
    hard_rst_n = 1'b0;
    if (!$value$plusargs("header=%s", header_path)) header_path = "regs_header.txt";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    load_header(header_path);

    // first cycle after reset: requests already waiting
    repeat (3) @(negedge clk);
    fork
      read_check("ID in the first cycle", offset("ID_OFFSET"), 32'h445A_4754);
      begin
        @(negedge clk);
        hard_rst_n = 1'b1;
      end
    join

    test_reset_values();
    test_access_types();
    test_wstrb();
    test_slverr();
    test_w1c();
    test_counters();
    test_status_bits();
    test_soft_reset();
    test_simultaneous();
    test_reset_mid_transaction();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST regs PASS");
    else $error("TEST regs FAIL %0d errors", errors);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint cycle = 0;
  longint watchdog_cycles = 20_000;

  initial void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_cycles) begin
      $display("TEST %s FAIL: watchdog", test_name);
      $fatal(1, "no verdict after %0d cycles", cycle);
    end
  end

endmodule
