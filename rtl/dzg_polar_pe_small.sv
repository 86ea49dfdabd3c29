// =============================================================================
// dzg_polar_pe_small.sv : small stage storage, elements and leaf elements
// =============================================================================

module dzg_polar_pe_small
  import dzg_polar_pkg::*;
#(
    // Pointers reach stage P_LOG, or the largest stored stage when smaller
    parameter int SMALL_PTR_STAGES = (P_LOG < NMAX_LOG - 1) ? P_LOG : NMAX_LOG - 1,
    parameter int SMALL_VALUES     = P - 2
) (
    input  logic                                              clk,
    input  logic                                              op_stage_valid,
    input  logic                                              op_g,
    input  logic [STAGE_W-1:0]                                op_stage,
    input  logic [  L_MAX-1:0][           P/2-1:0]            psum_small_beta,
    input  logic [  L_MAX-1:0][SMALL_PTR_STAGES:1][L_MAX-1:0] ptr_small_copy,
    // Stage P_LOG is read by the stage below only when it is stored, and a
    // root operation writes a small stage only when P is 32.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                              op_root,
    input  logic [  L_MAX-1:0][             P-1:0][LLR_W-1:0] rows_small_top,
    input  logic [  L_MAX-1:0][             P-1:0][LLR_W-1:0] rows_small_root,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  L_MAX-1:0][  SMALL_VALUES-1:0][LLR_W-1:0] small_pen_value,
    output logic [  L_MAX-1:0][         LLR_W-1:0]            small_leaf_llr
);

  // Stage s of a copy is held in values 2^s - 2 to 2^(s+1) - 3
  function automatic int stage_base(input int s);
    return (1 << s) - 2;
  endfunction

  typedef logic [SMALL_VALUES-1:0][LLR_W-1:0] copy_t;

  copy_t                    small_q     [L_MAX];
  logic  [SMALL_VALUES-1:0] value_write;

  // ===========================================================================
  // Elements of each small stage
  // ===========================================================================

  for (genvar s = 1; s < P_LOG; s++) begin : gen_stage
    localparam int Half = 1 << s;
    localparam int Base = stage_base(s);

    assign value_write[Base+:Half] = {Half{op_stage_valid && (op_stage == STAGE_W'(s))}};

    for (genvar l = 0; l < L_MAX; l++) begin : gen_slot
      logic [Half-1:0][LLR_W-1:0] element_llr;

      if (s + 1 < NMAX_LOG) begin : gen_element
        // Stage s + 1 of the copy the slot's pointer names
        logic [2*Half-1:0][LLR_W-1:0] source;

        if (s + 1 < P_LOG) begin : gen_from_small
          always_comb begin
            source = '0;
            for (int c = 0; c < L_MAX; c++) begin
              source |= {2 * Half * LLR_W{ptr_small_copy[l][s+1][c]}} &
                  small_q[c][stage_base(s+1)+:2*Half];
            end
          end
        end else begin : gen_from_rows
          always_comb begin
            source = '0;
            for (int c = 0; c < L_MAX; c++) begin
              source |= {2 * Half * LLR_W{ptr_small_copy[l][s+1][c]}} & rows_small_top[c];
            end
          end
        end

        for (genvar m = 0; m < Half; m++) begin : gen_lane
          dzg_polar_pe_fg u_fg (
              .in_g   (op_g),
              .in_beta(psum_small_beta[l][m]),
              .in_a   (source[m]),
              .in_b   (source[m+Half]),
              .out_llr(element_llr[m])
          );
        end
      end else begin : gen_root_only
        assign element_llr = '0;
      end

      assign small_pen_value[l][Base+:Half] = element_llr;
    end
  end

  // ===========================================================================
  // Small stage storage of every copy
  // ===========================================================================

  // A root operation writes a small stage only at N = 32 with P = 32, from
  // the row elements' low lanes
  logic  [SMALL_VALUES-1:0] root_write;
  copy_t                    root_value [L_MAX];

  always_comb begin
    root_write = '0;
    for (int c = 0; c < L_MAX; c++) begin
      root_value[c] = '0;
    end
    for (int s = N_MIN_LOG - 1; s < P_LOG; s++) begin
      for (int m = 0; m < (1 << s); m++) begin
        root_write[stage_base(s)+m] = op_root;
        for (int c = 0; c < L_MAX; c++) begin
          root_value[c][stage_base(s)+m] = rows_small_root[c][m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < L_MAX; c++) begin
      for (int k = 0; k < SMALL_VALUES; k++) begin
        if (value_write[k] && root_write[k]) begin
          small_q[c][k] <= root_value[c][k];
        end else if (value_write[k]) begin
          small_q[c][k] <= small_pen_value[c][k];
        end
      end
    end
  end

  // ===========================================================================
  // Leaf elements
  // ===========================================================================

  for (genvar l = 0; l < L_MAX; l++) begin : gen_leaf
    logic [1:0][LLR_W-1:0] source;

    always_comb begin
      source = '0;
      for (int c = 0; c < L_MAX; c++) begin
        source |= {2 * LLR_W{ptr_small_copy[l][1][c]}} & small_q[c][1:0];
      end
    end

    dzg_polar_pe_fg u_fg (
        .in_g   (op_g),
        .in_beta(psum_small_beta[l][0]),
        .in_a   (source[0]),
        .in_b   (source[1]),
        .out_llr(small_leaf_llr[l])
    );
  end

endmodule
