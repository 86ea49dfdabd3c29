// =============================================================================
// dzg_ram_1r1w_harness.sv : random reads and writes on one 1R1W RAM
// =============================================================================

module dzg_ram_1r1w_harness #(
    parameter int DEPTH = 192,
    parameter int WIDTH = 112,
    parameter int OPS   = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  dzg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model        [int];
  logic [WIDTH-1:0] expect_word;
  bit               expect_known;
  int               ops_done;
  logic [AddrW-1:0] last_wr_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    rd_en        = 1'b0;
    rd_addr      = '0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    ops_done     = 0;
    expect_known = 1'b0;
    last_wr_addr = '0;
  end

  always @(posedge clk) begin
    if (start && !done) begin
      if (expect_known) begin
        checks <= checks + 1;
        if (rd_data !== expect_word) begin
          errors <= errors + 1;
          $error("ram_1r1w %0dx%0d: read %h expected %h", DEPTH, WIDTH, rd_data, expect_word);
        end
      end

      // the read sees the memory before this cycle's write
      if (rd_en) begin
        expect_known <= model.exists(int'(rd_addr));
        if (model.exists(int'(rd_addr))) expect_word <= model[int'(rd_addr)];
      end
      // verilator lint_off BLKSEQ
      if (wr_en) model[int'(wr_addr)] = wr_data;
      // verilator lint_on BLKSEQ

      if (ops_done == OPS) begin
        rd_en <= 1'b0;
        wr_en <= 1'b0;
        done  <= 1'b1;
      end else begin
        automatic logic             next_rd = ($urandom_range(0, 2) != 0);
        automatic logic             next_wr = ($urandom_range(0, 2) != 0);
        automatic logic [AddrW-1:0] next_wr_addr = AddrW'($urandom_range(0, DEPTH - 1));
        automatic logic [AddrW-1:0] next_rd_addr;
        next_rd_addr = ($urandom_range(0, 2) == 0) ? last_wr_addr :
            AddrW'($urandom_range(0, DEPTH - 1));
        // same row on both ports in one cycle is outside the contract
        if (next_rd && next_wr && (next_rd_addr == next_wr_addr)) next_wr = 1'b0;
        rd_en   <= next_rd;
        rd_addr <= next_rd_addr;
        wr_en   <= next_wr;
        wr_addr <= next_wr_addr;
        wr_data <= random_word();
        if (next_wr) last_wr_addr <= next_wr_addr;
        ops_done <= ops_done + 1;
      end
    end
  end

endmodule
