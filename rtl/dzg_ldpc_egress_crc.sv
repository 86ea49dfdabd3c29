// =============================================================================
// dzg_ldpc_egress_crc.sv : output-bit CRC remainder, 64 bits per beat
// =============================================================================

module dzg_ldpc_egress_crc
  import dzg_ldpc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        pack_crc_start,
    input  logic [ 1:0] pack_crc_sel,
    input  logic        pack_crc_block_valid,
    input  logic [63:0] pack_crc_block,
    output logic        crc_pack_busy,
    output logic        crc_pack_zero
);

  localparam int BlockW = 64;
  localparam int RemW   = CRC24_LEN;
  localparam int Powers = BlockW + RemW;

  // ===========================================================================
  // Residue masks
  // ===========================================================================

  typedef logic [Powers-1:0][RemW-1:0] residue_table_t;
  typedef logic [RemW-1:0][BlockW-1:0] block_mask_t;
  typedef logic [RemW-1:0][RemW-1:0] rem_mask_t;

  // x^k mod G for k = 0 .. Powers - 1
  function automatic residue_table_t residues(input logic [RemW-1:0] poly, input int len);
    residue_table_t          table_out;
    logic           [RemW:0] value;
    logic           [RemW:0] generator;
    generator = {1'b0, poly} | ((RemW + 1)'(1) << len);
    value     = (RemW + 1)'(1);
    for (int k = 0; k < Powers; k++) begin
      table_out[k] = value[RemW-1:0];
      value        = value << 1;
      if (value[len]) value = value ^ generator;
    end
    return table_out;
  endfunction

  // Bit i of a block is sent i-th, so it carries x^(63 - i)
  function automatic block_mask_t block_masks(input residue_table_t table_in);
    block_mask_t masks;
    for (int j = 0; j < RemW; j++) begin
      for (int i = 0; i < BlockW; i++) masks[j][i] = table_in[BlockW-1-i][j];
    end
    return masks;
  endfunction

  // Remainder bit t moves to x^(64 + t)
  function automatic rem_mask_t rem_masks(input residue_table_t table_in);
    rem_mask_t masks;
    for (int j = 0; j < RemW; j++) begin
      for (int t = 0; t < RemW; t++) masks[j][t] = table_in[BlockW+t][j];
    end
    return masks;
  endfunction

  localparam residue_table_t ResA  = residues(24'h864CFB, CRC24_LEN);
  localparam residue_table_t ResB  = residues(24'h800063, CRC24_LEN);
  localparam residue_table_t Res16 = residues(24'h001021, CRC16_LEN);

  localparam block_mask_t BlockMaskA  = block_masks(ResA);
  localparam block_mask_t BlockMaskB  = block_masks(ResB);
  localparam block_mask_t BlockMask16 = block_masks(Res16);
  localparam rem_mask_t   RemMaskA    = rem_masks(ResA);
  localparam rem_mask_t   RemMaskB    = rem_masks(ResB);
  localparam rem_mask_t   RemMask16   = rem_masks(Res16);

  // ===========================================================================
  // Block term
  // ===========================================================================

  logic [       1:0] sel_q;
  logic              block_valid_x1_q;
  logic [BlockW-1:0] block_x1_q;
  logic              term_valid_x2_q;
  logic [  RemW-1:0] term_x2_q;
  logic [  RemW-1:0] term_x1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= CRC_NONE;
    end else if (pack_crc_start) begin
      sel_q <= pack_crc_sel;
    end
  end

  always_comb begin
    for (int j = 0; j < RemW; j++) begin
      case (sel_q)
        CRC_24A: term_x1[j] = ^(block_x1_q & BlockMaskA[j]);
        CRC_24B: term_x1[j] = ^(block_x1_q & BlockMaskB[j]);
        default: term_x1[j] = ^(block_x1_q & BlockMask16[j]);
      endcase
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
    if (block_valid_x1_q) term_x2_q <= term_x1;
  end

  // ===========================================================================
  // Remainder
  // ===========================================================================

  logic [RemW-1:0] remainder_q;
  logic [RemW-1:0] remainder_shifted;

  always_comb begin
    for (int j = 0; j < RemW; j++) begin
      case (sel_q)
        CRC_24A: remainder_shifted[j] = ^(remainder_q & RemMaskA[j]);
        CRC_24B: remainder_shifted[j] = ^(remainder_q & RemMaskB[j]);
        default: remainder_shifted[j] = ^(remainder_q & RemMask16[j]);
      endcase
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

  // The last beat is zero-padded after the last bit. The padding multiplies
  // the remainder by a power of x, which is invertible modulo each generator
  // (all have a constant term), so the zero test is exact.
  assign crc_pack_busy = block_valid_x1_q | term_valid_x2_q;
  assign crc_pack_zero = (remainder_q == '0);

endmodule
