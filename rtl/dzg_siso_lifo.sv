// =============================================================================
// dzg_siso_lifo.sv : stream metric LIFO, two windows per segment
// =============================================================================

module dzg_siso_lifo
  import dzg_pkg::*;
#(
    parameter int WIDTH = 64
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       lifo_push_valid,
    input  logic                       lifo_push_seg,
    input  logic                       lifo_push_seg_first,
    input  logic                       lifo_push_seg_last,
    input  logic                       lifo_push_win_first,
    input  logic                       lifo_push_win_last,
    input  logic [          WIDTH-1:0] lifo_push_data,
    output logic                       lifo_pop_valid,
    output logic                       lifo_pop_seg,
    output logic                       lifo_pop_first,
    output logic                       lifo_pop_last,
    output logic                       lifo_pop_second,
    output logic                       lifo_pop_first_win,
    output logic                       lifo_pop_last_win,
    output logic [          WIDTH-1:0] lifo_pop_data,
    output logic                       lifo_rd_valid,
    output logic                       lifo_rd_seg,
    output logic [$clog2(WIN_LEN)-1:0] lifo_rd_pos,
    output logic                       lifo_rd_first_win,
    output logic                       lifo_rd_second_win
);

  // Entry address {segment, bank, position in window}. Window w of a segment
  // is popped while window w + 1 is pushed into the other bank.
  localparam int PosW = $clog2(WIN_LEN);
  localparam int Depth = 2 * 2 * WIN_LEN;
  localparam int AddrW = $clog2(Depth);
  // push of a window's last step to its first pop
  localparam int StartLat = 3;

  typedef struct packed {
    logic            valid;
    logic            seg;
    logic            bank;
    logic [PosW-1:0] pos;
    logic            first_win;
    logic            second_win;
    logic            last_win;
  } start_t;

  // ===========================================================================
  // Push position and bank per segment
  // ===========================================================================

  logic [     1:0][PosW-1:0] push_pos_q;
  logic [     1:0]           push_bank_q;
  logic [     1:0]           push_first_win_q;
  logic [     1:0]           push_second_win_q;
  logic [PosW-1:0]           push_pos;
  logic                      push_bank;
  logic                      push_first_win;
  logic                      push_second_win;

  always_comb begin
    if (lifo_push_seg_first) begin
      push_pos        = '0;
      push_bank       = 1'b0;
      push_first_win  = 1'b1;
      push_second_win = 1'b0;
    end else if (lifo_push_win_first) begin
      push_pos        = '0;
      push_bank       = !push_bank_q[lifo_push_seg];
      push_first_win  = 1'b0;
      push_second_win = push_first_win_q[lifo_push_seg];
    end else begin
      push_pos        = push_pos_q[lifo_push_seg] + PosW'(1);
      push_bank       = push_bank_q[lifo_push_seg];
      push_first_win  = push_first_win_q[lifo_push_seg];
      push_second_win = push_second_win_q[lifo_push_seg];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pos_q        <= '0;
      push_bank_q       <= '0;
      push_first_win_q  <= '0;
      push_second_win_q <= '0;
    end else if (lifo_push_valid) begin
      push_pos_q[lifo_push_seg]        <= push_pos;
      push_bank_q[lifo_push_seg]       <= push_bank;
      push_first_win_q[lifo_push_seg]  <= push_first_win;
      push_second_win_q[lifo_push_seg] <= push_second_win;
    end
  end

  // ===========================================================================
  // Window start delay
  // ===========================================================================

  start_t [StartLat:1] start_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_d <= '0;
    end else begin
      start_d[1] <= '{
          valid: lifo_push_valid && lifo_push_win_last,
          seg: lifo_push_seg,
          bank: push_bank,
          pos: push_pos,
          first_win: push_first_win,
          second_win: push_second_win,
          last_win: lifo_push_seg_last
      };
      for (int stage = 2; stage <= StartLat; stage++) begin
        start_d[stage] <= start_d[stage-1];
      end
    end
  end

  // ===========================================================================
  // Pop sequence per segment, one entry every other cycle
  // ===========================================================================

  start_t                       win_start;
  logic   [      1:0][PosW-1:0] pop_left_q;
  logic   [      1:0][PosW-1:0] pop_pos_q;
  logic   [      1:0]           pop_bank_q;
  logic   [      1:0]           pop_first_win_q;
  logic   [      1:0]           pop_second_win_q;
  logic   [      1:0]           pop_last_win_q;
  logic   [      1:0]           popped_d1;
  logic   [      1:0]           popped_d2;
  logic   [      1:0]           pop_now;
  logic   [      1:0]           pop_start;
  logic                         rd_en;
  logic   [AddrW-1:0]           rd_addr;
  logic                         rd_seg;
  logic   [ PosW-1:0]           rd_pos;
  logic                         rd_first_win;
  logic                         rd_second_win;
  logic                         rd_last_win;

  assign win_start = start_d[StartLat];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      pop_start[s] = win_start.valid && (win_start.seg == 1'(s));
      pop_now[s]   = pop_start[s] || (popped_d2[s] && (pop_left_q[s] != '0));
    end
    rd_en         = |pop_now;
    rd_seg        = pop_now[1];
    rd_pos        = pop_start[rd_seg] ? win_start.pos : pop_pos_q[rd_seg];
    rd_first_win  = pop_start[rd_seg] ? win_start.first_win : pop_first_win_q[rd_seg];
    rd_second_win = pop_start[rd_seg] ? win_start.second_win : pop_second_win_q[rd_seg];
    rd_last_win   = pop_start[rd_seg] ? win_start.last_win : pop_last_win_q[rd_seg];
    rd_addr       = {rd_seg, (pop_start[rd_seg] ? win_start.bank : pop_bank_q[rd_seg]), rd_pos};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_left_q       <= '0;
      pop_pos_q        <= '0;
      pop_bank_q       <= '0;
      pop_first_win_q  <= '0;
      pop_second_win_q <= '0;
      pop_last_win_q   <= '0;
      popped_d1        <= '0;
      popped_d2        <= '0;
    end else begin
      popped_d1 <= pop_now;
      popped_d2 <= popped_d1;
      for (int s = 0; s < 2; s++) begin
        if (pop_start[s]) begin
          pop_left_q[s]       <= win_start.pos;
          pop_pos_q[s]        <= win_start.pos - PosW'(1);
          pop_bank_q[s]       <= win_start.bank;
          pop_first_win_q[s]  <= win_start.first_win;
          pop_second_win_q[s] <= win_start.second_win;
          pop_last_win_q[s]   <= win_start.last_win;
        end else if (pop_now[s]) begin
          pop_left_q[s] <= pop_left_q[s] - PosW'(1);
          pop_pos_q[s]  <= pop_pos_q[s] - PosW'(1);
        end
      end
    end
  end

  // read stage, for the side buffer read that runs beside the RAM
  assign lifo_rd_valid      = rd_en;
  assign lifo_rd_seg        = rd_seg;
  assign lifo_rd_pos        = rd_pos;
  assign lifo_rd_first_win  = rd_first_win;
  assign lifo_rd_second_win = rd_second_win;

  // ===========================================================================
  // Entry RAM
  // ===========================================================================

  dzg_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(lifo_pop_data),
      .wr_en  (lifo_push_valid),
      .wr_addr({lifo_push_seg, push_bank, push_pos}),
      .wr_data(lifo_push_data)
  );

  // ===========================================================================
  // Pop flags, aligned with the read data
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lifo_pop_valid     <= 1'b0;
      lifo_pop_seg       <= 1'b0;
      lifo_pop_first     <= 1'b0;
      lifo_pop_last      <= 1'b0;
      lifo_pop_second    <= 1'b0;
      lifo_pop_first_win <= 1'b0;
      lifo_pop_last_win  <= 1'b0;
    end else begin
      lifo_pop_valid     <= rd_en;
      lifo_pop_seg       <= rd_seg;
      lifo_pop_first     <= rd_en && pop_start[rd_seg];
      lifo_pop_last      <= rd_en && (rd_pos == '0);
      lifo_pop_second    <= rd_en && (rd_pos == PosW'(1));
      lifo_pop_first_win <= rd_first_win;
      lifo_pop_last_win  <= rd_last_win;
    end
  end

endmodule
