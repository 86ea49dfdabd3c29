// =============================================================================
// dzg_qpp_head.sv : QPP address recursion for both segments
// =============================================================================

module dzg_qpp_head
  import dzg_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [   K_W-1:0]                         job_w,
    input  logic [LANE_W-1:0]                         job_bank_mask,
    input  logic [   K_W-1:0]                         job_inc_row,
    input  logic [LANE_W-1:0]                         job_inc_bank,
    input  logic                                      head_fire,
    input  logic                                      head_seg,
    input  logic                                      head_load,
    input  logic [       1:0][   K_W-1:0]             load_pos_row,
    input  logic [       1:0][    NW-1:0][LANE_W-1:0] load_pos_bank,
    input  logic [       1:0][   K_W-1:0]             load_diff_row,
    input  logic [       1:0][    NW-1:0][LANE_W-1:0] load_diff_bank,
    output logic [   K_W-1:0]                         head_pos_row,
    output logic [    NW-1:0][LANE_W-1:0]             head_pos_bank,
    output logic [   K_W-1:0]                         head_diff_row,
    output logic [    NW-1:0][LANE_W-1:0]             head_diff_bank
);

  // ===========================================================================
  // Mixed-radix arithmetic: v = bank * W + row, row < W
  // ===========================================================================

  // row add with carry out, or row subtract with borrow out
  function automatic logic [K_W:0] row_step(input logic [K_W-1:0] a, input logic [K_W-1:0] b,
                                            input logic [K_W-1:0] w);
    logic [  K_W:0] sum;
    logic [K_W-1:0] wrapped;
    if (BACKWARD) begin
      sum     = {1'b0, a} - {1'b0, b};
      wrapped = sum[K_W-1:0] + w;
      return sum[K_W] ? {1'b1, wrapped} : sum;
    end else begin
      sum     = {1'b0, a} + {1'b0, b};
      wrapped = sum[K_W-1:0] - w;
      return (sum >= {1'b0, w}) ? {1'b1, wrapped} : sum;
    end
  endfunction

  function automatic logic [LANE_W-1:0] bank_step(input logic [LANE_W-1:0] a,
                                                  input logic [LANE_W-1:0] b, input logic carry,
                                                  input logic [LANE_W-1:0] mask);
    logic [LANE_W-1:0] result;
    if (BACKWARD) result = a - b - LANE_W'(carry);
    else result = a + b + LANE_W'(carry);
    return result & mask;
  endfunction

  // ===========================================================================
  // State per segment
  // ===========================================================================

  // forward: (Pi(j), g(j)); backward: (Pi(j), g(j - 1))
  logic [   1:0][   K_W-1:0]             pos_row;
  logic [   1:0][    NW-1:0][LANE_W-1:0] pos_bank;
  logic [   1:0][   K_W-1:0]             diff_row;
  logic [   1:0][    NW-1:0][LANE_W-1:0] diff_bank;

  logic [ K_W:0]                         pos_row_next;
  logic [ K_W:0]                         diff_row_next;
  logic [NW-1:0][LANE_W-1:0]             pos_bank_next;
  logic [NW-1:0][LANE_W-1:0]             diff_bank_next;

  always_comb begin
    if (head_load) begin
      head_pos_row   = load_pos_row[head_seg];
      head_pos_bank  = load_pos_bank[head_seg];
      head_diff_row  = load_diff_row[head_seg];
      head_diff_bank = load_diff_bank[head_seg];
    end else begin
      head_pos_row   = pos_row[head_seg];
      head_pos_bank  = pos_bank[head_seg];
      head_diff_row  = diff_row[head_seg];
      head_diff_bank = diff_bank[head_seg];
    end
  end

  // ===========================================================================
  // Recursion
  // ===========================================================================

  always_comb begin
    pos_row_next  = row_step(head_pos_row, head_diff_row, job_w);
    diff_row_next = row_step(head_diff_row, job_inc_row, job_w);
    for (int i = 0; i < NW; i++) begin
      pos_bank_next[i] =
          bank_step(head_pos_bank[i], head_diff_bank[i], pos_row_next[K_W], job_bank_mask);
      diff_bank_next[i] =
          bank_step(head_diff_bank[i], job_inc_bank, diff_row_next[K_W], job_bank_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_row   <= '0;
      pos_bank  <= '0;
      diff_row  <= '0;
      diff_bank <= '0;
    end else if (head_fire) begin
      pos_row[head_seg]   <= pos_row_next[K_W-1:0];
      pos_bank[head_seg]  <= pos_bank_next;
      diff_row[head_seg]  <= diff_row_next[K_W-1:0];
      diff_bank[head_seg] <= diff_bank_next;
    end
  end

endmodule
