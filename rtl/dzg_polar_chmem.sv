// =============================================================================
// dzg_polar_chmem.sv : polar channel banks in flops
// =============================================================================

module dzg_polar_chmem
  import dzg_polar_pkg::*;
(
    input logic clk,
    // the arrays and the read register hold data only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      ingress_chmem_wr_valid,
    input logic                      ingress_chmem_wr_bank,
    input logic                      ingress_chmem_wr_half,
    input logic [       HBEAT_W-1:0] ingress_chmem_wr_beat,
    input logic [BEAT_LLRS*CH_W-1:0] ingress_chmem_wr_data,

    input  logic              sched_chmem_rd_bank,
    input  logic [ ROW_W-1:0] sched_chmem_rd_row,
    output logic [P*CH_W-1:0] chmem_pe_rd_a,
    output logic [P*CH_W-1:0] chmem_pe_rd_b
);

  localparam int BEAT_W = BEAT_LLRS * CH_W;
  localparam int HALF_W = HALF_VALUES * CH_W;
  localparam int ROW_BITS = P * CH_W;

  // A half shorter than one row (N_MAX / 2 < P) reads its upper lanes as zero
  localparam int SPAN_W = (ROWS_MAX * ROW_BITS > HALF_W) ? ROWS_MAX * ROW_BITS : HALF_W;

  // ===========================================================================
  // Arrays
  // ===========================================================================

  // Every beat is its own register with a decoded enable, so the arrays stay
  // in flops rather than being taken for a memory
  logic [BEAT_W-1:0] beat_q[BANKS][HALVES][HALF_BEATS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int i = 0; i < HALF_BEATS; i++) begin
          if (ingress_chmem_wr_valid && (ingress_chmem_wr_bank == 1'(b))
              && (ingress_chmem_wr_half == 1'(h)) && (int'(ingress_chmem_wr_beat) == i)) begin
            beat_q[b][h][i] <= ingress_chmem_wr_data;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read register
  // ===========================================================================

  logic [  SPAN_W-1:0] half_span[HALVES];
  logic [ROW_BITS-1:0] half_row [HALVES];
  logic [ROW_BITS-1:0] rd_a_q;
  logic [ROW_BITS-1:0] rd_b_q;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      half_span[h] = '0;
      for (int i = 0; i < HALF_BEATS; i++) begin
        half_span[h][i*BEAT_W+:BEAT_W] = sched_chmem_rd_bank ? beat_q[1][h][i] : beat_q[0][h][i];
      end
    end
  end

  if (ROWS_MAX > 1) begin : g_rows
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      assign half_row[h] = half_span[h][sched_chmem_rd_row*ROW_BITS+:ROW_BITS];
    end
  end else begin : g_row
    // one row per half: the row address is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_row = sched_chmem_rd_row[0];
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      assign half_row[h] = half_span[h][ROW_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    rd_a_q <= half_row[0];
    rd_b_q <= half_row[1];
  end

  assign chmem_pe_rd_a = rd_a_q;
  assign chmem_pe_rd_b = rd_b_q;

endmodule
