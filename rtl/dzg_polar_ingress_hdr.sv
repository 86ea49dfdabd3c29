// =============================================================================
// dzg_polar_ingress_hdr.sv : polar header checks and code parameters
// =============================================================================

module dzg_polar_ingress_hdr
  import dzg_polar_pkg::*;
#(
    parameter int POS_W = NMAX_LOG
) (
    input logic clk,
    input logic rst_n,

    input  polar_header_t             port_header,
    input  logic                      port_take,
    input  logic                      port_bank,
    output logic          [ERR_W-1:0] port_err,

    output logic                    header_valid_e2,
    output polar_desc_t             header_desc_e2,
    output logic        [POS_W-1:0] header_threshold_e2
);

  localparam int LOG_W = 5;
  localparam int CMP_W = 20;

  function automatic logic [LOG_W-1:0] bit_length(input logic [FIELD_W-1:0] value);
    logic [LOG_W-1:0] length;
    length = '0;
    for (int i = 0; i < FIELD_W; i++) begin
      if (value[i]) length = LOG_W'(i + 1);
    end
    return length;
  endfunction

  // ===========================================================================
  // Checks at the port
  // ===========================================================================

  // The checks read the beat before the port register, so the port knows a
  // good header, and claims its bank, as it is taken.
  logic [FIELD_W:0] port_k_pc;
  logic             port_bad_a;
  logic             port_bad_e;
  logic             port_bad_list;
  logic             port_bad_reserved;
  logic [      7:0] port_list;

  assign port_list = port_header.list;
  assign port_k_pc = (FIELD_W + 1)'(port_header.a)
                   + ((port_header.a <= FIELD_W'(A_CRC6_MAX)) ? (FIELD_W + 1)'(6 + N_PC)
                                                              : (FIELD_W + 1)'(11));
  assign port_bad_a = (port_header.a < FIELD_W'(A_MIN)) || (port_header.a > FIELD_W'(A_MAX));
  assign port_bad_e = ((FIELD_W + 1)'(port_header.e) < port_k_pc)
                    || (port_header.e > FIELD_W'(E_MAX));
  assign port_bad_list = ((port_list != 8'd1) && (port_list != 8'd2) && (port_list != 8'd4)
                          && (port_list != 8'd8)) || (port_list > 8'(L_MAX));
  assign port_bad_reserved = port_header.reserved != '0;

  always_comb begin
    if (port_bad_a) port_err = ERR_A;
    else if (port_bad_e) port_err = ERR_E;
    else if (port_bad_list) port_err = ERR_LIST;
    else if (port_bad_reserved) port_err = ERR_RESERVED;
    else port_err = ERR_NONE;
  end

  // ===========================================================================
  // Header register
  // ===========================================================================

  logic               valid_e1;
  logic [  TAG_W-1:0] tag_e1;
  logic [FIELD_W-1:0] a_e1;
  logic [FIELD_W-1:0] e_e1;
  logic [ LLOG_W-1:0] list_log_e1;
  logic [  ERR_W-1:0] err_e1;
  logic               bank_e1;
  logic [ LLOG_W-1:0] port_list_log;

  always_comb begin
    port_list_log = '0;
    for (int i = 1; i < 4; i++) begin
      if (port_list[i]) port_list_log = LLOG_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
    end else begin
      valid_e1 <= port_take;
    end
  end

  always_ff @(posedge clk) begin
    if (port_take) begin
      tag_e1      <= port_header.tag;
      a_e1        <= port_header.a;
      e_e1        <= port_header.e;
      list_log_e1 <= port_list_log;
      err_e1      <= port_err;
      bank_e1     <= port_bank;
    end
  end

  // ===========================================================================
  // Code size, first stage
  // ===========================================================================

  // c = ceil(log2 E) is the length of E - 1, and n2 = 3 + ceil(log2 K)
  logic             crc6_e1;
  logic [  K_W-1:0] k_e1;
  logic [  CMP_W:0] e_wide_e1;
  logic [  CMP_W:0] k_wide_e1;
  logic [LOG_W-1:0] c_e1;
  logic [LOG_W-1:0] n2_e1;

  assign crc6_e1   = a_e1 <= FIELD_W'(A_CRC6_MAX);
  assign k_e1      = K_W'(a_e1) + (crc6_e1 ? K_W'(6) : K_W'(11));
  assign e_wide_e1 = (CMP_W + 1)'(e_e1);
  assign k_wide_e1 = (CMP_W + 1)'(k_e1);
  assign c_e1      = bit_length(e_e1 - 1'b1);
  assign n2_e1     = LOG_W'(3) + bit_length(FIELD_W'(k_e1) - 1'b1);

  logic              valid_e2;
  logic [ TAG_W-1:0] tag_e2;
  logic [   A_W-1:0] a_e2;
  logic [   E_W-1:0] e_e2;
  logic [LLOG_W-1:0] list_log_e2;
  logic [ ERR_W-1:0] err_e2;
  logic              bank_e2;
  logic [   K_W-1:0] k_e2;
  logic              crc6_e2;
  logic              pc_wm_e2;
  logic [ LOG_W-1:0] c_e2;
  logic [ LOG_W-1:0] n2_e2;
  logic              rate_low_e2;
  logic              rate_punct_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
    end else begin
      valid_e2 <= valid_e1;
    end
  end

  // E - K + 3 > 192 is written as E > K + 189 to stay unsigned
  always_ff @(posedge clk) begin
    if (valid_e1) begin
      tag_e2        <= tag_e1;
      a_e2          <= A_W'(a_e1);
      e_e2          <= E_W'(e_e1);
      list_log_e2   <= list_log_e1;
      err_e2        <= err_e1;
      bank_e2       <= bank_e1;
      k_e2          <= k_e1;
      crc6_e2       <= crc6_e1;
      pc_wm_e2      <= crc6_e1 && (e_wide_e1 > k_wide_e1 + (CMP_W + 1)'(N_WM_EDGE - N_PC));
      c_e2          <= c_e1;
      n2_e2         <= n2_e1;
      rate_low_e2   <= (k_wide_e1 << 4) < (e_wide_e1 << 3) + e_wide_e1;
      rate_punct_e2 <= (k_wide_e1 << 4) <= (e_wide_e1 << 3) - e_wide_e1;
    end
  end

  // ===========================================================================
  // Code size, second stage
  // ===========================================================================

  logic     [  CMP_W:0] e_wide_e2;
  logic     [  CMP_W:0] e_edge_e2;
  logic     [LOG_W-1:0] c_less_e2;
  logic     [LOG_W-1:0] n1_e2;
  logic     [LOG_W-1:0] n_e2;
  logic     [  CMP_W:0] size_e2;
  rm_mode_e             mode_e2;
  logic     [POS_W-1:0] threshold_e2;

  // 9 * 2^(c - 1); c is zero only for an E that fails its check
  assign e_wide_e2 = (CMP_W + 1)'(e_e2);
  assign c_less_e2 = (c_e2 == '0) ? '0 : c_e2 - 1'b1;
  assign e_edge_e2 = ((CMP_W + 1)'(9)) << c_less_e2;
  assign n1_e2     = ((e_wide_e2 << 3) <= e_edge_e2) && rate_low_e2 ? c_less_e2 : c_e2;

  always_comb begin
    n_e2 = (n1_e2 < n2_e2) ? n1_e2 : n2_e2;
    if (n_e2 > LOG_W'(NMAX_LOG)) n_e2 = LOG_W'(NMAX_LOG);
    if (n_e2 < LOG_W'(N_MIN_LOG)) n_e2 = LOG_W'(N_MIN_LOG);
  end

  assign size_e2 = (CMP_W + 1)'(1) << n_e2;

  always_comb begin
    if (e_wide_e2 >= size_e2) mode_e2 = RM_REPEAT;
    else if (rate_punct_e2) mode_e2 = RM_PUNCT;
    else mode_e2 = RM_SHORTEN;
  end

  // Codeword position d is unsent when J^-1(d) is below this value
  // (puncturing) or not below it (shortening).
  assign threshold_e2 = POS_W'((mode_e2 == RM_PUNCT) ? size_e2 - e_wide_e2 : e_wide_e2);

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  // A rejected job carries its tag and code only
  always_comb begin
    header_desc_e2     = '0;
    header_desc_e2.tag = tag_e2;
    header_desc_e2.err = err_e2;
    if (err_e2 == ERR_NONE) begin
      header_desc_e2.a        = a_e2;
      header_desc_e2.e        = e_e2;
      header_desc_e2.k        = k_e2;
      header_desc_e2.n_log    = NLOG_W'(n_e2);
      header_desc_e2.crc11    = !crc6_e2;
      header_desc_e2.pc       = crc6_e2;
      header_desc_e2.pc_wm    = pc_wm_e2;
      header_desc_e2.mode     = mode_e2;
      header_desc_e2.list_log = list_log_e2;
      header_desc_e2.bank     = bank_e2;
    end
  end

  assign header_valid_e2     = valid_e2;
  assign header_threshold_e2 = threshold_e2;

endmodule
