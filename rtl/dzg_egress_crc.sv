// =============================================================================
// dzg_egress_crc.sv : output-bit CRC remainder, 64 bits per block
// =============================================================================

module dzg_egress_crc
  import dzg_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pack_crc_start,
    input  logic [CRC_W-1:0] pack_crc_poly,
    input  logic             pack_crc_block_valid,
    input  logic [     63:0] pack_crc_block,
    output logic             crc_pack_busy,
    output logic             crc_pack_ready,
    output logic [CRC_W-1:0] crc_pack_remainder
);

  // ===========================================================================
  // Residue table
  // ===========================================================================

  // Columns x^j mod G for j = 24 to 87. Below 24 the residue is x^j itself.
  // The table is built in groups of 16 columns, 4 in each of four cycles, so
  // the build takes sixteen cycles from the job start. Four serial steps are
  // what fits the clock, because every step waits on the top bit of the last.
  // The walk is held until crc_pack_ready, which rises with group 3. The first
  // block then reaches the block term with groups 0 to 2 complete (columns up
  // to x^71) and the remainder step with all four. Any change to either
  // pipeline must keep this.
  localparam int BLOCK_W = 64;
  localparam int TABLE_COLS = BLOCK_W;
  localparam int GROUP_COLS = 16;
  localparam int TABLE_GROUPS = TABLE_COLS / GROUP_COLS;
  localparam int GROUP_PARTS = 4;
  localparam int BUILD_COLS = GROUP_COLS / GROUP_PARTS;
  localparam int PART_W = $clog2(GROUP_PARTS);
  localparam int STEP_W = $clog2(TABLE_GROUPS + 1);
  localparam int READY_GROUP = 3;

  logic [ CRC_W-1:0] poly_q;
  logic [ CRC_W-1:0] seed_q;
  logic [STEP_W-1:0] build_step_q;
  logic [PART_W-1:0] build_part_q;
  logic [ CRC_W-1:0] table_q      [TABLE_COLS];
  logic [ CRC_W-1:0] build_col    [BUILD_COLS];
  logic              build_active;

  assign build_active = (build_step_q != STEP_W'(TABLE_GROUPS));

  always_comb begin
    logic [CRC_W-1:0] col;
    col = seed_q;
    for (int i = 0; i < BUILD_COLS; i++) begin
      col          = {col[CRC_W-2:0], 1'b0} ^ (col[CRC_W-1] ? poly_q : '0);
      build_col[i] = col;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poly_q       <= '0;
      seed_q       <= '0;
      build_step_q <= STEP_W'(TABLE_GROUPS);
      build_part_q <= '0;
    end else if (pack_crc_start) begin
      poly_q       <= pack_crc_poly;
      seed_q       <= CRC_W'(1) << (CRC_W - 1);
      build_step_q <= '0;
      build_part_q <= '0;
    end else if (build_active) begin
      seed_q       <= build_col[BUILD_COLS-1];
      build_part_q <= build_part_q + 1'b1;
      if (build_part_q == PART_W'(GROUP_PARTS - 1)) build_step_q <= build_step_q + 1'b1;
    end
  end

  // Datapath table, written a part of a group at a time
  always_ff @(posedge clk) begin
    if (build_active) begin
      for (int s = 0; s < TABLE_GROUPS; s++) begin
        for (int p = 0; p < GROUP_PARTS; p++) begin
          if ((build_step_q == STEP_W'(s)) && (build_part_q == PART_W'(p))) begin
            for (int i = 0; i < BUILD_COLS; i++) begin
              table_q[s*GROUP_COLS+p*BUILD_COLS+i] <= build_col[i];
            end
          end
        end
      end
    end
  end

  assign crc_pack_ready = (build_step_q >= STEP_W'(READY_GROUP));

  function automatic logic [CRC_W-1:0] residue(input int power);
    logic [CRC_W-1:0] result;
    if (power < CRC_W) result = CRC_W'(1) << power;
    else result = table_q[power-CRC_W];
    return result;
  endfunction

  // ===========================================================================
  // Block term
  // ===========================================================================

  // Bit i of a block is sent i-th, so it carries x^(63 - i)
  logic               block_valid_x1_q;
  logic [BLOCK_W-1:0] block_x1_q;
  logic               term_valid_x2_q;
  logic [  CRC_W-1:0] term_x2_q;
  logic [  CRC_W-1:0] block_term_x1;

  always_comb begin
    block_term_x1 = '0;
    for (int i = 0; i < BLOCK_W; i++) begin
      if (block_x1_q[i]) block_term_x1 ^= residue(BLOCK_W - 1 - i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_x1_q <= 1'b0;
      term_valid_x2_q  <= 1'b0;
    end else begin
      block_valid_x1_q <= pack_crc_block_valid;
      term_valid_x2_q  <= block_valid_x1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_crc_block_valid) block_x1_q <= pack_crc_block;
    if (block_valid_x1_q) term_x2_q <= block_term_x1;
  end

  // ===========================================================================
  // Remainder
  // ===========================================================================

  logic [CRC_W-1:0] remainder_q;
  logic [CRC_W-1:0] remainder_shifted;

  always_comb begin
    remainder_shifted = '0;
    for (int t = 0; t < CRC_W; t++) begin
      if (remainder_q[t]) remainder_shifted ^= residue(BLOCK_W + t);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
    end else if (pack_crc_start) begin
      remainder_q <= '0;
    end else if (term_valid_x2_q) begin
      remainder_q <= remainder_shifted ^ term_x2_q;
    end
  end

  assign crc_pack_busy      = build_active | block_valid_x1_q | term_valid_x2_q;
  assign crc_pack_remainder = remainder_q;

endmodule
