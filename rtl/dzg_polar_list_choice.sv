// =============================================================================
// dzg_polar_list_choice.sv : choice of the path and its result record
// =============================================================================

module dzg_polar_list_choice
  import dzg_polar_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 sched_list_job_end,
    input  logic          [ L_MAX-1:0][PM_W-1:0] path_choice_pm,
    input  logic          [ L_MAX-1:0]           path_choice_crc_zero,
    input  logic          [ L_MAX-1:0]           path_choice_slots,
    input  logic          [TBUF_W-1:0]           path_choice_tbuf,
    output logic                                 list_egress_result_valid,
    output logic          [TBUF_W-1:0]           list_egress_result_buf,
    output polar_result_t                        list_egress_result
);

  localparam int CountW = $clog2(L_MAX + 1);

  // ===========================================================================
  // C1: paths of the ended job
  // ===========================================================================

  // Taken at job end, so that the next job may start in the same cycle
  logic                        end_c1;
  logic [ L_MAX-1:0][PM_W-1:0] pm_c1;
  logic [ L_MAX-1:0]           pass_c1;
  logic [ L_MAX-1:0]           slots_c1;
  logic [TBUF_W-1:0]           tbuf_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_c1 <= 1'b0;
    end else begin
      end_c1 <= sched_list_job_end;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_list_job_end) begin
      pm_c1    <= path_choice_pm;
      pass_c1  <= path_choice_crc_zero & path_choice_slots;
      slots_c1 <= path_choice_slots;
      tbuf_c1  <= path_choice_tbuf;
    end
  end

  // ===========================================================================
  // Order by metric, then slot
  // ===========================================================================

  logic [L_MAX-1:0][ L_MAX-1:0] ahead;
  logic [L_MAX-1:0][CountW-1:0] rank;
  logic [L_MAX-1:0][CountW-1:0] pass_ahead;
  logic                         any_pass;
  logic [L_MAX-1:0]             chosen;

  always_comb begin
    ahead = '0;
    for (int i = 0; i < L_MAX; i++) begin
      for (int j = i + 1; j < L_MAX; j++) begin
        ahead[i][j] = pm_c1[i] <= pm_c1[j];
        ahead[j][i] = !ahead[i][j];
      end
    end

    for (int j = 0; j < L_MAX; j++) begin
      rank[j] = '0;
      pass_ahead[j] = '0;
      for (int i = 0; i < L_MAX; i++) begin
        rank[j] += CountW'(ahead[i][j] && slots_c1[i]);
        pass_ahead[j] += CountW'(ahead[i][j] && pass_c1[i]);
      end
    end

    // the first passing path, or the first path when none passes
    any_pass = |pass_c1;
    for (int j = 0; j < L_MAX; j++) begin
      chosen[j] = any_pass ? pass_c1[j] && pass_ahead[j] == '0 : slots_c1[j] && rank[j] == '0;
    end
  end

  // ===========================================================================
  // C2: result record
  // ===========================================================================

  polar_result_t result;

  always_comb begin
    result = '0;
    result.crc_pass = any_pass;
    for (int j = 0; j < L_MAX; j++) begin
      if (chosen[j]) begin
        result.slot |= SLOT_W'(j);
        result.metric |= pm_c1[j];
        result.rank |= SLOT_W'(rank[j]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_egress_result_valid <= 1'b0;
    end else begin
      list_egress_result_valid <= end_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (end_c1) begin
      list_egress_result_buf <= tbuf_c1;
      list_egress_result     <= result;
    end
  end

endmodule
