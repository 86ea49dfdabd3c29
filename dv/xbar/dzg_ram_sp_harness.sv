// =============================================================================
// dzg_ram_sp_harness.sv : random reads and writes on one single-port RAM
// =============================================================================

module dzg_ram_sp_harness #(
    parameter int DEPTH = 36,
    parameter int WIDTH = 96,
    parameter int OPS   = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  dzg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model        [int];
  logic [WIDTH-1:0] expect_word;
  bit               expect_known;
  int               ops_done;
  logic [AddrW-1:0] last_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    ops_done     = 0;
    expect_known = 1'b0;
    last_addr    = '0;
  end

  always @(posedge clk) begin
    if (start && !done) begin
      // read result and hold after the last read
      if (expect_known) begin
        checks <= checks + 1;
        if (rdata !== expect_word) begin
          errors <= errors + 1;
          $error("ram_sp %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expect_word);
        end
      end

      if (en && !we) begin
        expect_known <= model.exists(int'(addr));
        if (model.exists(int'(addr))) expect_word <= model[int'(addr)];
      end
      // verilator lint_off BLKSEQ
      if (en && we) model[int'(addr)] = wdata;
      // verilator lint_on BLKSEQ

      // next operation, biased towards the last address
      if (ops_done == OPS) begin
        en   <= 1'b0;
        done <= 1'b1;
      end else begin
        automatic int               kind = $urandom_range(0, 9);
        automatic logic [AddrW-1:0] next_addr;
        next_addr = ($urandom_range(0, 3) == 0) ? last_addr : AddrW'($urandom_range(0, DEPTH - 1));
        en        <= (kind < 8);
        we        <= (kind < 4);
        addr      <= next_addr;
        wdata     <= random_word();
        last_addr <= next_addr;
        ops_done  <= ops_done + 1;
      end
    end
  end

endmodule
