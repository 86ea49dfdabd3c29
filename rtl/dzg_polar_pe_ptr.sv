// =============================================================================
// dzg_polar_pe_ptr.sv : one-hot stage copy pointers of every slot
// =============================================================================

module dzg_polar_pe_ptr
  import dzg_polar_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        op_stage_valid,
    input  logic [STAGE_W-1:0]                          op_stage,
    input  logic                                        list_pe_fork_valid,
    input  logic [  L_MAX-1:0][  SLOT_W-1:0]            list_pe_fork_parent,
    output logic [  L_MAX-1:0][NMAX_LOG-1:1][L_MAX-1:0] ptr_copy_q
);

  typedef logic [NMAX_LOG-1:1][L_MAX-1:0] ptr_row_t;

  // ===========================================================================
  // Fork source rows
  // ===========================================================================

  ptr_row_t fork_row[L_MAX];

  if (L_MAX > 1) begin : gen_fork
    always_comb begin
      for (int l = 0; l < L_MAX; l++) begin
        fork_row[l] = ptr_copy_q[list_pe_fork_parent[l]];
      end
    end
  end else begin : gen_single
    // A single slot can only take its own row
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SLOT_W-1:0] parent_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign parent_unused = list_pe_fork_parent[0];
    assign fork_row[0]   = ptr_copy_q[0];
  end

  // ===========================================================================
  // Pointer table
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < L_MAX; l++) begin
        for (int t = 1; t < NMAX_LOG; t++) begin
          ptr_copy_q[l][t] <= L_MAX'(1) << l;
        end
      end
    end else begin
      for (int l = 0; l < L_MAX; l++) begin
        for (int t = 1; t < NMAX_LOG; t++) begin
          if (list_pe_fork_valid) begin
            ptr_copy_q[l][t] <= fork_row[l][t];
          end else if (op_stage_valid && (op_stage == STAGE_W'(t))) begin
            ptr_copy_q[l][t] <= L_MAX'(1) << l;
          end
        end
      end
    end
  end

endmodule
