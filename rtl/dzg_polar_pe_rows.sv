// =============================================================================
// dzg_polar_pe_rows.sv : row stage storage and row elements
// =============================================================================

module dzg_polar_pe_rows
  import dzg_polar_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     op_stage_valid,
    input  logic                                     op_g,
    input  logic                                     op_root,
    input  logic [STAGE_W-1:0]                       op_stage,
    input  logic [  ROW_W-1:0]                       op_row,
    input  logic [ P*CH_W-1:0]                       chmem_pe_rd_a,
    input  logic [ P*CH_W-1:0]                       chmem_pe_rd_b,
    input  logic [  L_MAX-1:0][    P-1:0]            psum_pe_beta,
    input  logic [  L_MAX-1:0][L_MAX-1:0]            xbar_rows_select,
    output logic [  L_MAX-1:0][    P-1:0][LLR_W-1:0] rows_value,
    output logic [  L_MAX-1:0][    P-1:0][LLR_W-1:0] rows_small_top
);

  // Stages P_LOG to NMAX_LOG - 1 are held as rows of P values, stage t in
  // the rows 2^(t - P_LOG) - 1 to 2^(t - P_LOG + 1) - 2 of each copy. The
  // rows of an operation's source stage then sit right above its own rows.
  localparam int RowStages = NMAX_LOG - P_LOG;
  localparam int RowsTotal = (1 << RowStages) - 1;
  localparam int RowsAlloc = (RowsTotal > 0) ? RowsTotal : 1;
  localparam int RowW = P * LLR_W;

  typedef logic [P-1:0][LLR_W-1:0] row_t;

  // ===========================================================================
  // Row decode
  // ===========================================================================

  // row_select[k] names destination row k, which also selects the source
  // rows k + 2^(s - P_LOG) and k + 2^(s - P_LOG + 1) of stage s + 1
  logic [RowsAlloc-1:0] row_select;

  // Only the row bits of the stage are compared, as sched keeps row below
  // the stage's row count
  always_comb begin
    row_select = '0;
    for (int s = P_LOG; s < NMAX_LOG; s++) begin
      for (int r = 0; r < (1 << (s - P_LOG)); r++) begin
        row_select[(1<<(s-P_LOG))-1+r] = (op_stage == STAGE_W'(s));
        for (int b = 0; b < s - P_LOG; b++) begin
          if (op_row[b] != r[b]) row_select[(1<<(s-P_LOG))-1+r] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Row storage and source rows of every copy
  // ===========================================================================

  logic [RowW-1:0] copy_source_a[L_MAX];
  logic [RowW-1:0] copy_source_b[L_MAX];

  if (RowStages > 0) begin : gen_store
    row_t row_q[L_MAX][RowsTotal];

    always_ff @(posedge clk) begin
      for (int c = 0; c < L_MAX; c++) begin
        for (int k = 0; k < RowsTotal; k++) begin
          if (op_stage_valid && row_select[k]) begin
            row_q[c][k] <= rows_value[c];
          end
        end
      end
    end

    always_comb begin
      for (int c = 0; c < L_MAX; c++) begin
        rows_small_top[c] = row_q[c][0];
        copy_source_a[c]  = '0;
        copy_source_b[c]  = '0;
        for (int s = P_LOG; s < NMAX_LOG - 1; s++) begin
          for (int r = 0; r < (1 << (s - P_LOG)); r++) begin
            copy_source_a[c] |= {RowW{row_select[(1<<(s-P_LOG))-1+r]}}
                & row_q[c][(1<<(s-P_LOG+1))-1+r];
            copy_source_b[c] |= {RowW{row_select[(1<<(s-P_LOG))-1+r]}}
                & row_q[c][(1<<(s-P_LOG+1))-1+(1<<(s-P_LOG))+r];
          end
        end
      end
    end
  end else begin : gen_no_store
    // Every stage is small, so the row elements serve root operations only
    /* verilator lint_off UNUSEDSIGNAL */
    logic store_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign store_unused   = clk ^ op_stage_valid ^ (|row_select);
    assign rows_small_top = '0;

    always_comb begin
      for (int c = 0; c < L_MAX; c++) begin
        copy_source_a[c] = '0;
        copy_source_b[c] = '0;
      end
    end
  end

  // ===========================================================================
  // Crossbar and channel
  // ===========================================================================

  // The channel enters the crossbar as one more source, because the copy
  // selects are all low in a root operation
  logic [RowW-1:0] channel_a;
  logic [RowW-1:0] channel_b;

  always_comb begin
    for (int m = 0; m < P; m++) begin
      channel_a[m*LLR_W+:LLR_W] = LLR_W'($signed(chmem_pe_rd_a[m*CH_W+:CH_W]));
      channel_b[m*LLR_W+:LLR_W] = LLR_W'($signed(chmem_pe_rd_b[m*CH_W+:CH_W]));
    end
  end

  row_t slot_a[L_MAX];
  row_t slot_b[L_MAX];

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      logic [RowW-1:0] xbar_a;
      logic [RowW-1:0] xbar_b;
      xbar_a = {RowW{op_root}} & channel_a;
      xbar_b = {RowW{op_root}} & channel_b;
      for (int c = 0; c < L_MAX; c++) begin
        xbar_a |= {RowW{xbar_rows_select[l][c]}} & copy_source_a[c];
        xbar_b |= {RowW{xbar_rows_select[l][c]}} & copy_source_b[c];
      end
      slot_a[l] = row_t'(xbar_a);
      slot_b[l] = row_t'(xbar_b);
    end
  end

  // ===========================================================================
  // Row elements
  // ===========================================================================

  for (genvar l = 0; l < L_MAX; l++) begin : gen_slot
    for (genvar m = 0; m < P; m++) begin : gen_lane
      dzg_polar_pe_fg u_fg (
          .in_g   (op_g),
          .in_beta(psum_pe_beta[l][m]),
          .in_a   (slot_a[l][m]),
          .in_b   (slot_b[l][m]),
          .out_llr(rows_value[l][m])
      );
    end
  end

endmodule
