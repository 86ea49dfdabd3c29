// =============================================================================
// dzg_hb_delay.sv : fixed delay queue for hard-bit writes
// =============================================================================

module dzg_hb_delay
  import dzg_pkg::*;
#(
    parameter int LATENCY = 34
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // extrinsic write bus and its tag
    input  logic                   xbar_hbdelay_wr_valid,
    input  logic      [GROUPS-1:0] xbar_hbdelay_wr_group_en,
    input  logic      [ ROW_W-1:0] xbar_hbdelay_wr_row,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ext_word_t [    NW-1:0] xbar_hbdelay_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   iterctl_hbdelay_wr_half,
    input  logic                   iterctl_hbdelay_wr_d2,
    // drop of the D2 after a CRC pass
    input  logic                   iterctl_hbdelay_drop,
    input  logic                   iterctl_hbdelay_drop_half,
    // delayed hard-bit writes
    output logic                   hbdelay_egress_wr_valid,
    output logic      [GROUPS-1:0] hbdelay_egress_wr_group_en,
    output logic      [ ROW_W-1:0] hbdelay_egress_wr_row,
    output ext_word_t [    NW-1:0] hbdelay_egress_wr_data,
    output logic                   hbdelay_egress_wr_half
);

  // input register, RAM rows, output register
  localparam int DEPTH = LATENCY - 2;
  localparam int ADDR_W = $clog2(DEPTH);

  // An entry with no group enabled is empty, so the RAM needs no valid bit
  // and a 32 x 46 tile holds a whole entry at NW = 32.
  typedef struct packed {
    logic              half;
    logic              d2;
    logic [GROUPS-1:0] group_en;
    logic [ROW_W-1:0]  row;
    logic [NW-1:0]     hard;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ===========================================================================
  // Input register
  // ===========================================================================

  entry_t in_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_entry_q <= '0;
    end else begin
      in_entry_q.half     <= iterctl_hbdelay_wr_half;
      in_entry_q.d2       <= iterctl_hbdelay_wr_d2;
      in_entry_q.group_en <= xbar_hbdelay_wr_group_en & {GROUPS{xbar_hbdelay_wr_valid}};
      in_entry_q.row      <= xbar_hbdelay_wr_row;
      for (int l = 0; l < NW; l++) in_entry_q.hard[l] <= xbar_hbdelay_wr_data[l].hard;
    end
  end

  // ===========================================================================
  // Delay rows
  // ===========================================================================

  // Every cycle writes one row and reads the next, which was written DEPTH - 1
  // cycles ago, so a write leaves the RAM DEPTH cycles after it entered.
  logic   [ ADDR_W-1:0] wr_row_q;
  logic   [ ADDR_W-1:0] rd_row;
  logic                 filled_q;
  logic                 rd_ok;
  logic                 rd_ok_q;
  entry_t               rd_entry;
  logic   [ENTRY_W-1:0] rd_data;

  assign rd_row = (wr_row_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_row_q + 1'b1;
  assign rd_ok  = filled_q || (wr_row_q == ADDR_W'(DEPTH - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_row_q <= '0;
      filled_q <= 1'b0;
      rd_ok_q  <= 1'b0;
    end else begin
      wr_row_q <= rd_row;
      filled_q <= rd_ok;
      rd_ok_q  <= rd_ok;
    end
  end

  dzg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(rd_row),
      .rd_data(rd_data),
      .wr_en  (1'b1),
      .wr_addr(wr_row_q),
      .wr_data(in_entry_q)
  );

  // rows never written since reset read as empty
  always_comb begin
    rd_entry          = rd_data;
    rd_entry.group_en = rd_entry.group_en & {GROUPS{rd_ok_q}};
  end

  // ===========================================================================
  // Drop and output register
  // ===========================================================================

  logic rd_drop;
  logic rd_valid;

  assign rd_valid = |rd_entry.group_en;
  assign rd_drop  = iterctl_hbdelay_drop && rd_entry.d2 && (rd_entry.half == iterctl_hbdelay_drop_half);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hbdelay_egress_wr_valid <= 1'b0;
    end else begin
      hbdelay_egress_wr_valid <= rd_valid && !rd_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      hbdelay_egress_wr_group_en <= rd_entry.group_en;
      hbdelay_egress_wr_row      <= rd_entry.row;
      hbdelay_egress_wr_half     <= rd_entry.half;
      for (int l = 0; l < NW; l++) begin
        hbdelay_egress_wr_data[l]      <= '0;
        hbdelay_egress_wr_data[l].hard <= rd_entry.hard[l];
      end
    end
  end

endmodule
