// =============================================================================
// dzg_ram_tb.sv : random test of the RAM wrappers
// =============================================================================

module dzg_ram_tb;

  localparam int SpShapes = 3;
  localparam int RfShapes = 7;
  localparam int SpDepth[SpShapes] = '{36, 144, 288};
  localparam int SpWidth[SpShapes] = '{96, 96, 96};
  localparam int RfDepth[RfShapes] = '{24, 96, 192, 192, 768, 1536, 48};
  localparam int RfWidth[RfShapes] = '{392, 392, 196, 112, 112, 56, 20};

  logic clk;
  logic start;
  logic [SpShapes-1:0] sp_done;
  logic [RfShapes-1:0] rf_done;
  int sp_checks[SpShapes];
  int sp_errors[SpShapes];
  int rf_checks[RfShapes];
  int rf_errors[RfShapes];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar s = 0; s < SpShapes; s++) begin : g_sp
    dzg_ram_sp_harness #(
        .DEPTH(SpDepth[s]),
        .WIDTH(SpWidth[s])
    ) u_harness (
        .clk   (clk),
        .start (start),
        .done  (sp_done[s]),
        .checks(sp_checks[s]),
        .errors(sp_errors[s])
    );
  end

  for (genvar s = 0; s < RfShapes; s++) begin : g_rf
    dzg_ram_1r1w_harness #(
        .DEPTH(RfDepth[s]),
        .WIDTH(RfWidth[s])
    ) u_harness (
        .clk   (clk),
        .start (start),
        .done  (rf_done[s]),
        .checks(rf_checks[s]),
        .errors(rf_errors[s])
    );
  end

  initial begin
    int total_checks;
    int total_errors;
    start = 1'b0;
    repeat (4) @(posedge clk);
    start <= 1'b1;
    wait (&sp_done && &rf_done);
    @(posedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int s = 0; s < SpShapes; s++) begin
      $display("ram_sp   %4d x %3d: %0d checks, %0d errors", SpDepth[s], SpWidth[s], sp_checks[s],
               sp_errors[s]);
      total_checks += sp_checks[s];
      total_errors += sp_errors[s];
    end
    for (int s = 0; s < RfShapes; s++) begin
      $display("ram_1r1w %4d x %3d: %0d checks, %0d errors", RfDepth[s], RfWidth[s], rf_checks[s],
               rf_errors[s]);
      total_checks += rf_checks[s];
      total_errors += rf_errors[s];
    end
    if (total_errors != 0 || total_checks < 1000 * (SpShapes + RfShapes)) begin
      $error("FAIL: %0d errors in %0d checks", total_errors, total_checks);
    end else begin
      $display("PASS: %0d checks", total_checks);
    end
    $finish;
  end

endmodule
