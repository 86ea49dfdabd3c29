// =============================================================================
// dzg_tail.sv : tail vectors of both decoders
// =============================================================================

module dzg_tail
  import dzg_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 iterctl_tail_start,
    input  logic                                 iterctl_tail_half,
    input  logic     [1:0][TAILS-1:0][LLR_W-1:0] llrbuf_tail_tails,
    output nii_vec_t [1:0]                       tail_siso_beta,
    output logic                                 tail_iterctl_ready
);

  // Three terminating steps from the known state stay within +-(64 + 3 * 62)
  localparam int TailW = 10;
  localparam int HalfTails = TAILS / 2;

  typedef logic signed [TailW-1:0] metric_t;
  typedef metric_t [STATES-1:0] tail_vec_t;

  typedef enum logic [1:0] {
    TAIL_IDLE  = 2'd0,
    TAIL_STEP  = 2'd1,
    TAIL_FINAL = 2'd2
  } tail_state_e;

  // ===========================================================================
  // Terminating step, one branch per state
  // ===========================================================================

  // u = s2 xor s3 clears the feedback, so the next state is s >> 1 and the
  // parity is s1 xor s3
  function automatic tail_vec_t tail_step(input tail_vec_t beta, input logic [LLR_W-1:0] ls,
                                          input logic [LLR_W-1:0] lp);
    tail_vec_t next;
    int        bit_u;
    int        parity;
    for (int s = 0; s < STATES; s++) begin
      bit_u   = ((s >> 1) & 1) ^ (s & 1);
      parity  = ((s >> 2) & 1) ^ (s & 1);
      next[s] = beta[s>>1];
      if (bit_u == 0) next[s] = next[s] + metric_t'($signed(ls));
      if (parity == 0) next[s] = next[s] + metric_t'($signed(lp));
    end
    return next;
  endfunction

  function automatic nii_vec_t boundary_of(input tail_vec_t beta);
    nii_vec_t vec;
    metric_t  diff;
    for (int s = 1; s < STATES; s++) begin
      diff = beta[s] - beta[0];
      if (diff > metric_t'(NII_MAX)) vec[s] = NII_W'(NII_MAX);
      else if (diff < metric_t'(NII_MIN)) vec[s] = NII_W'(NII_MIN);
      else vec[s] = NII_W'(diff);
    end
    return vec;
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  tail_state_e                                 state_q;
  logic        [1:0]                           step_q;
  logic        [1:0][HalfTails-1:0][LLR_W-1:0] tails_q;
  tail_vec_t   [1:0]                           beta_q;
  logic        [1:0][          1:0][LLR_W-1:0] step_tails;
  logic                                        load;
  logic                                        advance;

  assign load    = iterctl_tail_start;
  assign advance = (state_q == TAIL_STEP) && !load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= TAIL_IDLE;
      step_q             <= '0;
      tail_iterctl_ready <= 1'b0;
    end else if (load) begin
      state_q            <= TAIL_STEP;
      step_q             <= 2'd2;
      tail_iterctl_ready <= 1'b0;
    end else begin
      case (state_q)
        TAIL_STEP: begin
          step_q <= step_q - 2'd1;
          if (step_q == 2'd0) state_q <= TAIL_FINAL;
        end
        TAIL_FINAL: begin
          state_q            <= TAIL_IDLE;
          tail_iterctl_ready <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  // Steps run 2, 1, 0. Code 3 never occurs and takes the pair of step 2.
  always_comb begin
    for (int code = 0; code < 2; code++) begin
      case (step_q)
        2'd0:    step_tails[code] = {tails_q[code][1], tails_q[code][0]};
        2'd1:    step_tails[code] = {tails_q[code][3], tails_q[code][2]};
        default: step_tails[code] = {tails_q[code][5], tails_q[code][4]};
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tails_q <= llrbuf_tail_tails[iterctl_tail_half];
      for (int code = 0; code < 2; code++) begin
        beta_q[code][0] <= '0;
        for (int s = 1; s < STATES; s++) begin
          beta_q[code][s] <= metric_t'(NII_MIN);
        end
      end
    end else if (advance) begin
      for (int code = 0; code < 2; code++) begin
        beta_q[code] <= tail_step(beta_q[code], step_tails[code][0], step_tails[code][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == TAIL_FINAL) begin
      for (int code = 0; code < 2; code++) begin
        tail_siso_beta[code] <= boundary_of(beta_q[code]);
      end
    end
  end

endmodule
