// =============================================================================
// dzg_qpp_setup.sv : per-job QPP constants in mixed radix
// =============================================================================

module dzg_qpp_setup
  import dzg_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    iterctl_qpp_setup,
    input  logic  [ QPP_W-1:0]                      iterctl_qpp_f1,
    input  logic  [ QPP_W-1:0]                      iterctl_qpp_f2,
    /* verilator lint_off UNUSEDSIGNAL */
    input  geom_t                                   iterctl_qpp_geom,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    setup_ready,
    output logic  [   K_W-1:0]                      setup_w,
    output logic  [LANE_W-1:0]                      setup_bank_mask,
    output logic  [   K_W-1:0]                      setup_inc_row,
    output logic  [LANE_W-1:0]                      setup_inc_bank,
    output logic  [       1:0][K_W-1:0]             setup_pos_row,
    output logic  [       1:0][ NW-1:0][LANE_W-1:0] setup_pos_bank,
    output logic  [       1:0][K_W-1:0]             setup_diff_row,
    output logic  [       1:0][ NW-1:0][LANE_W-1:0] setup_diff_bank
);

  localparam int DIV_W = K_W + LANE_W;
  localparam int COUNT_W = (K_W > $clog2(NW + 1)) ? K_W : $clog2(NW + 1);

  typedef enum logic [2:0] {
    SETUP_IDLE    = 3'd0,
    SETUP_DIVIDE  = 3'd1,
    SETUP_MIX     = 3'd2,
    SETUP_WALK    = 3'd3,
    SETUP_WORKERS = 3'd4,
    SETUP_DONE    = 3'd5
  } setup_state_e;

  // ===========================================================================
  // Mixed-radix add
  // ===========================================================================

  function automatic logic [LANE_W+K_W-1:0] mixed_add(
      input logic [LANE_W-1:0] a_bank, input logic [K_W-1:0] a_row, input logic [LANE_W-1:0] b_bank,
      input logic [K_W-1:0] b_row, input logic [K_W-1:0] w, input logic [LANE_W-1:0] mask);
    logic [     K_W:0] sum;
    logic              carry;
    logic [   K_W-1:0] row;
    logic [LANE_W-1:0] bank;
    sum   = {1'b0, a_row} + {1'b0, b_row};
    carry = sum >= {1'b0, w};
    row   = carry ? K_W'(sum - {1'b0, w}) : sum[K_W-1:0];
    bank  = (a_bank + b_bank + LANE_W'(carry)) & mask;
    return {bank, row};
  endfunction

  function automatic logic [LANE_W+K_W-1:0] mixed_sub(
      input logic [LANE_W-1:0] a_bank, input logic [K_W-1:0] a_row, input logic [LANE_W-1:0] b_bank,
      input logic [K_W-1:0] b_row, input logic [K_W-1:0] w, input logic [LANE_W-1:0] mask);
    logic [     K_W:0] difference;
    logic              borrow;
    logic [   K_W-1:0] row;
    logic [LANE_W-1:0] bank;
    difference = {1'b0, a_row} - {1'b0, b_row};
    borrow     = difference[K_W];
    row        = borrow ? K_W'(difference + {1'b0, w}) : difference[K_W-1:0];
    bank       = (a_bank - b_bank - LANE_W'(borrow)) & mask;
    return {bank, row};
  endfunction

  // ===========================================================================
  // Job parameters
  // ===========================================================================

  setup_state_e               state;
  logic         [COUNT_W-1:0] count;
  logic         [    K_W-1:0] job_s0;
  logic         [ LANE_W-1:0] job_f1;
  logic         [ LANE_W-1:0] job_f2_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_f1          <= '0;
      job_f2_double   <= '0;
      job_s0          <= '0;
      setup_w         <= '0;
      setup_bank_mask <= '0;
    end else if (iterctl_qpp_setup) begin
      job_f1          <= LANE_W'(iterctl_qpp_f1);
      job_f2_double   <= LANE_W'({iterctl_qpp_f2, 1'b0});
      job_s0          <= K_W'(iterctl_qpp_geom.s0);
      setup_w         <= iterctl_qpp_geom.w;
      setup_bank_mask <= LANE_W'((1 << iterctl_qpp_geom.n_log2) - 1);
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SETUP_IDLE;
      count <= '0;
    end else if (iterctl_qpp_setup) begin
      state <= SETUP_DIVIDE;
      count <= '0;
    end else begin
      case (state)
        SETUP_DIVIDE: begin
          if (count == COUNT_W'(LANE_W - 1)) begin
            state <= SETUP_MIX;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        SETUP_MIX: state <= SETUP_WALK;
        SETUP_WALK: begin
          if (count == job_s0) begin
            state <= SETUP_WORKERS;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        SETUP_WORKERS: begin
          if (count == COUNT_W'(NW - 1)) begin
            state <= SETUP_DONE;
          end
          count <= count + 1'b1;
        end
        default:   ;
      endcase
    end
  end

  assign setup_ready = state == SETUP_DONE;

  // ===========================================================================
  // Restoring division of f1 and f2 by W, products modulo 2^LANE_W
  // ===========================================================================

  logic [ DIV_W-1:0] divisor;
  logic [   K_W-1:0] f1_row;
  logic [   K_W-1:0] f2_row;
  logic [LANE_W-1:0] f1_bank;
  logic [LANE_W-1:0] f2_bank;
  logic [LANE_W-1:0] mult_f2;
  logic [   K_W-1:0] mult_w;
  logic [   K_W-1:0] mult_s0x2;
  logic [LANE_W-1:0] f2_w_mod;
  logic [LANE_W-1:0] f2_s0x2_mod;
  logic              f1_ge;
  logic              f2_ge;

  assign f1_ge = {{LANE_W{1'b0}}, f1_row} >= divisor;
  assign f2_ge = {{LANE_W{1'b0}}, f2_row} >= divisor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divisor     <= '0;
      f1_row      <= '0;
      f2_row      <= '0;
      f1_bank     <= '0;
      f2_bank     <= '0;
      mult_f2     <= '0;
      mult_w      <= '0;
      mult_s0x2   <= '0;
      f2_w_mod    <= '0;
      f2_s0x2_mod <= '0;
    end else if (iterctl_qpp_setup) begin
      divisor     <= DIV_W'(iterctl_qpp_geom.w) << (LANE_W - 1);
      f1_row      <= K_W'(iterctl_qpp_f1);
      f2_row      <= K_W'(iterctl_qpp_f2);
      f1_bank     <= '0;
      f2_bank     <= '0;
      mult_f2     <= LANE_W'(iterctl_qpp_f2);
      mult_w      <= iterctl_qpp_geom.w;
      mult_s0x2   <= {iterctl_qpp_geom.s0, 1'b0};
      f2_w_mod    <= '0;
      f2_s0x2_mod <= '0;
    end else if (state == SETUP_DIVIDE) begin
      divisor     <= divisor >> 1;
      f1_row      <= f1_ge ? K_W'(f1_row - divisor) : f1_row;
      f2_row      <= f2_ge ? K_W'(f2_row - divisor) : f2_row;
      f1_bank     <= {f1_bank[LANE_W-2:0], f1_ge};
      f2_bank     <= {f2_bank[LANE_W-2:0], f2_ge};
      mult_f2     <= mult_f2 << 1;
      mult_w      <= mult_w >> 1;
      mult_s0x2   <= mult_s0x2 >> 1;
      f2_w_mod    <= f2_w_mod + (mult_w[0] ? mult_f2 : '0);
      f2_s0x2_mod <= f2_s0x2_mod + (mult_s0x2[0] ? mult_f2 : '0);
    end
  end

  // ===========================================================================
  // Walk to the start of segment 1: Pi(j + 1) = Pi(j) + g(j), g(j + 1) = g(j) + 2 f2
  // ===========================================================================

  logic [LANE_W+K_W-1:0] inc_mixed;
  logic [LANE_W+K_W-1:0] walk_pos;
  logic [LANE_W+K_W-1:0] walk_diff;
  logic [LANE_W+K_W-1:0] walk_prev_diff;
  logic [LANE_W+K_W-1:0] down_pos;
  logic [LANE_W+K_W-1:0] down_diff;
  logic                  walk_end;

  assign setup_inc_row  = inc_mixed[K_W-1:0];
  assign setup_inc_bank = inc_mixed[LANE_W+K_W-1:K_W];
  assign walk_end       = (state == SETUP_WALK) && (count == job_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_mixed      <= '0;
      walk_pos       <= '0;
      walk_diff      <= '0;
      walk_prev_diff <= '0;
    end else if (state == SETUP_MIX) begin
      inc_mixed      <= mixed_add(f2_bank, f2_row, f2_bank, f2_row, setup_w, setup_bank_mask);
      walk_pos       <= '0;
      walk_diff      <= mixed_add(f1_bank, f1_row, f2_bank, f2_row, setup_w, setup_bank_mask);
      walk_prev_diff <= '0;
    end else if ((state == SETUP_WALK) && !walk_end) begin
      walk_pos <= mixed_add(
          walk_pos[LANE_W+K_W-1:K_W],
          walk_pos[K_W-1:0],
          walk_diff[LANE_W+K_W-1:K_W],
          walk_diff[K_W-1:0],
          setup_w,
          setup_bank_mask
      );
      walk_diff <= mixed_add(
          walk_diff[LANE_W+K_W-1:K_W],
          walk_diff[K_W-1:0],
          inc_mixed[LANE_W+K_W-1:K_W],
          inc_mixed[K_W-1:0],
          setup_w,
          setup_bank_mask
      );
      walk_prev_diff <= walk_diff;
    end
  end

  // ===========================================================================
  // Start of segment 0, backward: Pi(S0 - 1) = Pi(S0) - g(S0 - 1), g(S0 - 2)
  // ===========================================================================

  // S0 is at least 16, so the walk has set walk_prev_diff = g(S0 - 1)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_pos  <= '0;
      down_diff <= '0;
    end else if (walk_end) begin
      down_pos <= mixed_sub(
          walk_pos[LANE_W+K_W-1:K_W],
          walk_pos[K_W-1:0],
          walk_prev_diff[LANE_W+K_W-1:K_W],
          walk_prev_diff[K_W-1:0],
          setup_w,
          setup_bank_mask
      );
      down_diff <= mixed_sub(
          walk_prev_diff[LANE_W+K_W-1:K_W],
          walk_prev_diff[K_W-1:0],
          inc_mixed[LANE_W+K_W-1:K_W],
          inc_mixed[K_W-1:0],
          setup_w,
          setup_bank_mask
      );
    end
  end

  // ===========================================================================
  // Worker offsets, one worker a cycle
  // ===========================================================================

  // worker i adds W (f1 i + f2 W i^2 + 2 f2 t i) to Pi(t) and W (2 f2 i) to g(t)
  logic [LANE_W-1:0] offset_pos;
  logic [LANE_W-1:0] offset_pos_step;
  logic [LANE_W-1:0] offset_diff;
  logic [LANE_W-1:0] offset_seg1;
  logic [LANE_W-1:0] offset_seg0;

  // 2 f2 (S0 - 1) i, the step term of worker i at t = S0 - 1
  assign offset_seg0 = offset_seg1 - offset_diff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_pos      <= '0;
      offset_pos_step <= '0;
      offset_diff     <= '0;
      offset_seg1     <= '0;
    end else if (state == SETUP_WALK) begin
      offset_pos      <= '0;
      offset_pos_step <= job_f1 + f2_w_mod;
      offset_diff     <= '0;
      offset_seg1     <= '0;
    end else if (state == SETUP_WORKERS) begin
      offset_pos      <= offset_pos + offset_pos_step;
      offset_pos_step <= offset_pos_step + {f2_w_mod[LANE_W-2:0], 1'b0};
      offset_diff     <= offset_diff + job_f2_double;
      offset_seg1     <= offset_seg1 + f2_s0x2_mod;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_pos_row   <= '0;
      setup_diff_row  <= '0;
      setup_pos_bank  <= '0;
      setup_diff_bank <= '0;
    end else if (state == SETUP_WORKERS) begin
      setup_pos_row[0]  <= down_pos[K_W-1:0];
      setup_pos_row[1]  <= walk_pos[K_W-1:0];
      setup_diff_row[0] <= down_diff[K_W-1:0];
      setup_diff_row[1] <= walk_diff[K_W-1:0];
      for (int i = 0; i < NW - 1; i++) begin
        setup_pos_bank[0][i]  <= setup_pos_bank[0][i+1];
        setup_pos_bank[1][i]  <= setup_pos_bank[1][i+1];
        setup_diff_bank[0][i] <= setup_diff_bank[0][i+1];
        setup_diff_bank[1][i] <= setup_diff_bank[1][i+1];
      end
      setup_pos_bank[0][NW-1]  <= (down_pos[LANE_W+K_W-1:K_W] + offset_pos + offset_seg0)
                                  & setup_bank_mask;
      setup_pos_bank[1][NW-1]  <= (walk_pos[LANE_W+K_W-1:K_W] + offset_pos + offset_seg1)
                                  & setup_bank_mask;
      setup_diff_bank[0][NW-1] <= (down_diff[LANE_W+K_W-1:K_W] + offset_diff) & setup_bank_mask;
      setup_diff_bank[1][NW-1] <= (walk_diff[LANE_W+K_W-1:K_W] + offset_diff) & setup_bank_mask;
    end
  end

endmodule
