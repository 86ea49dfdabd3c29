// =============================================================================
// tb_dzg_polar_list.sv : list and psum against the reference vectors
// =============================================================================

module tb;
  import dzg_polar_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  logic                                       sched_core_op_valid = 1'b0;
  polar_op_t                                  sched_core_op = '0;
  polar_ctx_t                                 sched_core_ctx = '0;
  logic                                       sched_list_job_start = 1'b0;
  logic                                       sched_list_job_end = 1'b0;
  logic            [   L_MAX-1:0][ LLR_W-1:0] pe_list_leaf_llr = '0;
  logic            [   L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen = '0;
  logic                                       list_pe_fork_valid;
  logic            [   L_MAX-1:0][SLOT_W-1:0] list_pe_fork_parent;
  logic                                       list_psum_upd_valid;
  polar_psum_upd_t                            list_psum_upd;
  logic            [   L_MAX-1:0]             list_psum_upd_bits;
  logic            [   L_MAX-1:0][SLOT_W-1:0] list_psum_upd_parent;
  logic                                       list_egress_tb_wr_valid;
  logic            [  TBUF_W-1:0]             list_egress_tb_wr_buf;
  logic            [     K_W-1:0]             list_egress_tb_wr_row;
  logic            [TB_ROW_W-1:0]             list_egress_tb_wr_data;
  logic                                       list_egress_result_valid;
  logic            [  TBUF_W-1:0]             list_egress_result_buf;
  polar_result_t                              list_egress_result;
  logic            [   L_MAX-1:0][     P-1:0] psum_pe_beta;

  always #5 clk = !clk;

  dzg_polar_list u_list (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_core_op_valid     (sched_core_op_valid),
      .sched_core_op           (sched_core_op),
      .sched_core_ctx          (sched_core_ctx),
      .sched_list_job_start    (sched_list_job_start),
      .sched_list_job_end      (sched_list_job_end),
      .pe_list_leaf_llr        (pe_list_leaf_llr),
      .pe_list_rate0_pen       (pe_list_rate0_pen),
      .list_pe_fork_valid      (list_pe_fork_valid),
      .list_pe_fork_parent     (list_pe_fork_parent),
      .list_psum_upd_valid     (list_psum_upd_valid),
      .list_psum_upd           (list_psum_upd),
      .list_psum_upd_bits      (list_psum_upd_bits),
      .list_psum_upd_parent    (list_psum_upd_parent),
      .list_egress_tb_wr_valid (list_egress_tb_wr_valid),
      .list_egress_tb_wr_buf   (list_egress_tb_wr_buf),
      .list_egress_tb_wr_row   (list_egress_tb_wr_row),
      .list_egress_tb_wr_data  (list_egress_tb_wr_data),
      .list_egress_result_valid(list_egress_result_valid),
      .list_egress_result_buf  (list_egress_result_buf),
      .list_egress_result      (list_egress_result)
  );

  dzg_polar_psum u_psum (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_core_op_valid (sched_core_op_valid),
      .sched_core_op       (sched_core_op),
      .list_psum_upd_valid (list_psum_upd_valid),
      .list_psum_upd       (list_psum_upd),
      .list_psum_upd_bits  (list_psum_upd_bits),
      .list_psum_upd_parent(list_psum_upd_parent),
      .psum_pe_beta        (psum_pe_beta)
  );

  // ===========================================================================
  // Vector records
  // ===========================================================================

  typedef struct {
    logic       start;
    logic       job_end;
    polar_ctx_t ctx;
    logic       op_valid;
    polar_op_t  op;
    int         llr[L_MAX];
    int         pen[L_MAX];
  } cycle_t;

  typedef struct {
    int               stage;
    int               leaf;
    int               copy;
    logic [L_MAX-1:0] mask;
    logic [L_MAX-1:0] bits;
    int               parent[L_MAX];
  } upd_t;

  typedef struct {
    logic [L_MAX-1:0] mask;
    int               parent[L_MAX];
  } fork_t;

  typedef struct {
    int                  buffer;
    int                  row;
    logic [TB_ROW_W-1:0] data;
  } row_t;

  typedef struct {
    logic [L_MAX-1:0] mask;
    logic [P-1:0]     word[L_MAX];
  } beta_t;

  typedef struct {
    int cycle;
    int buffer;
    int slot;
    int pass;
    int metric;
    int rank;
  } result_t;

  cycle_t  cycles           [$];
  upd_t    upds             [int];
  fork_t   forks            [int];
  row_t    rows             [int];
  beta_t   betas            [int];
  result_t results          [$];

  string   test_name;
  string   first_error = "";
  int      errors = 0;
  int      cycle = 0;
  int      seen_upd = 0;
  int      seen_copy = 0;
  int      seen_rows = 0;
  int      seen_betas = 0;
  int      seen_results = 0;
  int      seen_pass = 0;
  int      seen_rank = 0;
  int      seen_reuse = 0;
  int      fork_slots = 1;

  task automatic fail(input string text);
    if (errors == 0) first_error = text;
    if (errors < 20) $display("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ===========================================================================
  // Vector file
  // ===========================================================================

  task automatic read_vectors(input string path);
    int    fd;
    int    code;
    int    value;
    int    t;
    int    build_l;
    int    build_p;
    int    build_n;
    string key;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) $fatal(1, "vector file ends without an end line");
      if (key == "end") break;
      case (key)
        "build": begin
          code = $fscanf(fd, "%d %d %d", build_l, build_p, build_n);
          if (build_l != L_MAX || build_p != P || build_n != NMAX_LOG) begin
            $fatal(1, "vectors for L_MAX %0d P %0d NMAX_LOG %0d, build has %0d %0d %0d", build_l,
                   build_p, build_n, L_MAX, P, NMAX_LOG);
          end
        end
        "cyc": begin
          cycle_t c;
          int f[16];
          for (int k = 0; k < 16; k++) code = $fscanf(fd, "%d", f[k]);
          c.start        = f[0][0];
          c.job_end      = f[1][0];
          c.ctx          = '0;
          c.ctx.n_log    = NLOG_W'(f[2]);
          c.ctx.k        = K_W'(f[3]);
          c.ctx.crc11    = f[4][0];
          c.ctx.list_log = LLOG_W'(f[5]);
          c.ctx.tbuf     = TBUF_W'(f[6]);
          c.op_valid     = f[7][0];
          c.op           = '0;
          c.op.kind      = op_kind_e'(f[8]);
          c.op.g         = f[9][0];
          c.op.root      = f[10][0];
          c.op.stage     = STAGE_W'(f[11]);
          c.op.row       = ROW_W'(f[12]);
          c.op.last      = f[13][0];
          c.op.leaf      = LEAF_W'(f[14]);
          c.op.ltype     = leaf_type_e'(f[15]);
          for (int l = 0; l < L_MAX; l++) code = $fscanf(fd, "%d", c.llr[l]);
          for (int l = 0; l < L_MAX; l++) code = $fscanf(fd, "%d", c.pen[l]);
          cycles.push_back(c);
        end
        "upd": begin
          upd_t u;
          code = $fscanf(fd, "%d %d %d %d %h %h", t, u.stage, u.leaf, u.copy, u.mask, u.bits);
          for (int l = 0; l < L_MAX; l++) code = $fscanf(fd, "%d", u.parent[l]);
          if (upds.exists(t)) $fatal(1, "two updates in cycle %0d", t);
          upds[t] = u;
        end
        "fork": begin
          fork_t f;
          code = $fscanf(fd, "%d %h", t, f.mask);
          for (int l = 0; l < L_MAX; l++) code = $fscanf(fd, "%d", f.parent[l]);
          forks[t] = f;
        end
        "tb": begin
          row_t r;
          code = $fscanf(fd, "%d %d %d %h", t, r.buffer, r.row, r.data);
          rows[t] = r;
        end
        "beta": begin
          beta_t b;
          code = $fscanf(fd, "%d %h", t, b.mask);
          for (int l = 0; l < L_MAX; l++) code = $fscanf(fd, "%h", b.word[l]);
          betas[t] = b;
        end
        "res": begin
          result_t r;
          code =
              $fscanf(fd, "%d %d %d %d %d %d", r.cycle, r.buffer, r.slot, r.pass, r.metric, r.rank);
          results.push_back(r);
        end
        default: $fatal(1, "unknown vector line %s", key);
      endcase
    end
    code = $fscanf(fd, "%d", value);
    if (value != cycles.size()) $fatal(1, "%0d cycle lines, end says %0d", cycles.size(), value);
    $fclose(fd);
  endtask

  // ===========================================================================
  // Per-cycle checks
  // ===========================================================================

  task automatic check_cycle();
    // partial-sum update
    if (upds.exists(cycle)) begin
      upd_t u;
      u = upds[cycle];
      seen_upd++;
      if (!list_psum_upd_valid) begin
        fail("partial-sum update missing");
      end else begin
        if (int'(list_psum_upd.stage) != u.stage || int'(list_psum_upd.leaf) != u.leaf
            || int'(list_psum_upd.copy) != u.copy) begin
          fail($sformatf(
               "update stage %0d leaf %0d copy %0d, expected %0d %0d %0d",
               list_psum_upd.stage,
               list_psum_upd.leaf,
               list_psum_upd.copy,
               u.stage,
               u.leaf,
               u.copy
               ));
        end
        if ((list_psum_upd_bits & u.mask) != (u.bits & u.mask)) begin
          fail($sformatf(
               "update bits %h, expected %h on slots %h", list_psum_upd_bits, u.bits, u.mask));
        end
        if (u.copy != 0) begin
          seen_copy++;
          for (int l = 0; l < L_MAX; l++) begin
            if (u.mask[l] && int'(list_psum_upd_parent[l]) != u.parent[l]) begin
              fail($sformatf(
                   "update parent of slot %0d is %0d, expected %0d",
                   l,
                   list_psum_upd_parent[l],
                   u.parent[l]
                   ));
            end
          end
        end
      end
    end else if (list_psum_upd_valid) begin
      fail("unexpected partial-sum update");
    end

    // fork; a slot of a killed path that takes another parent counts as reuse
    if (sched_list_job_start) fork_slots = 1;
    if (forks.exists(cycle)) begin
      for (int l = 0; l < fork_slots; l++) begin
        if (forks[cycle].parent[l] != l) seen_reuse++;
      end
      fork_slots = $countones(forks[cycle].mask);
      if (!list_pe_fork_valid) begin
        fail("fork missing");
      end else begin
        for (int l = 0; l < L_MAX; l++) begin
          if (forks[cycle].mask[l] && int'(list_pe_fork_parent[l]) != forks[cycle].parent[l]) begin
            fail($sformatf(
                 "fork parent of slot %0d is %0d, expected %0d",
                 l,
                 list_pe_fork_parent[l],
                 forks[cycle].parent[l]
                 ));
          end
        end
      end
    end else if (list_pe_fork_valid) begin
      fail("unexpected fork");
    end

    // traceback row
    if (rows.exists(cycle)) begin
      seen_rows++;
      if (!list_egress_tb_wr_valid) begin
        fail("traceback row missing");
      end else if (int'(list_egress_tb_wr_buf) != rows[cycle].buffer
          || int'(list_egress_tb_wr_row) != rows[cycle].row
          || list_egress_tb_wr_data != rows[cycle].data) begin
        fail($sformatf(
             "traceback buffer %0d row %0d data %h, expected %0d %0d %h",
             list_egress_tb_wr_buf,
             list_egress_tb_wr_row,
             list_egress_tb_wr_data,
             rows[cycle].buffer,
             rows[cycle].row,
             rows[cycle].data
             ));
      end
    end else if (list_egress_tb_wr_valid) begin
      fail("unexpected traceback row");
    end

    // beta of a g operation
    if (betas.exists(cycle)) begin
      seen_betas++;
      for (int l = 0; l < L_MAX; l++) begin
        if (betas[cycle].mask[l] && psum_pe_beta[l] !== betas[cycle].word[l]) begin
          fail($sformatf(
               "beta of slot %0d is %h, expected %h", l, psum_pe_beta[l], betas[cycle].word[l]));
        end
      end
    end

    // result, within four cycles of the job end
    if (results.size() != 0 && cycle > results[0].cycle + 4) begin
      fail($sformatf("no result for the job ending in cycle %0d", results[0].cycle));
      void'(results.pop_front());
    end
    if (list_egress_result_valid) begin
      if (results.size() == 0 || cycle <= results[0].cycle) begin
        fail("unexpected result");
      end else begin
        result_t r;
        r = results.pop_front();
        seen_results++;
        seen_pass += r.pass;
        seen_rank += int'(r.rank != 0);
        if (int'(list_egress_result_buf) != r.buffer || int'(list_egress_result.slot) != r.slot
            || int'(list_egress_result.crc_pass) != r.pass
            || int'(list_egress_result.metric) != r.metric
            || int'(list_egress_result.rank) != r.rank) begin
          fail($sformatf(
               {
                 "result buffer %0d slot %0d pass %0d metric %0d rank %0d, expected",
                 " %0d %0d %0d %0d %0d"
               },
               list_egress_result_buf,
               list_egress_result.slot,
               list_egress_result.crc_pass,
               list_egress_result.metric,
               list_egress_result.rank,
               r.buffer,
               r.slot,
               r.pass,
               r.metric,
               r.rank
               ));
        end
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string path;
    int    results_expected;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "polar_list";
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    read_vectors(path);
    results_expected = results.size();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // inputs change at the falling edge, outputs are checked before the rising one
    for (cycle = 0; cycle < cycles.size(); cycle++) begin
      @(negedge clk);
      sched_list_job_start = cycles[cycle].start;
      sched_list_job_end   = cycles[cycle].job_end;
      sched_core_ctx       = cycles[cycle].ctx;
      sched_core_op_valid  = cycles[cycle].op_valid;
      sched_core_op        = cycles[cycle].op;
      for (int l = 0; l < L_MAX; l++) begin
        pe_list_leaf_llr[l]  = LLR_W'(cycles[cycle].llr[l]);
        pe_list_rate0_pen[l] = PEN_W'(cycles[cycle].pen[l]);
      end
      #2;
      check_cycle();
    end

    if (results.size() != 0) fail($sformatf("%0d results never came", results.size()));
    if (seen_results != results_expected) fail("result count differs");
    if (seen_copy == 0 || seen_betas == 0 || seen_rows == 0) fail("vectors exercise nothing");

    if (errors != 0) begin
      $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $display("%0d cycles, %0d updates (%0d with copy), %0d rows, %0d betas", cycles.size(),
             seen_upd, seen_copy, seen_rows, seen_betas);
    $display("%0d results, %0d passing the CRC, %0d of rank above 0", seen_results, seen_pass,
             seen_rank);
    $display("%0d slots of killed paths reused", seen_reuse);
    $finish;
  end

endmodule
