// =============================================================================
// tb_dzg_ldpc_ctrl.sv : ctrl against graph and cnu models
// =============================================================================

module tb;
  import dzg_ldpc_pkg::*;

  localparam int TableLayers = 46;
  localparam int Grace       = 12;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  logic desc_valid = 1'b0;
  logic                          desc_ready;
  ldpc_desc_t                    desc = '0;
  logic                          graph_req_valid;
  ldpc_graph_job_t               graph_req_job;
  ldpc_edge_t                    graph_req_edge;
  logic                          graph_rsp_valid;
  ldpc_edge_t                    graph_rsp_edge;
  logic                          deg_bg;
  logic            [LAYER_W-1:0] deg_layer;
  logic            [ EDGE_W-1:0] deg;
  logic                          early_rd_valid;
  logic                          early_rd_bank;
  logic            [  COL_W-1:0] early_rd_col;
  logic                          rd_valid;
  logic                          rd_bank;
  logic            [  COL_W-1:0] rd_col;
  logic                          shift_valid;
  logic            [SHIFT_W-1:0] shift_delta;
  logic            [    Z_W-1:0] shift_z;
  logic                          early_cnu_valid;
  ldpc_edge_t                    early_cnu_edge;
  logic                          cnu_valid;
  ldpc_edge_t                    cnu_edge;
  ldpc_ctx_t                     cnu_ctx[2];
  logic                          verdict_valid;
  logic                          verdict_drop;
  logic write_valid = 1'b0;
  ldpc_write_evt_t               write_evt = '0;
  logic layer_valid = 1'b0;
  ldpc_layer_evt_t               layer_evt = '0;
  logic                          egress_valid;
  logic egress_ready = 1'b0;
  ldpc_job_end_t                 egress_job;
  logic                          busy;

  always #1 clk = !clk;

  dzg_ldpc_ctrl dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_ctrl_desc_valid(desc_valid),
      .ctrl_ingress_desc_ready(desc_ready),
      .ingress_ctrl_desc      (desc),
      .ctrl_graph_valid       (graph_req_valid),
      .ctrl_graph_job         (graph_req_job),
      .ctrl_graph_edge        (graph_req_edge),
      .graph_ctrl_valid       (graph_rsp_valid),
      .graph_ctrl_edge        (graph_rsp_edge),
      .ctrl_graph_deg_bg      (deg_bg),
      .ctrl_graph_deg_layer   (deg_layer),
      .graph_ctrl_deg         (deg),
      .ctrl_appmem_early_valid(early_rd_valid),
      .ctrl_appmem_early_bank (early_rd_bank),
      .ctrl_appmem_early_col  (early_rd_col),
      .ctrl_appmem_rd_valid   (rd_valid),
      .ctrl_appmem_rd_bank    (rd_bank),
      .ctrl_appmem_rd_col     (rd_col),
      .ctrl_shift_valid       (shift_valid),
      .ctrl_shift_delta       (shift_delta),
      .ctrl_shift_z           (shift_z),
      .ctrl_cnu_early_valid   (early_cnu_valid),
      .ctrl_cnu_early_edge    (early_cnu_edge),
      .ctrl_cnu_valid         (cnu_valid),
      .ctrl_cnu_edge          (cnu_edge),
      .ctrl_cnu_ctx           (cnu_ctx),
      .ctrl_cnu_verdict_valid (verdict_valid),
      .ctrl_cnu_verdict_drop  (verdict_drop),
      .cnu_ctrl_write_valid   (write_valid),
      .cnu_ctrl_write         (write_evt),
      .cnu_ctrl_layer_valid   (layer_valid),
      .cnu_ctrl_layer         (layer_evt),
      .ctrl_egress_valid      (egress_valid),
      .egress_ctrl_ready      (egress_ready),
      .ctrl_egress_job        (egress_job),
      .ctrl_regs_busy         (busy)
  );

  // ===========================================================================
  // Test settings and failure count
  // ===========================================================================

  string test_name;
  int    errors = 0;
  int    cyc    = 0;

  int    set_jobs       = 24;
  int    set_reject_pct = 20;
  int    set_stop_pct   = 50;
  int    set_iter_min   = 1;
  int    set_iter_max   = 6;
  int    set_dmin       = 3;
  int    set_dmax       = 8;
  int    set_span       = 24;
  int    set_groups     = 0;
  int    set_ready_pct  = 100;
  int    set_slack      = 0;
  int    set_hold       = 0;
  int    set_shared     = 0;
  int    set_load_min   = 20;
  int    set_load_max   = 80;
  int    set_m_full     = 0;
  int    set_reset_at   = 0;
  int    set_z          = 0;
  int    set_m          = 0;
  string set_graph      = "";

  task automatic fail(input string reason);
    if (errors < 10) $display("FAIL: %s (cycle %0d)", reason, cyc);
    errors++;
  endtask

  // ===========================================================================
  // Graph model
  // ===========================================================================

  int tdeg[2][TableLayers];
  int tcol[2][TableLayers][DEG_MAX];
  int tval[2][TableLayers][DEG_MAX];
  int trows[2];

  function automatic void make_table();
    trows[0] = 46;
    trows[1] = 42;
    for (int g = 0; g < 2; g++) begin
      for (int l = 0; l < trows[g]; l++) begin
        int base;
        int span;
        int used[COLS];
        tdeg[g][l] = $urandom_range(set_dmin, set_dmax);
        span       = (set_span < tdeg[g][l]) ? tdeg[g][l] : set_span;
        base       = $urandom_range(0, COLS - span);
        // disjoint column groups in turn keep the scoreboard out of the way
        if (set_groups != 0) begin
          span = COLS / set_groups;
          base = (l % set_groups) * span;
          if (tdeg[g][l] > span) tdeg[g][l] = span;
        end
        foreach (used[c]) used[c] = 0;
        for (int k = 0; k < tdeg[g][l]; k++) begin
          int c;
          do c = base + $urandom_range(0, span - 1); while (used[c]);
          used[c]       = 1;
          tcol[g][l][k] = c;
          tval[g][l][k] = $urandom_range(0, 383);
        end
        // every row opens on one column, so a layer's first edge waits for
        // the same column of the layer before
        if (set_shared != 0) begin
          for (int k = 1; k < tdeg[g][l]; k++) begin
            if (tcol[g][l][k] == 0) tcol[g][l][k] = tcol[g][l][0];
          end
          tcol[g][l][0] = 0;
        end
      end
    end
  endfunction

  // Base graphs in the data file format, edges of a row in file order
  function automatic bit load_table(input string path);
    int    fd;
    string line;
    for (int g = 0; g < 2; g++) for (int l = 0; l < TableLayers; l++) tdeg[g][l] = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      int bg;
      int row;
      int col;
      int v[8];
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d",
              bg,
              row,
              col,
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7]
          ) != 11)
        continue;
      tcol[bg-1][row][tdeg[bg-1][row]] = col;
      tval[bg-1][row][tdeg[bg-1][row]] = v[set_of_z(Z_W'(set_z))];
      tdeg[bg-1][row]++;
    end
    $fclose(fd);
    return tdeg[0][45] != 0 && tdeg[1][41] != 0;
  endfunction

  assign deg = (int'(deg_layer) < TableLayers) ? EDGE_W'(tdeg[deg_bg][deg_layer]) : '0;

  logic       [GRAPH_LAT-1:0] gpipe_valid;
  ldpc_edge_t [GRAPH_LAT-1:0] gpipe_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gpipe_valid <= '0;
    end else begin
      ldpc_edge_t e;
      e = graph_req_edge;
      if (graph_req_valid) begin
        e.col   = COL_W'(tcol[graph_req_job.bg][e.layer][e.index]);
        e.shift = SHIFT_W'(tval[graph_req_job.bg][e.layer][e.index] % int'(graph_req_job.z));
        e.last  = int'(e.index) == tdeg[graph_req_job.bg][e.layer] - 1;
      end
      gpipe_valid <= {gpipe_valid[GRAPH_LAT-2:0], graph_req_valid};
      gpipe_edge  <= {gpipe_edge[GRAPH_LAT-2:0], e};
    end
  end

  assign graph_rsp_valid = gpipe_valid[GRAPH_LAT-1];
  assign graph_rsp_edge  = gpipe_edge[GRAPH_LAT-1];

  // ===========================================================================
  // Jobs
  // ===========================================================================

  typedef struct {
    ldpc_desc_t d;
    int         conv;
    int         iterations;
    bit         converged;
    int         accept_cycle;
    int         vcycle[ITER_MAX+2];
    bit         vpass[ITER_MAX+2];
    int         verdicts;
    int         lev_count;
    bit         lev_ok;
  } job_t;

  job_t jobs[$];
  int send_q[$];
  int expect_q[$];
  int issue_q[$];
  int bank_job[2];
  int bank_free_at[2];
  int next_bank;
  int rot_model[2][COLS];
  bit pend[2][COLS];

  int lifting[$];
  int first_issue[$];

  function automatic void make_lifting();
    int a[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    lifting.delete();
    foreach (a[i]) for (int z = a[i]; z <= 384; z *= 2) if (z <= Z_MAX) lifting.push_back(z);
  endfunction

  function automatic void plan_job(input int n);
    job_t j;
    j.d         = '0;
    j.d.tag     = TAG_W'(16'h4000 + n);
    j.d.z_field = FIELD_W'($urandom);
    j.d.f_field = FIELD_W'($urandom);
    j.d.bg      = $urandom_range(0, 1);
    j.d.z       = Z_W'(lifting[$urandom_range(0, lifting.size()-1)]);
    if (set_z != 0) j.d.z = Z_W'(set_z);
    j.d.set = set_of_z(j.d.z);
    j.d.m   = LAYER_W'(set_m_full ? trows[j.d.bg] : $urandom_range(M_MIN, trows[j.d.bg]));
    if (set_m != 0) begin
      j.d.bg = 0;
      j.d.m  = LAYER_W'(set_m);
    end
    j.d.k_prime  = K_W'($urandom);
    j.d.max_iter = ITER_W'($urandom_range(set_iter_min, set_iter_max));
    j.d.alpha    = ALPHA_W'($urandom_range(1, 16));
    j.d.beta     = BETA_W'($urandom_range(0, 15));
    j.d.stop     = $urandom_range(0, 99) < set_stop_pct;
    j.d.crc_sel  = 2'($urandom);
    j.d.err      = ($urandom_range(0, 99) < set_reject_pct) ? ERR_W'($urandom_range(1, 10)) : ERR_NONE;
    j.conv       = $urandom_range(1, set_iter_max + 2);
    if (j.d.err != ERR_NONE) begin
      j.iterations = 0;
      j.converged  = 0;
    end else if (j.d.stop && j.conv < int'(j.d.max_iter)) begin
      j.iterations = j.conv;
      j.converged  = 1;
    end else begin
      j.iterations = j.d.max_iter;
      j.converged  = j.conv <= int'(j.d.max_iter);
    end
    j.verdicts  = 0;
    j.lev_count = 0;
    j.lev_ok    = 1;
    jobs.push_back(j);
    send_q.push_back(jobs.size() - 1);
  endfunction

  // ===========================================================================
  // Issue model
  // ===========================================================================

  // Sequence position of the job at the front of issue_q
  int seq_iter;
  int seq_layer;
  int seq_index;
  bit seq_started;
  bit seq_spec;
  bit prev_stopped;
  bit spec_open;
  int spec_job;
  int spec_iter;
  int edges_out;
  int layers_out;
  int lost;
  int issued;
  int skipped;

  typedef struct {
    ldpc_edge_t e;
    int         rot;
    int         z;
  } expect_edge_t;

  expect_edge_t e2_q      [$];
  int           e1_delta_q[$];
  int           e1_z_q    [$];

  function automatic int job_deg(input int jn, input int l);
    return tdeg[jobs[jn].d.bg][l];
  endfunction

  // Verdict of iteration it of job jn known early enough for an issue in cycle
  // c. ctrl registers the verdict, so it acts two cycles after the layer event.
  function automatic bit verdict_seen(input int jn, input int it, input int c);
    return jobs[jn].verdicts >= it && jobs[jn].vcycle[it] <= c - 2;
  endfunction

  function automatic bit next_allowed(input int c);
    int jn;
    int col;
    int bank;
    bit last;
    if (issue_q.size() == 0) return 0;
    jn   = issue_q[0];
    bank = jobs[jn].d.bank;
    col  = tcol[jobs[jn].d.bg][seq_layer][seq_index];
    last = seq_index == job_deg(jn, seq_layer) - 1;
    if (!seq_started && (prev_stopped || c < jobs[jn].accept_cycle + Grace)) return 0;
    if (pend[bank][col]) return 0;
    if (edges_out >= EDGES_INFLIGHT) return 0;
    if (last && layers_out >= LAYERS_INFLIGHT) return 0;
    if (jobs[jn].d.stop && seq_iter > 1 && seq_layer >= 1) begin
      if (!verdict_seen(jn, seq_iter - 1, c)) return 0;
    end
    return 1;
  endfunction

  task automatic next_job(input bit stopped);
    void'(issue_q.pop_front());
    seq_iter     = 1;
    seq_layer    = 0;
    seq_index    = 0;
    seq_started  = 0;
    seq_spec     = 0;
    prev_stopped = stopped;
  endtask

  task automatic check_issue();
    int jn;
    int bank;
    int col;
    bit last;
    expect_edge_t x;
    if (!rd_valid) begin
      if (next_allowed(cyc)) begin
        if (lost < 5)
          $display(
              "lost issue cycle %0d: job %0d iter %0d layer %0d index %0d",
              cyc,
              issue_q[0],
              seq_iter,
              seq_layer,
              seq_index
          );
        lost++;
      end
      return;
    end
    if (issue_q.size() == 0) begin
      fail("issue with no job to issue");
      return;
    end
    jn   = issue_q[0];
    bank = jobs[jn].d.bank;
    col  = tcol[jobs[jn].d.bg][seq_layer][seq_index];
    last = seq_index == job_deg(jn, seq_layer) - 1;
    if (int'(rd_bank) != bank || int'(rd_col) != col) begin
      fail($sformatf(
           "issued bank %0d col %0d, expected bank %0d col %0d (iter %0d layer %0d index %0d)",
           rd_bank,
           rd_col,
           bank,
           col,
           seq_iter,
           seq_layer,
           seq_index
           ));
    end
    if (pend[rd_bank][rd_col])
      fail($sformatf("column %0d of bank %0d issued while pending", rd_col, rd_bank));
    if (jobs[jn].d.stop && seq_iter > 1 && seq_layer >= 1 && !verdict_seen(
            jn, seq_iter - 1, cyc + 1
        ))
      fail("layer issued before the verdict of the iteration before");

    // a layer is speculative when its first edge goes before the verdict is used
    if (seq_index == 0) begin
      seq_spec = jobs[jn].d.stop && seq_iter > 1 && seq_layer == 0 &&
          !verdict_seen(jn, seq_iter - 1, cyc);
      if (seq_spec) begin
        if (spec_open) fail("second speculative layer outstanding");
        spec_open = 1;
        spec_job  = jn;
        spec_iter = seq_iter - 1;
      end
    end

    x.e            = '0;
    x.e.bank       = bank;
    x.e.layer      = seq_layer;
    x.e.index      = seq_index;
    x.e.col        = col;
    x.e.shift      = tval[jobs[jn].d.bg][seq_layer][seq_index] % int'(jobs[jn].d.z);
    x.e.first      = seq_index == 0;
    x.e.last       = last;
    x.e.first_iter = seq_iter == 1;
    x.e.spec       = seq_spec;
    x.rot          = rot_model[bank][col];
    x.z            = jobs[jn].d.z;
    e2_q.push_back(x);

    if (!seq_started) first_issue.push_back(cyc);
    pend[bank][col] = 1;
    edges_out++;
    issued++;
    if (last) layers_out++;
    seq_started = 1;

    if (!last) begin
      seq_index++;
    end else if (seq_layer != int'(jobs[jn].d.m) - 1) begin
      seq_layer++;
      seq_index = 0;
      if (seq_spec && jobs[jn].verdicts >= seq_iter - 1 && jobs[jn].vpass[seq_iter-1]) next_job(1);
    end else if (seq_iter == int'(jobs[jn].d.max_iter)) begin
      next_job(0);
    end else begin
      seq_iter++;
      seq_layer = 0;
      seq_index = 0;
    end
  endtask

  // A stop verdict ends the job's issue at once unless its speculative layer
  // is part-way through.
  task automatic check_stop();
    int jn;
    if (issue_q.size() == 0) return;
    jn = issue_q[0];
    if (!jobs[jn].d.stop || seq_iter < 2 || seq_layer > 1) return;
    if (jobs[jn].verdicts < seq_iter - 1 || jobs[jn].vcycle[seq_iter-1] != cyc - 1) return;
    if (!jobs[jn].vpass[seq_iter-1]) return;
    if (seq_layer == 0 && seq_index != 0) return;
    if (seq_layer == 0) skipped++;
    next_job(1);
  endtask

  // Early outputs of the previous cycle
  logic                   early_rd_valid_q = 1'b0;
  logic                   early_rd_bank_q = 1'b0;
  logic       [COL_W-1:0] early_rd_col_q = '0;
  logic                   early_cnu_valid_q = 1'b0;
  ldpc_edge_t             early_cnu_edge_q = '0;

  always @(posedge clk) begin
    early_rd_valid_q  <= early_rd_valid;
    early_rd_bank_q   <= early_rd_bank;
    early_rd_col_q    <= early_rd_col;
    early_cnu_valid_q <= early_cnu_valid;
    early_cnu_edge_q  <= early_cnu_edge;
  end

  task automatic check_early();
    if (rd_valid && !(early_rd_valid_q && (rd_bank == early_rd_bank_q)
                      && (rd_col == early_rd_col_q))) begin
      fail($sformatf("issue of bank %0d col %0d without the early read", rd_bank, rd_col));
    end
    if (cnu_valid != early_cnu_valid_q) begin
      fail($sformatf("E2 valid %0d after early valid %0d", cnu_valid, early_cnu_valid_q));
    end else if (cnu_valid && (cnu_edge != early_cnu_edge_q)) begin
      fail($sformatf("E2 edge %p after early edge %p", cnu_edge, early_cnu_edge_q));
    end
  endtask

  task automatic check_e1_e2();
    if (shift_valid) begin
      e1_delta_q.push_back(shift_delta);
      e1_z_q.push_back(shift_z);
    end
    if (cnu_valid) begin
      expect_edge_t x;
      int delta;
      int z;
      if (e2_q.size() == 0 || e1_delta_q.size() == 0) begin
        fail("edge at E2 without an issue");
        return;
      end
      x     = e2_q.pop_front();
      delta = e1_delta_q.pop_front();
      z     = e1_z_q.pop_front();
      if (cnu_edge != x.e) begin
        fail($sformatf("E2 edge %p, expected %p", cnu_edge, x.e));
      end
      if (z != x.z) fail($sformatf("shift z %0d, expected %0d", z, x.z));
      if (delta != (int'(x.e.shift) - x.rot + x.z) % x.z) begin
        fail($sformatf(
             "delta %0d for shift %0d over rotation %0d, z %0d", delta, x.e.shift, x.rot, x.z));
      end
      add_to_layer(cnu_edge);
    end
  endtask

  // ===========================================================================
  // cnu model
  // ===========================================================================

  typedef struct {
    int bank;
    int job;
    int iter;
    int layer;
    int d;
    int t_last;
    bit complete;
    bit spec;
    bit vknown;
    int vcycle;
    bit drop;
    int extra;
    bit evented;
    int write_at;
  } layer_t;

  layer_t          layer_q    [$];
  ldpc_write_evt_t write_q    [$];
  int              bank_iter[2];
  int              wr_left;
  int              last_write;
  int              held_layers;

  task automatic add_to_layer(input ldpc_edge_t e);
    ldpc_write_evt_t w;
    if (e.first) begin
      layer_t l;
      if (e.first_iter && e.layer == 0) bank_iter[e.bank] = 1;
      else if (e.layer == 0) bank_iter[e.bank]++;
      l.bank     = e.bank;
      l.job      = bank_job[e.bank];
      l.iter     = bank_iter[e.bank];
      l.layer    = e.layer;
      l.d        = 0;
      l.complete = 0;
      l.spec     = e.spec;
      l.vknown   = 0;
      l.extra    = (set_slack > 0) ? $urandom_range(0, set_slack) : 0;
      l.evented  = 0;
      l.write_at = 0;
      layer_q.push_back(l);
    end
    layer_q[layer_q.size()-1].d++;
    if (e.last) begin
      layer_q[layer_q.size()-1].complete = 1;
      layer_q[layer_q.size()-1].t_last   = cyc - 2;
    end
    w.bank    = e.bank;
    w.col     = e.col;
    w.shift   = e.shift;
    w.dropped = 0;
    write_q.push_back(w);
  endtask

  task automatic take_verdict();
    int i;
    if (!verdict_valid) return;
    for (i = 0; i < layer_q.size(); i++) if (layer_q[i].spec && !layer_q[i].vknown) break;
    if (i == layer_q.size()) begin
      fail("verdict pulse without a speculative layer");
      return;
    end
    if (!layer_q[i].complete) fail("verdict pulse before the speculative layer reached E2");
    layer_q[i].vknown = 1;
    layer_q[i].vcycle = cyc;
    layer_q[i].drop   = verdict_drop;
    if (!spec_open) fail("verdict pulse with no speculative layer issued");
    else if (jobs[spec_job].verdicts < spec_iter)
      fail("verdict pulse before the iteration's layer events");
    else if (verdict_drop != jobs[spec_job].vpass[spec_iter])
      fail($sformatf(
           "verdict drop %0d, iteration %0d passed %0d",
           verdict_drop,
           spec_iter,
           jobs[spec_job].vpass[spec_iter]
           ));
    spec_open = 0;
  endtask

  // Writes of the cycle now ending: scoreboard, rotation and verdicts
  task automatic take_events();
    if (write_valid) begin
      if (!pend[write_evt.bank][write_evt.col]) fail("write of a column that is not pending");
      pend[write_evt.bank][write_evt.col] = 0;
      if (!write_evt.dropped) rot_model[write_evt.bank][write_evt.col] = write_evt.shift;
      edges_out--;
    end
    if (layer_valid) begin
      int jn;
      layers_out--;
      jn = bank_job[layer_evt.bank];
      if (!layer_evt.dropped) begin
        jobs[jn].lev_ok = jobs[jn].lev_ok && layer_evt.ok;
        jobs[jn].lev_count++;
        if (jobs[jn].lev_count == int'(jobs[jn].d.m)) begin
          jobs[jn].verdicts++;
          jobs[jn].vcycle[jobs[jn].verdicts] = cyc;
          jobs[jn].vpass[jobs[jn].verdicts]  = jobs[jn].lev_ok;
          jobs[jn].lev_count                 = 0;
          jobs[jn].lev_ok                    = 1;
        end
      end
    end
  endtask

  // Layer event of the layer at the front of the write queue
  function automatic ldpc_layer_evt_t layer_event(input bit dropped);
    ldpc_layer_evt_t l;
    int jn;
    jn        = layer_q[0].job;
    l.bank    = layer_q[0].bank;
    l.dropped = dropped;
    // one layer fails in an iteration before convergence, in any position
    l.ok = layer_q[0].iter >= jobs[jn].conv
           || layer_q[0].layer != (layer_q[0].iter * 13 + jn * 7) % int'(jobs[jn].d.m);
    return l;
  endfunction

  // With set_hold, the last layer of an iteration of a stop job reports its
  // layer event first and its writes set_hold cycles later, so the verdict
  // reaches ctrl while that layer's columns are still pending.
  function automatic bit held_back();
    int jn;
    jn = layer_q[0].job;
    return set_hold != 0 && jobs[jn].d.stop && !layer_q[0].spec
           && layer_q[0].layer == int'(jobs[jn].d.m) - 1;
  endfunction

  // Writes of the next cycle, at the earliest cycles the write rules allow plus slack
  task automatic drive_writes();
    write_valid <= 1'b0;
    layer_valid <= 1'b0;
    if (wr_left == 0 && layer_q.size() != 0 && layer_q[0].complete) begin
      int start;
      start = layer_q[0].t_last + P_PIPE;
      if (start < last_write + 1) start = last_write + 1;
      start += layer_q[0].extra;
      if (layer_q[0].spec && !layer_q[0].vknown) start = cyc + 2;
      if (layer_q[0].spec && layer_q[0].vknown && start < layer_q[0].vcycle + 1) begin
        start = layer_q[0].vcycle + 1;
      end
      if (cyc + 1 >= start) begin
        if (held_back() && !layer_q[0].evented) begin
          layer_valid <= 1'b1;
          layer_evt   <= layer_event(1'b0);
          layer_q[0].evented  = 1;
          layer_q[0].write_at = cyc + 1 + set_hold;
          held_layers++;
          return;
        end
        if (!layer_q[0].evented || cyc + 1 >= layer_q[0].write_at) wr_left = layer_q[0].d;
      end
    end
    if (wr_left != 0) begin
      ldpc_write_evt_t w;
      w         = write_q.pop_front();
      w.dropped = layer_q[0].spec && layer_q[0].drop;
      write_valid <= 1'b1;
      write_evt   <= w;
      wr_left--;
      if (wr_left == 0) begin
        if (!layer_q[0].evented) begin
          layer_valid <= 1'b1;
          layer_evt   <= layer_event(w.dropped);
        end
        last_write = cyc + 1;
        void'(layer_q.pop_front());
      end
    end
  endtask

  // ===========================================================================
  // Ingress and egress models
  // ===========================================================================

  int accepted;
  int handed;

  task automatic take_desc();
    int jn;
    if (!(desc_valid && desc_ready)) return;
    jn                    = send_q.pop_front();
    jobs[jn].accept_cycle = cyc;
    expect_q.push_back(jn);
    accepted++;
    if (jobs[jn].d.err == ERR_NONE) begin
      bank_job[jobs[jn].d.bank]     = jn;
      bank_free_at[jobs[jn].d.bank] = 1 << 30;
      for (int c = 0; c < COLS; c++) rot_model[jobs[jn].d.bank][c] = 0;
      issue_q.push_back(jn);
    end
  endtask

  task automatic drive_desc();
    int jn;
    desc_valid <= 1'b0;
    if (send_q.size() == 0) return;
    jn = send_q[0];
    if (desc_valid && !desc_ready) begin
      desc_valid <= 1'b1;
      return;
    end
    if (desc_valid && desc_ready) return;
    if (jobs[jn].d.err == ERR_NONE) begin
      if (cyc + 1 < bank_free_at[next_bank]) return;
      jobs[jn].d.bank = 1'(next_bank);
      next_bank       = 1 - next_bank;
    end else begin
      jobs[jn].d.bank = $urandom_range(0, 1);
    end
    desc_valid <= 1'b1;
    desc       <= jobs[jn].d;
  endtask

  task automatic take_egress();
    int jn;
    ldpc_job_end_t x;
    if (!(egress_valid && egress_ready)) return;
    handed++;
    if (expect_q.size() == 0) begin
      fail($sformatf("job end tag %0h with none expected", egress_job.tag));
      return;
    end
    jn           = expect_q.pop_front();
    x            = '0;
    x.tag        = jobs[jn].d.tag;
    x.z_field    = jobs[jn].d.z_field;
    x.f_field    = jobs[jn].d.f_field;
    x.err        = jobs[jn].d.err;
    x.bank       = jobs[jn].d.bank;
    x.bg         = jobs[jn].d.bg;
    x.z          = jobs[jn].d.z;
    x.k_prime    = jobs[jn].d.k_prime;
    x.crc_sel    = jobs[jn].d.crc_sel;
    x.iterations = ITER_W'(jobs[jn].iterations);
    x.converged  = jobs[jn].converged;
    if (jobs[jn].d.err == ERR_NONE) begin
      for (int c = 0; c < COLS; c++) begin
        if (pend[x.bank][c] || dut.u_issue.pending_q[x.bank][c]) begin
          fail($sformatf("job end tag %0h with column %0d of bank %0d pending", x.tag, c, x.bank));
        end
      end
      for (int c = 0; c < KB_MAX; c++) x.rot[c*SHIFT_W+:SHIFT_W] = SHIFT_W'(rot_model[x.bank][c]);
      bank_free_at[x.bank] = cyc + $urandom_range(set_load_min, set_load_max);
    end
    if (egress_job != x) begin
      fail($sformatf(
           "job end tag %0h iterations %0d converged %0d err %0d, expected tag %0h iterations %0d converged %0d err %0d",
           egress_job.tag,
           egress_job.iterations,
           egress_job.converged,
           egress_job.err,
           x.tag,
           x.iterations,
           x.converged,
           x.err
           ));
      if (egress_job.rot != x.rot) $display("  rotation registers differ");
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  task automatic clear_model();
    jobs.delete();
    send_q.delete();
    expect_q.delete();
    issue_q.delete();
    layer_q.delete();
    write_q.delete();
    e2_q.delete();
    e1_delta_q.delete();
    e1_z_q.delete();
    for (int b = 0; b < 2; b++) for (int c = 0; c < COLS; c++) pend[b][c] = 0;
    bank_free_at = '{0, 0};
    bank_iter    = '{0, 0};
    next_bank    = 0;
    seq_iter     = 1;
    seq_layer    = 0;
    seq_index    = 0;
    seq_started  = 0;
    seq_spec     = 0;
    prev_stopped = 1;
    spec_open    = 0;
    edges_out    = 0;
    layers_out   = 0;
    wr_left      = 0;
    last_write   = 0;
    held_layers  = 0;
    skipped      = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      take_verdict();
      check_issue();
      check_e1_e2();
      check_early();
      take_events();
      check_stop();
      take_egress();
      take_desc();
      drive_writes();
      drive_desc();
      egress_ready <= $urandom_range(0, 99) < set_ready_pct;
    end
    cyc++;
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic settings();
    case (test_name)
      "basic": begin
        set_stop_pct   = 0;
        set_reject_pct = 0;
      end
      "stop": begin
        set_stop_pct = 100;
        set_iter_max = 8;
      end
      "reject": begin
        set_reject_pct = 60;
        set_ready_pct  = 40;
      end
      "hazard": begin
        set_dmin = 2;
        set_dmax = 6;
        set_span = 7;
      end
      "dense": begin
        set_dmin     = 14;
        set_dmax     = DEG_MAX;
        set_span     = COLS;
        set_m_full   = 1;
        set_iter_max = 3;
      end
      "slack": begin
        set_slack     = 12;
        set_ready_pct = 70;
      end
      "limits": begin
        set_dmin     = 15;
        set_dmax     = DEG_MAX;
        set_groups   = 4;
        set_slack    = 30;
        set_iter_max = 3;
      end
      "reset": begin
        set_reset_at = 1;
      end
      "verdict_first": begin
        set_stop_pct = 100;
        set_iter_max = 6;
        set_hold     = 8;
        set_shared   = 1;
      end
      "target46", "target4": begin
        set_jobs       = 6;
        set_reject_pct = 0;
        set_stop_pct   = 0;
        set_iter_min   = 8;
        set_iter_max   = 8;
        set_load_min   = 0;
        set_load_max   = 0;
        set_z          = 384;
        set_m          = (test_name == "target46") ? 46 : 4;
      end
      default: begin
        $display("TEST %s FAIL: unknown test", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  endtask

  task automatic run_jobs(input int first, input int count);
    int since;
    for (int n = first; n < first + count; n++) plan_job(n);
    since = 0;
    while ((send_q.size() != 0 || expect_q.size() != 0) && since < 20000) begin
      int handed_before;
      handed_before = handed;
      @(posedge clk);
      since = (handed != handed_before) ? 0 : since + 1;
    end
    if (since >= 20000)
      fail($sformatf("no job end for 20000 cycles, %0d jobs waiting", expect_q.size()));
  endtask

  initial begin
    int jobs_arg;
    int start;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    // the unit list names runs ctrl_<test>
    if (test_name.len() > 5 && test_name.substr(0, 4) == "ctrl_") begin
      test_name = test_name.substr(5, test_name.len() - 1);
    end
    if ($value$plusargs("jobs=%d", jobs_arg)) set_jobs = jobs_arg;
    settings();
    make_lifting();
    make_table();
    if (set_m != 0) begin
      if (!$value$plusargs("GRAPH=%s", set_graph) || !load_table(set_graph)) begin
        $display("FAIL: no base-graph file (+GRAPH=...)");
        $display("TEST %s FAIL", test_name);
        $fatal(1, "no base-graph file");
      end
    end
    clear_model();
    accepted = 0;
    handed   = 0;
    lost     = 0;
    issued   = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (set_reset_at != 0) begin
      // jobs in every stage when the reset comes, then a clean restart
      for (int n = 0; n < 6; n++) plan_job(n);
      repeat ($urandom_range(300, 900)) @(posedge clk);
      @(negedge clk);
      rst_n       = 1'b0;
      desc_valid  = 1'b0;
      write_valid = 1'b0;
      layer_valid = 1'b0;
      repeat (3) @(posedge clk);
      clear_model();
      rst_n <= 1'b1;
      @(posedge clk);
      if (busy) fail("busy after reset");
    end

    start = cyc;
    run_jobs(100, set_jobs);
    repeat (20) @(posedge clk);

    if (busy) fail("busy with no job left");
    if (edges_out != 0 || layers_out != 0) fail("edges or layers still outstanding");
    if (lost != 0) fail($sformatf("%0d issue cycles lost", lost));
    if (set_hold != 0) begin
      // the skip must have happened, and every verdict that came first seen
      $display("%0d layers held back, %0d verdicts ahead of the speculative layer, %0d layers skipped",
               held_layers, dut.u_ctrl_checker.verdict_first, skipped);
      if (skipped == 0) fail("no speculative layer skipped");
      if (dut.u_ctrl_checker.verdict_first < skipped) fail("fewer verdicts ahead than layers skipped");
    end
    if (dut.u_ctrl_checker.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", dut.u_ctrl_checker.failures));
    end
    $display("%0d jobs, %0d edges issued in %0d cycles", set_jobs, issued, cyc - start);
    if (set_m != 0) begin
      // steady period between the starts of the middle jobs
      int period;
      int target;
      period = (first_issue[first_issue.size()-2] - first_issue[1]) / (first_issue.size() - 3);
      target = (set_m == 46) ? 4000 : 1000;
      $display("base graph 1, M = %0d, Z = %0d, 8 iterations: %0d cycles per block", set_m, set_z,
               period);
      if (period >= target)
        fail($sformatf("%0d cycles per block, target below %0d", period, target));
    end
    if (errors != 0) begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "%0d failures", errors);
    end
    $display("TEST %s PASS", test_name);
    $finish;
  end

endmodule
