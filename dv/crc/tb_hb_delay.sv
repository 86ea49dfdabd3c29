// =============================================================================
// tb_hb_delay.sv : hard-bit delay queue latency, order and drop
// =============================================================================

module tb;
  import dzg_pkg::*;

  localparam int LATENCY = 34;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   in_valid = 1'b0;
  logic      [GROUPS-1:0] in_group_en = '0;
  logic      [ ROW_W-1:0] in_row = '0;
  ext_word_t [    NW-1:0] in_data = '0;
  logic                   in_half = 1'b0;
  logic                   in_d2 = 1'b0;
  logic                   drop = 1'b0;
  logic                   drop_half = 1'b0;
  logic                   out_valid;
  logic      [GROUPS-1:0] out_group_en;
  logic      [ ROW_W-1:0] out_row;
  ext_word_t [    NW-1:0] out_data;
  logic                   out_half;

  always #1 clk = !clk;

  dzg_hb_delay #(
      .LATENCY(LATENCY)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .xbar_hbdelay_wr_valid     (in_valid),
      .xbar_hbdelay_wr_group_en  (in_group_en),
      .xbar_hbdelay_wr_row       (in_row),
      .xbar_hbdelay_wr_data      (in_data),
      .iterctl_hbdelay_wr_half   (in_half),
      .iterctl_hbdelay_wr_d2     (in_d2),
      .iterctl_hbdelay_drop      (drop),
      .iterctl_hbdelay_drop_half (drop_half),
      .hbdelay_egress_wr_valid   (out_valid),
      .hbdelay_egress_wr_group_en(out_group_en),
      .hbdelay_egress_wr_row     (out_row),
      .hbdelay_egress_wr_data    (out_data),
      .hbdelay_egress_wr_half    (out_half)
  );

  // ===========================================================================
  // Reference: each write is due LATENCY cycles after it entered, unless the
  // drop covers it in the cycle before
  // ===========================================================================

  typedef struct {
    longint            due;
    bit                half;
    bit                d2;
    logic [GROUPS-1:0] group_en;
    logic [ROW_W-1:0]  row;
    logic [NW-1:0]     hard;
  } entry_t;

  entry_t pending         [$];
  longint cycle = 0;
  int     errors = 0;
  int     written = 0;
  int     seen = 0;
  int     dropped = 0;
  bit     drop_q = 0;
  bit     drop_half_q = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (in_valid && (|in_group_en)) begin
        entry_t e;
        e.due      = cycle + longint'(LATENCY);
        e.half     = in_half;
        e.d2       = in_d2;
        e.group_en = in_group_en;
        e.row      = in_row;
        for (int l = 0; l < NW; l++) e.hard[l] = in_data[l].hard;
        pending.push_back(e);
        written++;
      end
      if (pending.size() != 0 && pending[0].due == cycle) begin
        entry_t e;
        e = pending.pop_front();
        if (drop_q && e.d2 && e.half == drop_half_q) begin
          dropped++;
          if (out_valid) begin
            $error("cycle %0d: dropped write of row %0d reached the exit", cycle, e.row);
            errors++;
          end
        end else begin
          bit bad;
          bad = !out_valid || out_group_en != e.group_en || out_row != e.row || out_half != e.half;
          for (int l = 0; l < NW; l++) bad |= out_data[l].hard !== e.hard[l];
          if (bad) begin
            $error("cycle %0d: exit valid %0d row %0d half %0d, expected row %0d half %0d", cycle,
                   out_valid, out_row, out_half, e.row, e.half);
            errors++;
          end
          seen++;
        end
      end else if (out_valid) begin
        $error("cycle %0d: write at the exit with nothing due", cycle);
        errors++;
      end
      drop_q      <= drop;
      drop_half_q <= drop_half;
    end
  end

  // ===========================================================================
  // Stimulus: half-iterations of two jobs, with drops of whole D2 runs
  // ===========================================================================

  task automatic drive_write(input bit half, input bit d2, input bit on);
    in_valid    = on;
    in_group_en = on ? GROUPS'($urandom) | GROUPS'(1) : GROUPS'($urandom);
    in_row      = ROW_W'($urandom);
    in_half     = half;
    in_d2       = d2;
    for (int l = 0; l < NW; l++) in_data[l] = ext_word_t'($urandom);
  endtask

  // a run of writes with gaps, one entry every cycle at most
  task automatic run_writes(input bit half, input bit d2, input int length);
    for (int c = 0; c < length; c++) begin
      @(negedge clk);
      drive_write(half, d2, $urandom_range(0, 3) != 0);
    end
    @(negedge clk);
    drive_write(half, d2, 1'b0);
  endtask

  task automatic job_with_drop(input bit half, input bit do_drop);
    int drop_at;
    run_writes(half, 1'b0, $urandom_range(5, 80));
    // the verdict comes before the first D2 write can leave
    drop_at = $urandom_range(0, LATENCY - 4);
    fork
      run_writes(half, 1'b1, $urandom_range(20, 120));
      if (do_drop) begin
        repeat (drop_at) @(negedge clk);
        drop      = 1'b1;
        drop_half = half;
      end
    join
    repeat (LATENCY + 2) @(negedge clk);
    drop = 1'b0;
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hb_delay";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int n = 0; n < 40; n++) begin
      job_with_drop(n[0], 1'($urandom_range(0, 1)));
      // the next job's first D1 may follow at once
      if ($urandom_range(0, 1) != 0) run_writes(!n[0], 1'b0, $urandom_range(1, 30));
    end
    repeat (LATENCY + 4) @(negedge clk);

    $display("tb_hb_delay: %0d writes, %0d left the queue, %0d dropped", written, seen, dropped);
    if (seen + dropped != written || dropped == 0 || seen == 0 || pending.size() != 0) begin
      $error("%0d writes, %0d left, %0d dropped, %0d pending", written, seen, dropped,
             pending.size());
      errors++;
    end
    if (errors != 0) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule
