// =============================================================================
// dzg_polar_psum.sv : partial sums of every slot and stage
// =============================================================================

module dzg_polar_psum
  import dzg_polar_pkg::*;
(
    input  logic                                    clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    rst_n,
    input  logic                                    sched_core_op_valid,
    input  polar_op_t                               sched_core_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    list_psum_upd_valid,
    input  polar_psum_upd_t                         list_psum_upd,
    input  logic            [L_MAX-1:0]             list_psum_upd_bits,
    input  logic            [L_MAX-1:0][SLOT_W-1:0] list_psum_upd_parent,
    output logic            [L_MAX-1:0][     P-1:0] psum_pe_beta
);

  // PS[s] of 2^s bits sits at offset 2^s - 1 of a slot's vector
  localparam int PsW = N_MAX - 1;

  // ===========================================================================
  // Stage writes
  // ===========================================================================

  // The update walks up from its stage while the leaf index has ones, and
  // writes the first stage whose bit is zero. A node that ends the tree
  // writes nothing.
  logic [NMAX_LOG-1:0] run;
  logic [NMAX_LOG-1:0] stage_wr;
  logic [NMAX_LOG-1:0] stage_en;

  assign run[0] = 1'b1;

  for (genvar k = 0; k < NMAX_LOG; k++) begin : g_write
    logic above;

    assign above = k >= int'(list_psum_upd.stage);
    if (k < NMAX_LOG - 1) begin : g_run
      assign run[k+1] = run[k] && (!above || list_psum_upd.leaf[k]);
    end
    assign stage_wr[k] = above && run[k] && !list_psum_upd.leaf[k];
    assign stage_en[k] = list_psum_upd_valid && (stage_wr[k] || list_psum_upd.copy);
  end

  // ===========================================================================
  // Per slot
  // ===========================================================================

  logic [L_MAX-1:0][PsW-1:0] ps_q;

  for (genvar l = 0; l < L_MAX; l++) begin : g_slot

    // copy source
    logic [PsW-1:0] source;

    always_comb begin
      source = ps_q[l];
      if (list_psum_upd.copy) begin
        source = '0;
        for (int j = 0; j < L_MAX; j++) begin
          if (list_psum_upd_parent[l] == SLOT_W'(j)) begin
            source |= ps_q[j];
          end
        end
      end
    end

    // Y_k of the cascade at offset 2^k - 1, zero below the update's stage
    logic [PsW-1:0] cascade;

    assign cascade[0] = list_psum_upd_bits[l] && list_psum_upd.stage == '0;

    for (genvar k = 0; k < NMAX_LOG - 1; k++) begin : g_cascade
      localparam int Base = (1 << k) - 1;
      localparam int Size = 1 << k;
      localparam int Up = (1 << (k + 1)) - 1;
      logic use_source;

      assign use_source = k >= int'(list_psum_upd.stage);
      assign cascade[Up+:Size] = (use_source ? source[Base+:Size] : '0) ^ cascade[Base+:Size];
      assign cascade[Up+Size+:Size] = cascade[Base+:Size];
    end

    // registers, one enable per stage
    for (genvar k = 0; k < NMAX_LOG; k++) begin : g_stage
      localparam int Base = (1 << k) - 1;
      localparam int Size = 1 << k;

      always_ff @(posedge clk) begin
        if (stage_en[k]) begin
          ps_q[l][Base+:Size] <= stage_wr[k] ? cascade[Base+:Size] : source[Base+:Size];
        end
      end
    end

  end

  // ===========================================================================
  // Beta of the issued operation
  // ===========================================================================

  // A stage of at most P bits is read whole, a larger one by row
  logic [L_MAX-1:0][NMAX_LOG-1:0][P-1:0] stage_word;

  for (genvar l = 0; l < L_MAX; l++) begin : g_beta
    for (genvar k = 0; k < NMAX_LOG; k++) begin : g_word
      localparam int Base = (1 << k) - 1;
      localparam int Size = 1 << k;

      if (Size <= P) begin : g_whole
        assign stage_word[l][k] = P'(ps_q[l][Base+:Size]);
      end else begin : g_rows
        localparam int Rows = Size / P;
        localparam int RowBits = $clog2(Rows);
        logic [Rows-1:0][P-1:0] row_words;
        assign row_words = ps_q[l][Base+:Size];
        assign stage_word[l][k] = row_words[sched_core_op.row[RowBits-1:0]];
      end
    end

    always_comb begin
      psum_pe_beta[l] = '0;
      for (int k = 0; k < NMAX_LOG; k++) begin
        if (sched_core_op.stage == STAGE_W'(k)) begin
          psum_pe_beta[l] = stage_word[l][k];
        end
      end
    end
  end

endmodule
