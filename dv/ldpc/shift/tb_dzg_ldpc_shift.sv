// =============================================================================
// tb_dzg_ldpc_shift.sv : rotator test against a behavioural rotation
// =============================================================================

module tb_dzg_ldpc_shift;

  import dzg_ldpc_pkg::*;

  // SWEEP = 1 runs every z up to LANES with every delta, ROUNDS times over.
  // SWEEP = 0 runs ITEMS words with random lifting sizes of 3GPP TS 38.212,
  // Table 5.3.2-1.
  parameter int LANES     = 8;
  parameter int LANE_BITS = 8;
  parameter int SWEEP     = 1;
  parameter int ROUNDS    = 6;
  parameter int ITEMS     = 3000;

  localparam int WordW      = LANES * LANE_BITS;
  localparam int ResetWait  = 4;
  localparam int MaxReports = 10;

  typedef logic [LANES-1:0][LANE_BITS-1:0] word_t;

  typedef struct {
    int    z;
    int    delta;
    word_t data;
  } item_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic               clk;
  logic               rst_n;
  logic               in_valid;
  logic [SHIFT_W-1:0] in_delta;
  logic [    Z_W-1:0] in_z;
  logic [  WordW-1:0] in_data;
  logic               out_valid;
  logic [  WordW-1:0] out_data;

  dzg_ldpc_shift #(
      .LANES    (LANES),
      .LANE_BITS(LANE_BITS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_delta (in_delta),
      .in_z     (in_z),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic word_t rotate(input item_t item);
    rotate = '0;
    for (int i = 0; i < item.z; i++) begin
      rotate[i] = item.data[(i + item.delta) % item.z];
    end
  endfunction

  function automatic word_t random_word();
    for (int i = 0; i < LANES; i++) begin
      random_word[i] = LANE_BITS'($urandom);
    end
  endfunction

  // ===========================================================================
  // Stimulus lists
  // ===========================================================================

  item_t items[$];
  int    nr_sizes[$];
  bit    seen[int][int];

  function automatic void build_sweep();
    for (int round = 0; round < ROUNDS; round++) begin
      for (int z = 1; z <= LANES; z++) begin
        for (int delta = 0; delta < z; delta++) begin
          items.push_back('{z: z, delta: delta, data: random_word()});
        end
      end
    end
  endfunction

  function automatic void build_random();
    int base[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    foreach (base[b]) begin
      for (int z = base[b]; z <= 384; z *= 2) begin
        if (z <= LANES) nr_sizes.push_back(z);
      end
    end
    for (int n = 0; n < ITEMS; n++) begin
      item_t item;
      int    pick;
      item.z = nr_sizes[$urandom_range(nr_sizes.size() - 1)];
      pick   = $urandom_range(9);
      case (pick)
        0:       item.delta = 0;
        1:       item.delta = item.z - 1;
        default: item.delta = $urandom_range(item.z - 1);
      endcase
      item.data = random_word();
      items.push_back(item);
    end
  endfunction

  // ===========================================================================
  // Drive and check, inputs and outputs at the falling edge
  // ===========================================================================

  word_t expect_at[int];
  int    sent;
  int    checked;
  int    errors;
  int    cycle;

  task automatic drive_idle();
    in_valid = 1'b0;
    in_delta = SHIFT_W'($urandom);
    in_z     = Z_W'($urandom);
    in_data  = random_word();
  endtask

  task automatic check_outputs();
    if (expect_at.exists(cycle)) begin
      if (out_valid !== 1'b1) begin
        errors++;
        if (errors <= MaxReports) $display("cycle %0d: out_valid %b, expected 1", cycle, out_valid);
      end else if (out_data !== WordW'(expect_at[cycle])) begin
        errors++;
        if (errors <= MaxReports) begin
          $display("cycle %0d: out_data %h, expected %h", cycle, out_data, expect_at[cycle]);
        end
      end
      checked++;
      expect_at.delete(cycle);
    end else if (out_valid !== 1'b0) begin
      errors++;
      if (errors <= MaxReports) $display("cycle %0d: out_valid %b, expected 0", cycle, out_valid);
    end
  endtask

  initial begin
    string name;
    string reason;
    bit    complete;

    if (!$value$plusargs("TEST=%s", name)) name = "ldpc_shift";
    if (SWEEP != 0) build_sweep();
    else build_random();
    $display("%0d lanes of %0d bits, %0d words", LANES, LANE_BITS, items.size());

    errors  = 0;
    sent    = 0;
    checked = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    drive_idle();
    repeat (ResetWait) @(negedge clk);
    rst_n = 1'b1;

    while (items.size() > 0 || expect_at.size() > 0) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      if (items.size() > 0 && $urandom_range(3) != 0) begin
        automatic item_t item = items.pop_front();
        in_valid = 1'b1;
        in_delta = SHIFT_W'(item.delta);
        in_z     = Z_W'(item.z);
        in_data  = WordW'(item.data);
        expect_at[cycle+SHIFT_LAT] = rotate(item);
        seen[item.z][item.delta] = 1'b1;
        sent++;
      end else begin
        drive_idle();
      end
    end

    repeat (2 * SHIFT_LAT) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end

    // the sweep must have reached every pair, the random run every size
    complete = 1'b1;
    if (SWEEP != 0) begin
      for (int z = 1; z <= LANES; z++) begin
        for (int delta = 0; delta < z; delta++) begin
          if (!seen.exists(z) || !seen[z].exists(delta)) complete = 1'b0;
        end
      end
    end else begin
      foreach (nr_sizes[s]) begin
        if (!seen.exists(nr_sizes[s])) complete = 1'b0;
      end
      if (nr_sizes.size() == 0) complete = 1'b0;
    end

    if (errors != 0) begin
      reason = $sformatf("%0d mismatches in %0d words", errors, checked);
    end else if (checked != sent || sent == 0) begin
      reason = $sformatf("%0d words sent, %0d checked", sent, checked);
    end else if (!complete) begin
      reason = "not every size and delta was driven";
    end

    if (reason.len() == 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $error("TEST %s FAIL: %s", name, reason);
    end
    $finish;
  end

endmodule
