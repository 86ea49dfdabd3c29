// =============================================================================
// tb_dzg_polar_pe.sv : pe test against eager-copy reference vectors
// =============================================================================

module tb_dzg_polar_pe;

  import dzg_polar_pkg::*;

  localparam int ResetWait = 4;
  localparam int MaxReports = 10;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  logic                               sched_core_op_valid;
  polar_op_t                          sched_core_op;
  logic      [P*CH_W-1:0]             chmem_pe_rd_a;
  logic      [P*CH_W-1:0]             chmem_pe_rd_b;
  logic      [ L_MAX-1:0][     P-1:0] psum_pe_beta;
  logic                               list_pe_fork_valid;
  logic      [ L_MAX-1:0][SLOT_W-1:0] list_pe_fork_parent;
  logic      [ L_MAX-1:0][ LLR_W-1:0] pe_list_leaf_llr;
  logic      [ L_MAX-1:0][ PEN_W-1:0] pe_list_rate0_pen;

  dzg_polar_pe u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_core_op_valid(sched_core_op_valid),
      .sched_core_op      (sched_core_op),
      .chmem_pe_rd_a      (chmem_pe_rd_a),
      .chmem_pe_rd_b      (chmem_pe_rd_b),
      .psum_pe_beta       (psum_pe_beta),
      .list_pe_fork_valid (list_pe_fork_valid),
      .list_pe_fork_parent(list_pe_fork_parent),
      .pe_list_leaf_llr   (pe_list_leaf_llr),
      .pe_list_rate0_pen  (pe_list_rate0_pen)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // One cycle of the vector file
  // ===========================================================================

  typedef struct {
    logic                         op_valid;
    polar_op_t                    op;
    logic [P*CH_W-1:0]            rd_a;
    logic [P*CH_W-1:0]            rd_b;
    logic [L_MAX-1:0][P-1:0]      beta;
    logic                         fork_valid;
    logic [L_MAX-1:0][SLOT_W-1:0] parent;
    logic                         leaf_check;
    logic [L_MAX-1:0][LLR_W-1:0]  leaf;
    logic [L_MAX-1:0][PEN_W-1:0]  pen;
  } cycle_t;

  function automatic bit read_cycle(input int fd, output cycle_t item);
    int kind, g, root, stage, row, last, leaf, ltype, valid, forked, check, code;
    code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", valid, kind, g, root, stage, row, last, leaf,
                   ltype);
    if (code != 9) return 1'b0;
    code = $fscanf(
        fd,
        "%h %h %h %d %h %d %h %h",
        item.rd_a,
        item.rd_b,
        item.beta,
        forked,
        item.parent,
        check,
        item.leaf,
        item.pen
    );
    if (code != 8) return 1'b0;
    item.op_valid   = valid[0];
    item.op.kind    = op_kind_e'(kind[1:0]);
    item.op.g       = g[0];
    item.op.root    = root[0];
    item.op.stage   = STAGE_W'(stage);
    item.op.row     = ROW_W'(row);
    item.op.last    = last[0];
    item.op.leaf    = LEAF_W'(leaf);
    item.op.ltype   = leaf_type_e'(ltype[1:0]);
    item.fork_valid = forked[0];
    item.leaf_check = check[0];
    return 1'b1;
  endfunction

  // ===========================================================================
  // Drive and check, inputs and outputs at the falling edge
  // ===========================================================================

  int errors;
  int cycle;
  int ops;
  int forks;
  int leaf_checks;
  int pen_checks;
  int pen_rows;

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReports) $display("cycle %0d: %s", cycle, text);
  endtask

  task automatic check_outputs(input cycle_t item);
    for (int l = 0; l < L_MAX; l++) begin
      if (item.leaf_check && (pe_list_leaf_llr[l] !== item.leaf[l])) begin
        report($sformatf(
               "slot %0d leaf LLR %0d, expected %0d",
               l,
               $signed(
                   pe_list_leaf_llr[l]
               ),
               $signed(
                   item.leaf[l]
               )
               ));
      end
      if (pe_list_rate0_pen[l] !== item.pen[l]) begin
        report($sformatf(
               "slot %0d rate-0 penalty %0d, expected %0d", l, pe_list_rate0_pen[l], item.pen[l]));
      end
    end
    if (item.leaf_check) leaf_checks++;
    pen_checks++;
    if (item.pen != '0) pen_rows++;
  endtask

  task automatic drive(input cycle_t item);
    sched_core_op_valid = item.op_valid;
    sched_core_op       = item.op;
    chmem_pe_rd_a       = item.rd_a;
    chmem_pe_rd_b       = item.rd_b;
    psum_pe_beta        = item.beta;
    list_pe_fork_valid  = item.fork_valid;
    list_pe_fork_parent = item.parent;
    if (item.op_valid) ops++;
    if (item.fork_valid) forks++;
  endtask

  initial begin
    string  name;
    string  path;
    string  key;
    string  reason;
    int     fd;
    int     code;
    int     l_max;
    int     lanes;
    int     nmax_log;
    int     ch_w;
    int     llr_w;
    bit     ended;
    cycle_t item;

    if (!$value$plusargs("TEST=%s", name)) name = "polar_pe";
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    code = $fscanf(fd, "%s %d %d %d %d %d", key, l_max, lanes, nmax_log, ch_w, llr_w);
    if (code != 6 || key != "build") $fatal(1, "%s does not start with a build line", path);
    if (l_max != L_MAX || lanes != P || nmax_log != NMAX_LOG || ch_w != CH_W || llr_w != LLR_W)
    begin
      $fatal(
          1,
          "vectors for L_MAX %0d, P %0d, NMAX_LOG %0d, CH_W %0d, LLR_W %0d, DUT built for %0d, %0d, %0d, %0d, %0d",
          l_max, lanes, nmax_log, ch_w, llr_w, L_MAX, P, NMAX_LOG, CH_W, LLR_W);
    end
    $display("L_MAX %0d, P %0d, N_MAX %0d, CH_W %0d, LLR_W %0d", L_MAX, P, N_MAX, CH_W, LLR_W);

    errors              = 0;
    cycle               = 0;
    ops                 = 0;
    forks               = 0;
    leaf_checks         = 0;
    pen_checks          = 0;
    pen_rows            = 0;
    ended               = 1'b0;
    rst_n               = 1'b0;
    sched_core_op_valid = 1'b0;
    sched_core_op       = '0;
    chmem_pe_rd_a       = '0;
    chmem_pe_rd_b       = '0;
    psum_pe_beta        = '0;
    list_pe_fork_valid  = 1'b0;
    list_pe_fork_parent = '0;
    repeat (ResetWait) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) break;
      if (key == "end") begin
        ended = 1'b1;
        break;
      end
      if (key != "c") $fatal(1, "unknown line %s in %s", key, path);
      if (!read_cycle(fd, item)) $fatal(1, "short cycle line after cycle %0d", cycle);
      @(negedge clk);
      cycle++;
      check_outputs(item);
      drive(item);
    end
    $fclose(fd);

    if (errors != 0) begin
      reason = $sformatf("%0d mismatches in %0d cycles", errors, cycle);
    end else if (!ended) begin
      reason = "vector file ends without an end line";
    end else if (ops == 0 || leaf_checks == 0 || pen_rows == 0 || forks == 0) begin
      reason = $sformatf(
          "%0d operations, %0d forks, %0d leaf checks, %0d rate-0 rows",
          ops,
          forks,
          leaf_checks,
          pen_rows
      );
    end
    $display("%0d cycles, %0d operations, %0d forks, %0d leaf checks, %0d nonzero penalties",
             cycle, ops, forks, leaf_checks, pen_rows);

    if (reason.len() == 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $error("TEST %s FAIL: %s", name, reason);
    end
    $finish;
  end

endmodule
