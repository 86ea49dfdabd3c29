// =============================================================================
// tb_dzg_siso.sv : SISO worker and NII store unit testbench
// =============================================================================

// verilator lint_off DECLFILENAME
module tb;
  // verilator lint_on DECLFILENAME
  import dzg_pkg::*;

  parameter int WORKER = 1;

  // worker output of the inner-window entry, from the control time of the
  // window's first step
  localparam int NiiWrLat = IN_LAT + 4 * WIN_LEN + 2;
  // stream end offered to the neighbour, from the control time of the
  // segment's last step
  localparam int HandLat = IN_LAT + 4;
  // c0' - c0 - 2 S0
  localparam int HalfGap = 2 * WIN_LEN - 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT - QPP_RD_LAT + 1;

  typedef struct {
    ext_word_t               word;
    logic signed [LLR_W-1:0] sys;
    logic signed [LLR_W-1:0] par;
  } input_t;

  typedef struct {
    ext_word_t word;
    logic      agree;
    int        half;
    int        step;
  } output_t;

  typedef struct {
    nii_vec_t vec;
    int       key;
    int       lane;
    int       row;
  } nii_check_t;

  // alpha(S0), beta(S0), alpha(S0 - 6) and beta(S0 + 6)
  typedef struct {
    nii_vec_t [3:0] vec;
    logic           code;
    int             half;
  } bnd_check_t;

  typedef struct {
    nii_vec_t vec;
    int       half;
  } hand_check_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic clk;
  logic rst_n;
  logic running;
  int cycle;

  string test_name;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = 1'b1;
      cycle++;
      #1 clk = 1'b0;
    end
  end

  // ===========================================================================
  // Design under test and NII store
  // ===========================================================================

  logic                  iterctl_all_hi_pre;
  hi_cfg_t               iterctl_all_hi_cfg;
  step_t                 sched_all_step;
  ext_word_t             xbar_siso_rd_data;
  logic      [LLR_W-1:0] llrbuf_siso_sys;
  logic      [LLR_W-1:0] llrbuf_siso_par;
  nii_vec_t              siso_prev_alpha;
  nii_vec_t              siso_next_alpha;
  nii_vec_t              siso_next_beta;
  nii_vec_t              siso_prev_beta;
  nii_vec_t  [      1:0] tail_siso_beta;
  nii_vec_t  [   NW-1:0] nii_siso_rd_data;
  nii_vec_t  [   NW-1:0] siso_nii_wr_data;
  nii_vec_t              worker_nii_wr_data;
  nii_vec_t  [   NW-1:0] lane_noise;
  ext_word_t             siso_xbar_wr_data;
  logic                  siso_iterctl_hard_valid;
  logic                  siso_iterctl_hard;
  logic                  siso_iterctl_agree;

  dzg_siso #(
      .WORKER(WORKER)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .iterctl_all_hi_pre     (iterctl_all_hi_pre),
      .iterctl_all_hi_cfg     (iterctl_all_hi_cfg),
      .sched_all_step         (sched_all_step),
      .xbar_siso_rd_data      (xbar_siso_rd_data),
      .llrbuf_siso_sys        (llrbuf_siso_sys),
      .llrbuf_siso_par        (llrbuf_siso_par),
      .siso_prev_alpha        (siso_prev_alpha),
      .siso_next_alpha        (siso_next_alpha),
      .siso_next_beta         (siso_next_beta),
      .siso_prev_beta         (siso_prev_beta),
      .tail_siso_beta         (tail_siso_beta),
      .nii_siso_rd_data       (nii_siso_rd_data[WORKER]),
      .siso_nii_wr_data       (worker_nii_wr_data),
      .siso_xbar_wr_data      (siso_xbar_wr_data),
      .siso_iterctl_hard_valid(siso_iterctl_hard_valid),
      .siso_iterctl_hard      (siso_iterctl_hard),
      .siso_iterctl_agree     (siso_iterctl_agree)
  );

  dzg_nii_store u_nii_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .iterctl_all_hi_pre(iterctl_all_hi_pre),
      .iterctl_all_hi_cfg(iterctl_all_hi_cfg),
      .sched_all_step    (sched_all_step),
      .nii_siso_rd_data  (nii_siso_rd_data),
      .siso_nii_wr_data  (siso_nii_wr_data)
  );

  // The other lanes carry noise, so a wrong lane or group enable corrupts
  // this worker's entries
  always_comb begin
    for (int i = 0; i < NW; i++) begin
      siso_nii_wr_data[i] = (i == WORKER) ? worker_nii_wr_data : lane_noise[i];
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      for (int i = 0; i < NW; i++) lane_noise[i] = nii_vec_t'({$urandom, $urandom});
    end
  end

  // ===========================================================================
  // Scoreboard keyed by cycle
  // ===========================================================================

  input_t      input_at     [int];
  output_t     output_at    [int];
  nii_check_t  nii_at       [int];
  nii_check_t  store_at     [int];
  bnd_check_t  bnd_at       [int];
  nii_vec_t    prev_alpha_at[int];
  nii_vec_t    next_beta_at [int];
  hand_check_t next_alpha_at[int];
  hand_check_t prev_beta_at [int];
  int          errors;
  int          checks;

  string       bnd_name     [4] = '{"alpha(S0)", "beta(S0)", "alpha(S0 - 6)", "beta(S0 + 6)"};

  function automatic string vec_str(input nii_vec_t vec);
    string text = "";
    for (int s = 1; s < STATES; s++) text = {text, $sformatf(" %0d", $signed(vec[s]))};
    return text;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("%0t cycle %0d: MISMATCH %s", $time, cycle, text);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    forever begin
      @(negedge clk);
      if (!running) continue;
      // inputs at c + IN_LAT, noise elsewhere
      // neighbour stream ends from the cycle a neighbour offers them
      if (prev_alpha_at.exists(cycle)) begin
        siso_prev_alpha = prev_alpha_at[cycle];
        prev_alpha_at.delete(cycle);
      end
      if (next_beta_at.exists(cycle)) begin
        siso_next_beta = next_beta_at[cycle];
        next_beta_at.delete(cycle);
      end

      if (input_at.exists(cycle)) begin
        xbar_siso_rd_data = input_at[cycle].word;
        llrbuf_siso_sys   = input_at[cycle].sys;
        llrbuf_siso_par   = input_at[cycle].par;
        input_at.delete(cycle);
      end else begin
        xbar_siso_rd_data = ext_word_t'($urandom);
        llrbuf_siso_sys   = LLR_W'($urandom);
        llrbuf_siso_par   = LLR_W'($urandom);
      end

      // step outputs
      if (output_at.exists(cycle)) begin
        output_t exp_out;
        exp_out = output_at[cycle];
        output_at.delete(cycle);
        checks++;
        if (!siso_iterctl_hard_valid) begin
          fail($sformatf("half %0d step %0d: no output", exp_out.half, exp_out.step));
        end else if (siso_xbar_wr_data !== exp_out.word || siso_iterctl_hard !== exp_out.word.hard ||
                     siso_iterctl_agree !== exp_out.agree) begin
          fail($sformatf(
               "half %0d step %0d: E %0d hard %0d sys %0d agree %0d, expected %0d %0d %0d %0d",
               exp_out.half,
               exp_out.step,
               $signed(
                   siso_xbar_wr_data.ext
               ),
               siso_xbar_wr_data.hard,
               $signed(
                   siso_xbar_wr_data.sys
               ),
               siso_iterctl_agree,
               $signed(
                   exp_out.word.ext
               ),
               exp_out.word.hard,
               $signed(
                   exp_out.word.sys
               ),
               exp_out.agree
               ));
        end
      end else if (siso_iterctl_hard_valid) begin
        fail("output without a step");
      end

      // inner-window entries
      if (nii_at.exists(cycle)) begin
        checks++;
        if (worker_nii_wr_data !== nii_at[cycle].vec) begin
          fail($sformatf(
               "NII entry at %0d:%s, expected%s",
               nii_at[cycle].key,
               vec_str(
                   worker_nii_wr_data
               ),
               vec_str(
                   nii_at[cycle].vec
               )
               ));
        end
        store_at[cycle+1] = nii_at[cycle];
        nii_at.delete(cycle);
      end

      // the entry lands in lane nii_fold * N + WORKER of its row
      if (store_at.exists(cycle)) begin
        nii_check_t exp_store;
        exp_store = store_at[cycle];
        store_at.delete(cycle);
        checks++;
        if (!u_nii_store.wr_valid_q || !u_nii_store.wr_group_en_q[exp_store.lane/GROUP_SIZE] ||
            int'(u_nii_store.wr_row_q) != exp_store.row ||
            u_nii_store.wr_row_data_q[exp_store.lane/GROUP_SIZE][exp_store.lane%GROUP_SIZE] !==
            exp_store.vec) begin
          fail($sformatf(
               "NII store write of entry at %0d misses lane %0d row %0d",
               exp_store.key,
               exp_store.lane,
               exp_store.row
               ));
        end
      end

      // own stream ends in the cycles the neighbours may take them
      if (next_alpha_at.exists(cycle)) begin
        checks++;
        if (siso_next_alpha !== next_alpha_at[cycle].vec) begin
          fail($sformatf(
               "half %0d alpha(W) to the next worker:%s, expected%s",
               next_alpha_at[cycle].half,
               vec_str(
                   siso_next_alpha
               ),
               vec_str(
                   next_alpha_at[cycle].vec
               )
               ));
        end
        next_alpha_at.delete(cycle);
      end
      if (prev_beta_at.exists(cycle)) begin
        checks++;
        if (siso_prev_beta !== prev_beta_at[cycle].vec) begin
          fail($sformatf(
               "half %0d beta(0) to the previous worker:%s, expected%s",
               prev_beta_at[cycle].half,
               vec_str(
                   siso_prev_beta
               ),
               vec_str(
                   prev_beta_at[cycle].vec
               )
               ));
        end
        prev_beta_at.delete(cycle);
      end

      // stored boundary vectors once the half-iteration has drained
      if (bnd_at.exists(cycle)) begin
        bnd_check_t exp_bnd;
        nii_vec_t [3:0] got;
        exp_bnd = bnd_at[cycle];
        bnd_at.delete(cycle);
        got[0] = u_dut.alpha_mid_q[exp_bnd.code];
        got[1] = u_dut.beta_mid_q[exp_bnd.code];
        got[2] = u_dut.alpha_acq_q[exp_bnd.code];
        got[3] = u_dut.beta_acq_q[exp_bnd.code];
        for (int i = 0; i < 4; i++) begin
          checks++;
          if (got[i] !== exp_bnd.vec[i]) begin
            fail($sformatf(
                 "half %0d %0s:%s, expected%s",
                 exp_bnd.half,
                 bnd_name[i],
                 vec_str(
                     got[i]
                 ),
                 vec_str(
                     exp_bnd.vec[i]
                 )
                 ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Vector file
  // ===========================================================================

  int fd;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  function automatic nii_vec_t read_vec();
    nii_vec_t vec;
    for (int s = 1; s < STATES; s++) vec[s] = NII_W'(read_int());
    return vec;
  endfunction

  function automatic nii_vec_t noise_vec();
    return nii_vec_t'({$urandom, $urandom});
  endfunction

  // ===========================================================================
  // Step control, architecture 3.1
  // ===========================================================================

  task automatic wait_cycle(input int target);
    @(negedge clk);
    while (cycle < target) @(negedge clk);
    if (cycle != target) $fatal(1, "schedule slipped to cycle %0d, wanted %0d", cycle, target);
  endtask

  task automatic run_half(input int half, input logic [NLOG_W-1:0] n_log2, input int w,
                          input alg_e alg, input int c0);
    int         s_len         [ 2];
    int         windows       [ 2];
    int         first_len     [ 2];
    int         code;
    logic       first_of_job;
    logic       first_of_code;
    int         exp_e         [];
    int         exp_hard      [];
    int         exp_sys       [];
    input_t     step_in       [];
    nii_vec_t   nii_exp       [int];
    int         nii_name      [int];
    nii_vec_t   alpha_0;
    nii_vec_t   beta_w;
    logic       has_alpha_w;
    logic       has_beta_0;
    nii_vec_t   alpha_w;
    nii_vec_t   beta_0;
    bnd_check_t bnd;
    hi_cfg_t    cfg;
    int         entries;

    code          = read_int();
    first_of_job  = read_int() != 0;
    first_of_code = read_int() != 0;

    exp_e         = new[w];
    exp_hard      = new[w];
    exp_sys       = new[w];
    step_in       = new[w];

    wait_cycle(c0 - PRE_LEAD);
    alpha_0 = read_vec();
    beta_w  = read_vec();
    for (int t = 0; t < w; t++) begin
      step_in[t].sys       = LLR_W'(read_int());
      step_in[t].par       = LLR_W'(read_int());
      step_in[t].word.hard = 1'(read_int());
      step_in[t].word.sys  = LLR_W'(read_int());
      step_in[t].word.ext  = EXT_W'(read_int());
      exp_e[t]             = read_int();
      exp_hard[t]          = read_int();
      exp_sys[t]           = read_int();
    end
    for (int i = 0; i < 4; i++) bnd.vec[i] = read_vec();
    has_alpha_w = read_int() != 0;
    if (has_alpha_w) alpha_w = read_vec();
    has_beta_0 = read_int() != 0;
    if (has_beta_0) beta_0 = read_vec();
    entries = read_int();
    for (int i = 0; i < entries; i++) begin
      int name;
      int key;
      name          = read_int();
      key           = read_int();
      nii_name[key] = name;
      nii_exp[key]  = read_vec();
    end

    s_len[0] = (w + 1) / 2;
    s_len[1] = w / 2;
    for (int s = 0; s < 2; s++) begin
      windows[s]   = (s_len[s] + WIN_LEN - 1) / WIN_LEN;
      first_len[s] = s_len[s] - WIN_LEN * (windows[s] - 1);
    end

    cfg                = '0;
    cfg.code           = 1'(code);
    cfg.first_of_job   = first_of_job;
    cfg.first_of_code  = first_of_code;
    cfg.alg            = alg;
    cfg.geom.n_log2    = n_log2;
    cfg.geom.w         = K_W'(w);
    cfg.geom.s0        = SEG_W'(s_len[0]);
    cfg.geom.s1        = SEG_W'(s_len[1]);
    iterctl_all_hi_cfg = cfg;
    iterctl_all_hi_pre = 1'b1;
    @(negedge clk);
    iterctl_all_hi_pre = 1'b0;

    // The neighbour ports carry noise until the neighbours' stream ends are
    // captured in the last slot, so an early use of them fails
    begin
      int last_c;
      last_c                          = c0 + 2 * (s_len[0] - 1);
      prev_alpha_at[c0]               = noise_vec();
      next_beta_at[c0]                = noise_vec();
      prev_alpha_at[last_c+1+HandLat] = alpha_0;
      next_beta_at[last_c+HandLat]    = beta_w;
      if (has_alpha_w) next_alpha_at[last_c+1+HandLat] = '{vec: alpha_w, half: half};
      if (has_beta_0) begin
        for (int late = 0; late <= 2; late++) begin
          prev_beta_at[last_c+HandLat+late] = '{vec: beta_0, half: half};
        end
      end
    end

    for (int q = 0; q < s_len[0]; q++) begin
      for (int s = 0; s < 2; s++) begin
        int    c;
        int    j;
        step_t step;
        c = c0 + 2 * q + s;
        j = q - ((s == 1) ? (s_len[0] - s_len[1]) : 0);
        wait_cycle(c);
        step = '0;
        if (j >= 0) begin
          int win;
          int pos;
          int win_len;
          int last_slot;
          int t;
          t              = (s == 1) ? s_len[0] + j : s_len[0] - 1 - j;
          win            = (j < first_len[s]) ? 0 : 1 + (j - first_len[s]) / WIN_LEN;
          pos            = (win == 0) ? j : (j - first_len[s]) % WIN_LEN;
          win_len        = (win == 0) ? first_len[s] : WIN_LEN;
          last_slot      = q + (win_len - 1 - pos);

          step.valid     = 1'b1;
          step.seg       = 1'(s);
          step.seg_first = (j == 0);
          step.seg_last  = (j == s_len[s] - 1);
          step.win_first = (pos == 0);
          step.win_last  = (pos == win_len - 1);
          step.step      = K_W'(t);
          if (pos == 0 && win > 0) begin
            int entry;
            int key;
            // alpha(lo - 1) at the first read step of segment 0's next
            // window, beta(b + 1) one above that of segment 1
            key            = (s == 0) ? t : t + 1;
            entry          = (s == 0) ? win - 1 : (windows[0] - 1) + (win - 1);
            step.nii_valid = 1'b1;
            step.nii_fold  = FOLD_W'(entry / NII_ENTRIES);
            step.nii_row   = NII_ROW_W'(code * NII_ENTRIES + entry % NII_ENTRIES);
            if (!nii_exp.exists(key) || nii_name[key] != s) begin
              $fatal(1, "model has no NII entry for segment %0d at %0d", s, key);
            end
            nii_at[c+NiiWrLat] = '{
                vec: nii_exp[key],
                key: key,
                lane: (entry / NII_ENTRIES) * (1 << n_log2) + WORKER,
                row: code * NII_ENTRIES + entry % NII_ENTRIES
            };
          end

          input_at[c+IN_LAT] = step_in[t];
          begin
            output_t out;
            int      write_c;
            write_c       = c0 + 2 * (2 * last_slot + 1 - q) + s;
            out.word.hard = 1'(exp_hard[t]);
            out.word.sys  = LLR_W'(exp_sys[t]);
            out.word.ext  = EXT_W'(exp_e[t]);
            out.agree     = (out.word.hard == step_in[t].word.hard);
            out.half      = half;
            out.step      = t;
            if (output_at.exists(write_c + IN_LAT + SISO_LAT))
              $fatal(1, "two outputs in one cycle");
            output_at[write_c+IN_LAT+SISO_LAT] = out;
          end
        end
        sched_all_step = step;
      end
    end
    wait_cycle(c0 + 2 * s_len[0]);
    sched_all_step = '0;

    bnd.code = 1'(code);
    bnd.half = half;
    bnd_at[c0+2*s_len[0]+HalfGap] = bnd;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string path;
    int    cases;
    int    next_c0;

    if (!$value$plusargs("vectors=%s", path)) path = "siso_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    rst_n              = 1'b0;
    running            = 1'b0;
    iterctl_all_hi_pre = 1'b0;
    iterctl_all_hi_cfg = '0;
    sched_all_step     = '0;
    siso_prev_alpha    = '0;
    siso_next_beta     = '0;
    tail_siso_beta     = '0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    next_c0 = cycle + 20;

    cases   = read_int();
    for (int case_index = 0; case_index < cases; case_index++) begin
      int n_log2;
      int w;
      int alg;
      int halves;
      int gap;
      n_log2 = read_int();
      w      = read_int();
      alg    = read_int();
      halves = read_int();
      gap    = read_int();
      $display("case %0d: W %0d alg %0d N %0d worker %0d, %0d half-iterations", case_index, w, alg,
               1 << n_log2, WORKER, halves);
      // the previous job has drained before its tails change
      wait_cycle(next_c0 - PRE_LEAD - 1);
      tail_siso_beta[0] = read_vec();
      tail_siso_beta[1] = read_vec();
      for (int half = 1; half <= halves; half++) begin
        run_half(half, NLOG_W'(n_log2), w, alg_e'(alg), next_c0);
        next_c0 = next_c0 + 2 * ((w + 1) / 2) + HalfGap + gap;
      end
      next_c0 = next_c0 + XBAR_WR_LAT + 2;
    end

    wait_cycle(next_c0 + 20);
    if (output_at.size() != 0 || nii_at.size() != 0 || store_at.size() != 0 ||
        bnd_at.size() != 0 || next_alpha_at.size() != 0 || prev_beta_at.size() != 0) begin
      fail($sformatf(
           "%0d outputs, %0d NII writes, %0d boundary and %0d stream end checks left",
           output_at.size(),
           nii_at.size(),
           bnd_at.size(),
           next_alpha_at.size() + prev_beta_at.size()
           ));
    end
    $display("SISO unit test: %0d checks, %0d mismatches", checks, errors);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit";
    if (errors != 0) $error("TEST %0s FAIL: %0d mismatches", test_name, errors);
    else if (checks == 0) $error("TEST %0s FAIL: nothing was checked", test_name);
    else $display("TEST %0s PASS", test_name);
    $finish;
  end

endmodule
