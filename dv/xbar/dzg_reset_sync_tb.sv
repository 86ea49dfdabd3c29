// =============================================================================
// dzg_reset_sync_tb.sv : assert and release timing of the reset synchronizer
// =============================================================================

module dzg_reset_sync_tb;

  localparam int Trials = 200;

  logic clk;
  logic arst_n;
  logic rst_n;
  int   errors;
  int   checks;

  dzg_reset_sync u_dut (
      .clk   (clk),
      .arst_n(arst_n),
      .rst_n (rst_n)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic expect_rst(logic value, string what);
    checks++;
    if (rst_n !== value) begin
      errors++;
      $error("%s: rst_n %b, expected %b", what, rst_n, value);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    arst_n = 1'b0;
    #1;
    expect_rst(1'b0, "power-up");
    repeat (3) @(posedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      // release away from the edge, then count edges
      repeat ($urandom_range(1, 3)) #1;
      arst_n = 1'b1;
      @(posedge clk);
      #1;
      expect_rst(1'b0, "one edge after release");
      @(posedge clk);
      #1;
      expect_rst(1'b1, "two edges after release");
      repeat ($urandom_range(0, 5)) @(posedge clk);

      // assert between edges, without waiting for the clock
      repeat ($urandom_range(1, 3)) #1;
      arst_n = 1'b0;
      #1;
      expect_rst(1'b0, "asynchronous assert");
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #1;
      expect_rst(1'b0, "held in reset");
    end

    if (errors != 0 || checks != 1 + 4 * Trials) begin
      $error("FAIL: %0d errors in %0d checks", errors, checks);
    end else begin
      $display("PASS: %0d checks", checks);
    end
    $finish;
  end

endmodule
