// =============================================================================
// dzg_qpp_head.sv : QPP address recursion for both segments
// =============================================================================

module dzg_qpp_head
  import dzg_pkg::*;
#(
    // bit s set: segment s steps backward
    parameter bit [1:0] BACKWARD = 2'b00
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
    output logic [       1:0][   K_W-1:0]             seg_pos_row,
    output logic [       1:0][    NW-1:0][LANE_W-1:0] seg_pos_bank,
    output logic [       1:0][   K_W-1:0]             seg_diff_row,
    output logic [       1:0][    NW-1:0][LANE_W-1:0] seg_diff_bank,
    output logic [   K_W-1:0]                         head_pos_row,
    output logic [    NW-1:0][LANE_W-1:0]             head_pos_bank
);

  // ===========================================================================
  // Mixed-radix arithmetic: v = bank * W + row, row < W
  // ===========================================================================

  // The wrap offset of the row (a + W backward, a - W forward) is formed from
  // the registers ahead of the add, so the plain and the wrapped row are one
  // add each. Both results are picked with AND-OR rather than a mux, because
  // synthesis shares the two adders of a mux and puts them back in series.
  function automatic logic [K_W-1:0] pick_row(input logic take, input logic [K_W-1:0] taken,
                                              input logic [K_W-1:0] other);
    return (taken & {K_W{take}}) | (other & {K_W{!take}});
  endfunction

  function automatic logic [LANE_W-1:0] pick_bank(input logic take, input logic [LANE_W-1:0] taken,
                                                  input logic [LANE_W-1:0] other);
    return (taken & {LANE_W{take}}) | (other & {LANE_W{!take}});
  endfunction

  function automatic logic [K_W:0] row_base(input logic backward, input logic [K_W-1:0] a,
                                            input logic [K_W-1:0] w);
    logic [K_W:0] base;
    if (backward) base = {1'b0, a} + {1'b0, w};
    else base = {1'b0, a} - {1'b0, w};
    return base;
  endfunction

  // row add with carry out, or row subtract with borrow out
  function automatic logic [K_W:0] row_step(input logic backward, input logic [K_W-1:0] a,
                                            input logic [K_W:0] a_base, input logic [K_W-1:0] b);
    logic [  K_W:0] sum;
    logic [K_W+1:0] wrapped;
    logic           wrap;
    if (backward) begin
      sum     = {1'b0, a} - {1'b0, b};
      wrapped = (K_W + 2)'(a_base[K_W-1:0]) - (K_W + 2)'(b);
      wrap    = sum[K_W];
    end else begin
      sum     = {1'b0, a} + {1'b0, b};
      wrapped = {a_base[K_W], a_base} + {2'b00, b};
      wrap    = !wrapped[K_W+1];
    end
    return {wrap, pick_row(wrap, wrapped[K_W-1:0], sum[K_W-1:0])};
  endfunction

  // both carry values are summed ahead of the row carry, which arrives last
  function automatic logic [LANE_W-1:0] bank_step(input logic backward, input logic [LANE_W-1:0] a,
                                                  input logic [LANE_W-1:0] b, input logic carry,
                                                  input logic [LANE_W-1:0] mask);
    logic [LANE_W-1:0] plain;
    logic [LANE_W-1:0] carried;
    if (backward) begin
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
  logic [1:0][K_W-1:0]             pos_row;
  logic [1:0][ NW-1:0][LANE_W-1:0] pos_bank;
  logic [1:0][K_W-1:0]             diff_row;
  logic [1:0][ NW-1:0][LANE_W-1:0] diff_bank;

  logic [1:0][K_W-1:0]             pos_row_next;
  logic [1:0][ NW-1:0][LANE_W-1:0] pos_bank_next;
  logic [1:0][K_W-1:0]             diff_row_next;
  logic [1:0][ NW-1:0][LANE_W-1:0] diff_bank_next;

  // ===========================================================================
  // Recursion, one fixed direction per segment
  // ===========================================================================

  // The load select fans out to every bit of the state, so both the stored
  // and the loaded point are stepped and the select comes after the adds.
  for (genvar seg = 0; seg < 2; seg++) begin : g_seg
    localparam bit SEG_BACKWARD = BACKWARD[seg];

    logic [ K_W:0]             stored_pos_row;
    logic [ K_W:0]             stored_diff_row;
    logic [ K_W:0]             loaded_pos_row;
    logic [ K_W:0]             loaded_diff_row;
    logic [NW-1:0][LANE_W-1:0] stored_pos_bank;
    logic [NW-1:0][LANE_W-1:0] stored_diff_bank;
    logic [NW-1:0][LANE_W-1:0] loaded_pos_bank;
    logic [NW-1:0][LANE_W-1:0] loaded_diff_bank;

    // stored point
    always_comb begin
      stored_pos_row = row_step(SEG_BACKWARD, pos_row[seg],
                                row_base(SEG_BACKWARD, pos_row[seg], job_w), diff_row[seg]);
      stored_diff_row = row_step(SEG_BACKWARD, diff_row[seg],
                                 row_base(SEG_BACKWARD, diff_row[seg], job_w), job_inc_row);
      for (int i = 0; i < NW; i++) begin
        stored_pos_bank[i] = bank_step(SEG_BACKWARD, pos_bank[seg][i], diff_bank[seg][i],
                                       stored_pos_row[K_W], job_bank_mask);
        stored_diff_bank[i] = bank_step(SEG_BACKWARD, diff_bank[seg][i], job_inc_bank,
                                        stored_diff_row[K_W], job_bank_mask);
      end
    end

    // loaded point
    always_comb begin
      loaded_pos_row = row_step(
        SEG_BACKWARD,
        load_pos_row[seg],
        row_base(
          SEG_BACKWARD, load_pos_row[seg], job_w
        ),
        load_diff_row[seg]
      );
      loaded_diff_row = row_step(
        SEG_BACKWARD,
        load_diff_row[seg],
        row_base(
          SEG_BACKWARD, load_diff_row[seg], job_w
        ),
        job_inc_row
      );
      for (int i = 0; i < NW; i++) begin
        loaded_pos_bank[i] = bank_step(
          SEG_BACKWARD,
          load_pos_bank[seg][i],
          load_diff_bank[seg][i],
          loaded_pos_row[K_W],
          job_bank_mask
        );
        loaded_diff_bank[i] = bank_step(SEG_BACKWARD, load_diff_bank[seg][i], job_inc_bank,
                                        loaded_diff_row[K_W], job_bank_mask);
      end
    end

    // select after the adds
    always_comb begin
      pos_row_next[seg]  = pick_row(head_load, loaded_pos_row[K_W-1:0], stored_pos_row[K_W-1:0]);
      diff_row_next[seg] = pick_row(head_load, loaded_diff_row[K_W-1:0], stored_diff_row[K_W-1:0]);
      for (int i = 0; i < NW; i++) begin
        pos_bank_next[seg][i]  = pick_bank(head_load, loaded_pos_bank[i], stored_pos_bank[i]);
        diff_bank_next[seg][i] = pick_bank(head_load, loaded_diff_bank[i], stored_diff_bank[i]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_row[seg]   <= '0;
        pos_bank[seg]  <= '0;
        diff_row[seg]  <= '0;
        diff_bank[seg] <= '0;
      end else if (head_fire && (head_seg == 1'(seg))) begin
        pos_row[seg]   <= pos_row_next[seg];
        pos_bank[seg]  <= pos_bank_next[seg];
        diff_row[seg]  <= diff_row_next[seg];
        diff_bank[seg] <= diff_bank_next[seg];
      end
    end

    // present point of the segment
    always_comb begin
      seg_pos_row[seg]   = head_load ? load_pos_row[seg] : pos_row[seg];
      seg_pos_bank[seg]  = head_load ? load_pos_bank[seg] : pos_bank[seg];
      seg_diff_row[seg]  = head_load ? load_diff_row[seg] : diff_row[seg];
      seg_diff_bank[seg] = head_load ? load_diff_bank[seg] : diff_bank[seg];
    end
  end

  // ===========================================================================
  // Address of the step
  // ===========================================================================

  assign head_pos_row  = seg_pos_row[head_seg];
  assign head_pos_bank = seg_pos_bank[head_seg];

endmodule
