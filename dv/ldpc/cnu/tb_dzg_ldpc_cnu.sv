// =============================================================================
// tb_dzg_ldpc_cnu.sv : cnu layered decoding against the reference vectors
// =============================================================================

module tb;
  import dzg_ldpc_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         shift_cnu_valid = 1'b0;
  logic            [WORD_W-1:0] shift_cnu_data = '0;
  logic                         ctrl_cnu_early_valid = 1'b0;
  ldpc_edge_t                   ctrl_cnu_early_edge = '0;
  logic                         ctrl_cnu_valid = 1'b0;
  ldpc_edge_t                   ctrl_cnu_edge = '0;
  ldpc_ctx_t                    ctrl_cnu_ctx                  [2];
  logic                         ctrl_cnu_verdict_valid = 1'b0;
  logic                         ctrl_cnu_verdict_drop = 1'b0;
  logic                         cnu_appmem_wr_valid;
  logic                         cnu_appmem_wr_bank;
  logic            [ COL_W-1:0] cnu_appmem_wr_col;
  logic            [WORD_W-1:0] cnu_appmem_wr_data;
  logic                         cnu_ctrl_write_valid;
  ldpc_write_evt_t              cnu_ctrl_write;
  logic                         cnu_ctrl_layer_valid;
  ldpc_layer_evt_t              cnu_ctrl_layer;

  always #1 clk = !clk;

  initial begin
    ctrl_cnu_ctx[0] = '{z: Z_W'(1), alpha: ALPHA_W'(16), beta: '0};
    ctrl_cnu_ctx[1] = '{z: Z_W'(1), alpha: ALPHA_W'(16), beta: '0};
  end

  dzg_ldpc_cnu dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .shift_cnu_valid       (shift_cnu_valid),
      .shift_cnu_data        (shift_cnu_data),
      .ctrl_cnu_early_valid  (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge   (ctrl_cnu_early_edge),
      .ctrl_cnu_valid        (ctrl_cnu_valid),
      .ctrl_cnu_edge         (ctrl_cnu_edge),
      .ctrl_cnu_ctx          (ctrl_cnu_ctx),
      .ctrl_cnu_verdict_valid(ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop (ctrl_cnu_verdict_drop),
      .cnu_appmem_wr_valid   (cnu_appmem_wr_valid),
      .cnu_appmem_wr_bank    (cnu_appmem_wr_bank),
      .cnu_appmem_wr_col     (cnu_appmem_wr_col),
      .cnu_appmem_wr_data    (cnu_appmem_wr_data),
      .cnu_ctrl_write_valid  (cnu_ctrl_write_valid),
      .cnu_ctrl_write        (cnu_ctrl_write),
      .cnu_ctrl_layer_valid  (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer        (cnu_ctrl_layer)
  );

  // ===========================================================================
  // Vector records
  // ===========================================================================

  typedef struct {
    int cycle;
    int bank;
    int z;
    int alpha;
    int beta;
  } job_t;

  typedef struct {
    int                job;
    int                bank;
    int                col;
    logic [WORD_W-1:0] word;
  } load_t;

  typedef struct {
    int                t;
    int                bank;
    int                layer;
    int                index;
    int                col;
    int                shift;
    int                first;
    int                last;
    int                first_iter;
    int                spec;
    logic [WORD_W-1:0] word;
  } edge_t;

  typedef struct {
    int cycle;
    int drop;
  } verdict_t;

  typedef struct {
    int                cycle;
    int                bank;
    int                col;
    int                shift;
    int                dropped;
    logic [WORD_W-1:0] data;
  } write_t;

  typedef struct {
    int cycle;
    int bank;
    int ok;
    int dropped;
  } layer_t;

  job_t     jobs             [$];
  load_t    loads            [$];
  edge_t    edges            [$];
  verdict_t verdicts         [$];
  write_t   writes           [$];
  layer_t   layers           [$];
  int       records          [$];

  string    test_name;
  string    first_error = "";
  int       errors = 0;
  int       cycle = -4;
  int       last_cycle = 0;
  int       edge_count = 0;
  int       write_count = 0;
  int       layer_count = 0;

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
    int    zmax;
    string key;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1 || key == "end") break;
      case (key)
        "zmax": begin
          code = $fscanf(fd, "%d", zmax);
          if (zmax != Z_MAX) $fatal(1, "vectors for Z_MAX %0d, DUT built for %0d", zmax, Z_MAX);
        end
        "job": begin
          job_t j;
          code = $fscanf(fd, "%d %d %d %d %d", j.cycle, j.bank, j.z, j.alpha, j.beta);
          jobs.push_back(j);
        end
        "load": begin
          load_t l;
          code  = $fscanf(fd, "%d %d %h", l.bank, l.col, l.word);
          l.job = jobs.size() - 1;
          loads.push_back(l);
        end
        "edge": begin
          edge_t e;
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %h",
              e.t,
              e.bank,
              e.layer,
              e.index,
              e.col,
              e.shift,
              e.first,
              e.last,
              e.first_iter,
              e.spec,
              e.word
          );
          edges.push_back(e);
        end
        "verdict": begin
          verdict_t v;
          code = $fscanf(fd, "%d %d", v.cycle, v.drop);
          verdicts.push_back(v);
        end
        "write": begin
          write_t w;
          code =
              $fscanf(fd, "%d %d %d %d %d %h", w.cycle, w.bank, w.col, w.shift, w.dropped, w.data);
          writes.push_back(w);
          if (w.cycle > last_cycle) last_cycle = w.cycle;
        end
        "layer": begin
          layer_t l;
          code = $fscanf(fd, "%d %d %d %d", l.cycle, l.bank, l.ok, l.dropped);
          layers.push_back(l);
        end
        "record": begin
          int row;
          code = $fscanf(fd, "%d", row);
          records.push_back(row);
        end
        default: $fatal(1, "unknown line %s in %s", key, path);
      endcase
    end
    $fclose(fd);
    if (edges.size() == 0 || writes.size() != edges.size()) begin
      $fatal(1, "vector file %s holds %0d edges and %0d writes", path, edges.size(), writes.size());
    end
  endtask

  // ===========================================================================
  // Behavioural APP store, one word and rotation per bank and column
  // ===========================================================================

  logic [WORD_W-1:0] store    [2] [COLS];
  int                store_rot[2] [COLS];
  int                bank_z   [2];

  function automatic logic [WORD_W-1:0] rotate(input logic [WORD_W-1:0] word, input int delta,
                                               input int z);
    logic [WORD_W-1:0] out;
    out = '0;
    for (int lane = 0; lane < z; lane++) begin
      int from;
      from = lane + delta;
      if (from >= z) from -= z;
      out[lane*APP_W+:APP_W] = word[from*APP_W+:APP_W];
    end
    return out;
  endfunction

  // ===========================================================================
  // Stimulus and checks, one pass per clock edge
  // ===========================================================================

  int                job_next = 0;
  int                e0_next = 0;
  int                e1_next = 0;
  int                e2_next = 0;
  int                e3_next = 0;
  int                verdict_next = 0;
  logic [WORD_W-1:0] e0_word          [$];

  always @(posedge clk) begin
    // outputs of the cycle that ends here
    if (rst_n) check_cycle();

    cycle++;
    if (cycle == 0) rst_n <= 1'b1;

    // job contexts and loads
    while (job_next < jobs.size() && jobs[job_next].cycle == cycle) begin
      job_t j;
      j = jobs[job_next];
      ctrl_cnu_ctx[j.bank] <= '{z: Z_W'(j.z), alpha: ALPHA_W'(j.alpha), beta: BETA_W'(j.beta)};
      bank_z[j.bank] = j.z;
      foreach (loads[i]) begin
        if (loads[i].job == job_next) begin
          store[loads[i].bank][loads[i].col]     = loads[i].word;
          store_rot[loads[i].bank][loads[i].col] = 0;
        end
      end
      job_next++;
    end

    // E0: APP read in the rotation of the edge
    if (e0_next < edges.size() && edges[e0_next].t == cycle) begin
      edge_t              e;
      int                 delta;
      logic  [WORD_W-1:0] word;
      e     = edges[e0_next];
      delta = e.shift - store_rot[e.bank][e.col];
      if (delta < 0) delta += bank_z[e.bank];
      word = rotate(store[e.bank][e.col], delta, bank_z[e.bank]);
      if (word !== e.word) begin
        fail($sformatf(
             "APP read of bank %0d col %0d: store gives %h, vectors %h", e.bank, e.col, word, e.word
             ));
      end
      e0_word.push_back(word);
      e0_next++;
    end

    // E1: early edge tag
    ctrl_cnu_early_valid <= 1'b0;
    if (e1_next < edges.size() && edges[e1_next].t + 1 == cycle) begin
      edge_t e;
      e = edges[e1_next];
      ctrl_cnu_early_valid <= 1'b1;
      ctrl_cnu_early_edge <= '{
          bank: e.bank[0],
          layer: LAYER_W'(e.layer),
          index: EDGE_W'(e.index),
          col: COL_W'(e.col),
          shift: SHIFT_W'(e.shift),
          first: e.first[0],
          last: e.last[0],
          first_iter: e.first_iter[0],
          spec: e.spec[0]
      };
      e1_next++;
    end

    // E2: edge tag
    ctrl_cnu_valid <= 1'b0;
    if (e2_next < edges.size() && edges[e2_next].t + 2 == cycle) begin
      edge_t e;
      e = edges[e2_next];
      ctrl_cnu_valid <= 1'b1;
      ctrl_cnu_edge <= '{
          bank: e.bank[0],
          layer: LAYER_W'(e.layer),
          index: EDGE_W'(e.index),
          col: COL_W'(e.col),
          shift: SHIFT_W'(e.shift),
          first: e.first[0],
          last: e.last[0],
          first_iter: e.first_iter[0],
          spec: e.spec[0]
      };
      e2_next++;
    end

    // E3: rotated word
    shift_cnu_valid <= 1'b0;
    if (e3_next < edges.size() && edges[e3_next].t + 3 == cycle) begin
      shift_cnu_valid <= 1'b1;
      shift_cnu_data  <= e0_word.pop_front();
      e3_next++;
    end

    // verdict pulses
    ctrl_cnu_verdict_valid <= 1'b0;
    if (verdict_next < verdicts.size() && verdicts[verdict_next].cycle == cycle) begin
      ctrl_cnu_verdict_valid <= 1'b1;
      ctrl_cnu_verdict_drop  <= verdicts[verdict_next].drop[0];
      verdict_next++;
    end
  end

  // ===========================================================================
  // Output checks
  // ===========================================================================

  task automatic check_cycle();
    // APP writes and write events
    if (cnu_appmem_wr_valid && !cnu_ctrl_write_valid) fail("APP write without a write event");
    if (cnu_ctrl_write_valid) begin
      if (writes.size() == 0) begin
        fail("write event beyond the expected ones");
      end else begin
        write_t w;
        w = writes.pop_front();
        write_count++;
        if (w.cycle != cycle) begin
          fail($sformatf("write %0d at cycle %0d, expected %0d", write_count, cycle, w.cycle));
        end
        if (int'(cnu_ctrl_write.bank) != w.bank || int'(cnu_ctrl_write.col) != w.col
            || int'(cnu_ctrl_write.shift) != w.shift || int'(cnu_ctrl_write.dropped) != w.dropped) begin
          fail($sformatf(
               "write event %0d: bank %0d col %0d shift %0d dropped %0d, expected %0d %0d %0d %0d",
               write_count,
               cnu_ctrl_write.bank,
               cnu_ctrl_write.col,
               cnu_ctrl_write.shift,
               cnu_ctrl_write.dropped,
               w.bank,
               w.col,
               w.shift,
               w.dropped
               ));
        end
        if (w.dropped != 0) begin
          if (cnu_appmem_wr_valid) fail($sformatf("APP write %0d was to be dropped", write_count));
        end else if (!cnu_appmem_wr_valid) begin
          fail($sformatf("APP write %0d missing", write_count));
        end else if (int'(cnu_appmem_wr_bank) != w.bank || int'(cnu_appmem_wr_col) != w.col
                     || cnu_appmem_wr_data !== w.data) begin
          fail($sformatf(
               "APP write %0d: bank %0d col %0d data %h, expected %0d %0d %h",
               write_count,
               cnu_appmem_wr_bank,
               cnu_appmem_wr_col,
               cnu_appmem_wr_data,
               w.bank,
               w.col,
               w.data
               ));
        end
        if (cnu_appmem_wr_valid) begin
          store[cnu_appmem_wr_bank][cnu_appmem_wr_col]     = cnu_appmem_wr_data;
          store_rot[cnu_appmem_wr_bank][cnu_appmem_wr_col] = int'(cnu_ctrl_write.shift);
        end
      end
    end else if (writes.size() != 0 && writes[0].cycle == cycle) begin
      fail($sformatf("write %0d missing at cycle %0d", write_count + 1, cycle));
      void'(writes.pop_front());
      write_count++;
    end

    // layer events
    if (cnu_ctrl_layer_valid) begin
      if (layers.size() == 0) begin
        fail("layer event beyond the expected ones");
      end else begin
        layer_t l;
        l = layers.pop_front();
        layer_count++;
        if (l.cycle != cycle || int'(cnu_ctrl_layer.bank) != l.bank
            || int'(cnu_ctrl_layer.ok) != l.ok || int'(cnu_ctrl_layer.dropped) != l.dropped) begin
          fail($sformatf(
               "layer event %0d at %0d: bank %0d ok %0d dropped %0d, expected %0d: %0d %0d %0d",
               layer_count,
               cycle,
               cnu_ctrl_layer.bank,
               cnu_ctrl_layer.ok,
               cnu_ctrl_layer.dropped,
               l.cycle,
               l.bank,
               l.ok,
               l.dropped
               ));
        end
      end
    end else if (layers.size() != 0 && layers[0].cycle == cycle) begin
      fail($sformatf("layer event %0d missing at cycle %0d", layer_count + 1, cycle));
      void'(layers.pop_front());
      layer_count++;
    end

    // C2V record writes, by row and order, at the first group of macros
    if (dut.u_rec.g_group[0].u_ram.en && dut.u_rec.g_group[0].u_ram.we) begin
      if (records.size() == 0) begin
        fail($sformatf(
             "C2V record write of row %0d beyond the expected ones", dut.u_rec.g_group[0].u_ram.addr
             ));
      end else begin
        int row;
        row = records.pop_front();
        if (int'(dut.u_rec.g_group[0].u_ram.addr) != row) begin
          fail($sformatf(
               "C2V record write of row %0d, expected row %0d", dut.u_rec.g_group[0].u_ram.addr, row
               ));
        end
      end
    end
  endtask

  // ===========================================================================
  // Scenario counts
  // ===========================================================================

  int seen_verdict_late = 0;
  int seen_wb_cancel = 0;
  int seen_wb_blocked = 0;
  int seen_queue_full = 0;
  int seen_banks_mixed = 0;
  int seen_fifo_max = 0;
  int fifo_fill = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_cnu_verdict_valid && dut.u_rec.wb_valid_q && dut.u_rec.wb_hold_q) begin
        seen_verdict_late++;
      end
      if (dut.u_rec.wb_cancel) seen_wb_cancel++;
      if (dut.u_rec.wb_valid_q && !dut.u_rec.wb_hold_q && dut.u_rec.rd_req) seen_wb_blocked++;
      if (dut.u_upd.avail_q == 2 && dut.v2c_all_layer_valid_e4) seen_queue_full++;
      if (ctrl_cnu_valid && cnu_ctrl_write_valid && ctrl_cnu_edge.bank != cnu_ctrl_write.bank) begin
        seen_banks_mixed++;
      end
      fifo_fill = fifo_fill + int'(dut.v2c_upd_push_valid_e3) - int'(dut.u_upd.issue_u0);
      if (fifo_fill > seen_fifo_max) seen_fifo_max = fifo_fill;
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string path;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cnu";
    if (!$value$plusargs("vectors=%s", path)) path = "cnu_vectors.txt";
    read_vectors(path);
    edge_count = edges.size();

    wait (cycle == last_cycle + 40);
    @(negedge clk);
    if (writes.size() != 0) fail($sformatf("%0d writes never came", writes.size()));
    if (layers.size() != 0) fail($sformatf("%0d layer events never came", layers.size()));
    if (records.size() != 0) fail($sformatf("%0d C2V record writes never came", records.size()));
    if (e3_next != edge_count) fail("stimulus not finished");

    if (errors != 0) begin
      $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST %s PASS", test_name);
    $display("%0d edges, %0d layers, %0d cycles", edge_count, layer_count, cycle);
    $display(
        "verdicts on a held record %0d, records cancelled %0d, record writes behind a read %0d",
        seen_verdict_late, seen_wb_cancel, seen_wb_blocked);
    $display("record queue full %0d, two banks in flight %0d, FIFO fill up to %0d",
             seen_queue_full, seen_banks_mixed, seen_fifo_max);
    $finish;
  end

endmodule
