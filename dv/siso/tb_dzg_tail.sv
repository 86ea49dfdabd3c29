// =============================================================================
// tb_dzg_tail.sv : tail vector unit testbench
// =============================================================================

// verilator lint_off DECLFILENAME
module tb_tail;
  // verilator lint_on DECLFILENAME
  import dzg_pkg::*;

  // start pulse to ready, in cycles
  localparam int MaxLat = 8;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 iterctl_tail_start;
  logic                                 iterctl_tail_half;
  logic     [1:0][TAILS-1:0][LLR_W-1:0] llrbuf_tail_tails;
  nii_vec_t [1:0]                       tail_siso_beta;
  logic                                 tail_iterctl_ready;

  dzg_tail u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .iterctl_tail_start(iterctl_tail_start),
      .iterctl_tail_half (iterctl_tail_half),
      .llrbuf_tail_tails (llrbuf_tail_tails),
      .tail_siso_beta    (tail_siso_beta),
      .tail_iterctl_ready(tail_iterctl_ready)
  );

  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int fd;
  int errors;
  int checks;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  initial begin
    string    path;
    int       jobs;
    nii_vec_t expected[2];

    errors = 0;
    checks = 0;
    if (!$value$plusargs("vectors=%s", path)) path = "tail_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    rst_n              = 1'b0;
    iterctl_tail_start = 1'b0;
    iterctl_tail_half  = 1'b0;
    llrbuf_tail_tails  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    jobs = read_int();
    for (int job = 0; job < jobs; job++) begin
      int latency;
      iterctl_tail_half = 1'(read_int());
      for (int stored = 0; stored < 2; stored++) begin
        for (int i = 0; i < TAILS; i++) llrbuf_tail_tails[stored][i] = LLR_W'(read_int());
      end
      for (int code = 0; code < 2; code++) begin
        for (int s = 1; s < STATES; s++) expected[code][s] = NII_W'(read_int());
      end

      iterctl_tail_start = 1'b1;
      @(negedge clk);
      iterctl_tail_start = 1'b0;
      // the stored LLRs may change once the start has been taken
      llrbuf_tail_tails =
          $bits(llrbuf_tail_tails)'({$urandom, $urandom, $urandom, $urandom, $urandom});
      if (tail_iterctl_ready) begin
        errors++;
        $display("job %0d: ready stays high after the start", job);
      end

      latency = 1;
      while (!tail_iterctl_ready && latency <= MaxLat) begin
        @(negedge clk);
        latency++;
      end
      for (int code = 0; code < 2; code++) begin
        checks++;
        if (!tail_iterctl_ready || tail_siso_beta[code] !== expected[code]) begin
          errors++;
          if (errors <= 10) begin
            $display("job %0d code %0d: ready %0d after %0d cycles, tail %h, expected %h", job,
                     code, tail_iterctl_ready, latency, tail_siso_beta[code], expected[code]);
          end
        end
      end
      repeat ($urandom_range(3, 0)) @(negedge clk);
      checks++;
      if (!tail_iterctl_ready) begin
        errors++;
        $display("job %0d: ready dropped before the next start", job);
      end
    end

    $display("tail unit test: %0d checks, %0d mismatches", checks, errors);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit";
    if (errors != 0) $error("TEST %0s FAIL: %0d mismatches", test_name, errors);
    else if (checks == 0) $error("TEST %0s FAIL: nothing was checked", test_name);
    else $display("TEST %0s PASS", test_name);
    $finish;
  end

endmodule
