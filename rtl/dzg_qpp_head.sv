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

  // The segment select reaches a few hundred loads, so the wrap offset of the
  // row (a + W backward, a - W forward) is formed from the registers ahead of
  // it. After the select, the plain and wrapped rows are then one add each.
  // Both results are picked with AND-OR rather than a mux. Synthesis shares
  // the two adders of a mux, which puts them back in series.
  function automatic logic [K_W-1:0] pick_row(input logic take, input logic [K_W-1:0] taken,
                                              input logic [K_W-1:0] other);
    return (taken & {K_W{take}}) | (other & {K_W{!take}});
  endfunction

  function automatic logic [LANE_W-1:0] pick_bank(input logic take, input logic [LANE_W-1:0] taken,
                                                  input logic [LANE_W-1:0] other);
    return (taken & {LANE_W{take}}) | (other & {LANE_W{!take}});
  endfunction

  function automatic logic [K_W:0] row_base(input logic [K_W-1:0] a, input logic [K_W-1:0] w);
    if (BACKWARD) return {1'b0, a} + {1'b0, w};
    else return {1'b0, a} - {1'b0, w};
  endfunction

  // row add with carry out, or row subtract with borrow out
  function automatic logic [K_W:0] row_step(input logic [K_W-1:0] a, input logic [K_W:0] a_base,
                                            input logic [K_W-1:0] b);
    logic [  K_W:0] sum;
    logic [K_W+1:0] wrapped;
    if (BACKWARD) begin
      sum     = {1'b0, a} - {1'b0, b};
      wrapped = (K_W + 2)'(a_base[K_W-1:0]) - (K_W + 2)'(b);
      return {sum[K_W], pick_row(sum[K_W], wrapped[K_W-1:0], sum[K_W-1:0])};
    end else begin
      sum     = {1'b0, a} + {1'b0, b};
      wrapped = {a_base[K_W], a_base} + {2'b00, b};
      return {!wrapped[K_W+1], pick_row(!wrapped[K_W+1], wrapped[K_W-1:0], sum[K_W-1:0])};
    end
  endfunction

  // Both carry values are summed ahead of the row carry, which arrives last
  function automatic logic [LANE_W-1:0] bank_step(input logic [LANE_W-1:0] a,
                                                  input logic [LANE_W-1:0] b, input logic carry,
                                                  input logic [LANE_W-1:0] mask);
    logic [LANE_W-1:0] plain;
    logic [LANE_W-1:0] carried;
    if (BACKWARD) begin
      plain   = a - b;
      carried = a + ~b;
    end else begin
      plain   = a + b;
      carried = a + b + 1'b1;
    end
    return pick_bank(carry, carried, plain) & mask;
  endfunction

  // ===========================================================================
  // State per segment
  // ===========================================================================

  // forward: (Pi(j), g(j)); backward: (Pi(j), g(j - 1))
  logic [   1:0][   K_W-1:0]             pos_row;
  logic [   1:0][    NW-1:0][LANE_W-1:0] pos_bank;
  logic [   1:0][   K_W-1:0]             diff_row;
  logic [   1:0][    NW-1:0][LANE_W-1:0] diff_bank;

  logic [   1:0][     K_W:0]             pos_base;
  logic [   1:0][     K_W:0]             diff_base;
  logic [   1:0][     K_W:0]             load_pos_base;
  logic [   1:0][     K_W:0]             load_diff_base;
  logic [ K_W:0]                         head_pos_base;
  logic [ K_W:0]                         head_diff_base;

  logic [ K_W:0]                         pos_row_next;
  logic [ K_W:0]                         diff_row_next;
  logic [NW-1:0][LANE_W-1:0]             pos_bank_next;
  logic [NW-1:0][LANE_W-1:0]             diff_bank_next;

  always_comb begin
    for (int seg = 0; seg < 2; seg++) begin
      pos_base[seg]       = row_base(pos_row[seg], job_w);
      diff_base[seg]      = row_base(diff_row[seg], job_w);
      load_pos_base[seg]  = row_base(load_pos_row[seg], job_w);
      load_diff_base[seg] = row_base(load_diff_row[seg], job_w);
    end
  end

  always_comb begin
    if (head_load) begin
      head_pos_row   = load_pos_row[head_seg];
      head_pos_bank  = load_pos_bank[head_seg];
      head_diff_row  = load_diff_row[head_seg];
      head_diff_bank = load_diff_bank[head_seg];
      head_pos_base  = load_pos_base[head_seg];
      head_diff_base = load_diff_base[head_seg];
    end else begin
      head_pos_row   = pos_row[head_seg];
      head_pos_bank  = pos_bank[head_seg];
      head_diff_row  = diff_row[head_seg];
      head_diff_bank = diff_bank[head_seg];
      head_pos_base  = pos_base[head_seg];
      head_diff_base = diff_base[head_seg];
    end
  end

  // ===========================================================================
  // Recursion
  // ===========================================================================

  always_comb begin
    pos_row_next  = row_step(head_pos_row, head_pos_base, head_diff_row);
    diff_row_next = row_step(head_diff_row, head_diff_base, job_inc_row);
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
