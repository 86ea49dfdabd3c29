// =============================================================================
// dzg_extmem_tb.sv : random group writes and row reads of extmem
// =============================================================================

module dzg_extmem_tb;

  import dzg_pkg::*;

  localparam int Cycles = 20000;

  logic                   clk;
  logic                   rst_n;
  lanes_t                 qpp_all_rd;
  ext_word_t [    NW-1:0] extmem_xbar_rd_data;
  logic                   xbar_extmem_wr_valid;
  logic      [GROUPS-1:0] xbar_extmem_wr_group_en;
  logic      [ ROW_W-1:0] xbar_extmem_wr_row;
  ext_word_t [    NW-1:0] xbar_extmem_wr_data;

  dzg_extmem u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .qpp_all_rd             (qpp_all_rd),
      .extmem_xbar_rd_data    (extmem_xbar_rd_data),
      .xbar_extmem_wr_valid   (xbar_extmem_wr_valid),
      .xbar_extmem_wr_group_en(xbar_extmem_wr_group_en),
      .xbar_extmem_wr_row     (xbar_extmem_wr_row),
      .xbar_extmem_wr_data    (xbar_extmem_wr_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Lane model
  // ===========================================================================

  // model[lane][row], filled by the writes the testbench issues
  ext_word_t          model         [NW][int];
  logic               expect_valid;
  logic      [NW-1:0] expect_known;
  ext_word_t [NW-1:0] expect_word;
  logic               pending_valid;
  logic      [NW-1:0] pending_known;
  ext_word_t [NW-1:0] pending_word;
  int                 checks;
  int                 errors;
  int                 skipped;

  task automatic drive_cycle();
    automatic logic                   rd_valid = ($urandom_range(0, 3) != 0);
    automatic int                     rd_row = $urandom_range(0, ROWS - 1);
    automatic logic                   wr_valid = ($urandom_range(0, 3) != 0);
    automatic int                     wr_row;
    automatic logic      [GROUPS-1:0] wr_groups = GROUPS'($urandom());
    automatic ext_word_t [    NW-1:0] wr_words;

    // often rewrite or reread a recent row
    wr_row = ($urandom_range(0, 3) == 0) ? rd_row : $urandom_range(0, ROWS - 1);
    for (int l = 0; l < NW; l++) wr_words[l] = ext_word_t'($urandom());

    @(posedge clk);

    // read data of the last cycle's lanes is due now
    expect_valid <= pending_valid;
    expect_known <= pending_known;
    expect_word  <= pending_word;

    // the read sees the rows as they were before this cycle's write
    pending_valid = rd_valid;
    for (int l = 0; l < NW; l++) begin
      automatic bit collide = wr_valid && wr_groups[l/GROUP_SIZE] && (wr_row == rd_row);
      pending_known[l] = model[l].exists(rd_row) && !collide;
      if (model[l].exists(rd_row)) pending_word[l] = model[l][rd_row];
    end
    if (wr_valid) begin
      for (int l = 0; l < NW; l++) begin
        if (wr_groups[l/GROUP_SIZE]) model[l][wr_row] = wr_words[l];
      end
    end

    qpp_all_rd              <= '0;
    qpp_all_rd.valid        <= rd_valid;
    qpp_all_rd.row          <= ROW_W'(rd_row);
    // fields the memory must ignore
    qpp_all_rd.active       <= NW'($urandom());
    qpp_all_rd.group_en     <= GROUPS'($urandom());
    xbar_extmem_wr_valid    <= wr_valid;
    xbar_extmem_wr_group_en <= wr_groups;
    xbar_extmem_wr_row      <= ROW_W'(wr_row);
    xbar_extmem_wr_data     <= wr_words;
  endtask

  task automatic check_cycle();
    @(negedge clk);
    if (expect_valid) begin
      for (int l = 0; l < NW; l++) begin
        if (!expect_known[l]) begin
          skipped++;
        end else begin
          checks++;
          if (extmem_xbar_rd_data[l] !== expect_word[l]) begin
            errors++;
            $error("lane %0d: read %h, expected %h", l, extmem_xbar_rd_data[l], expect_word[l]);
          end
        end
      end
    end
  endtask

  initial begin
    rst_n                   = 1'b0;
    qpp_all_rd              = '0;
    xbar_extmem_wr_valid    = 1'b0;
    xbar_extmem_wr_group_en = '0;
    xbar_extmem_wr_row      = '0;
    xbar_extmem_wr_data     = '0;
    expect_valid            = 1'b0;
    expect_known            = '0;
    pending_valid           = 1'b0;
    pending_known           = '0;
    checks                  = 0;
    errors                  = 0;
    skipped                 = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      repeat (Cycles) drive_cycle();
      forever check_cycle();
    join_any
    @(posedge clk);
    expect_valid         <= pending_valid;
    expect_known         <= pending_known;
    expect_word          <= pending_word;
    qpp_all_rd.valid     <= 1'b0;
    xbar_extmem_wr_valid <= 1'b0;
    @(posedge clk);
    expect_valid <= 1'b0;
    repeat (2) @(posedge clk);
    $display("extmem: %0d lane reads checked, %0d unknown skipped", checks, skipped);
    if (errors != 0 || checks < Cycles * NW / 4) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS: NW = %0d", NW);
    end
    $finish;
  end

endmodule
