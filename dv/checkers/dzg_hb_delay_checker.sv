// =============================================================================
// dzg_hb_delay_checker.sv : delay queue order, latency and drop rules
// =============================================================================

module dzg_hb_delay_checker
  import dzg_pkg::*;
#(
    parameter int LATENCY = 34,
    parameter int DEPTH   = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          xbar_hbdelay_wr_valid,
    input logic      [       GROUPS-1:0] xbar_hbdelay_wr_group_en,
    input logic      [        ROW_W-1:0] xbar_hbdelay_wr_row,
    /* verilator lint_off UNUSEDSIGNAL */
    input ext_word_t [           NW-1:0] xbar_hbdelay_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          iterctl_hbdelay_wr_half,
    input logic                          iterctl_hbdelay_wr_d2,
    input logic                          iterctl_hbdelay_drop,
    input logic                          iterctl_hbdelay_drop_half,
    input logic                          hbdelay_egress_wr_valid,
    input logic      [       GROUPS-1:0] hbdelay_egress_wr_group_en,
    input logic      [        ROW_W-1:0] hbdelay_egress_wr_row,
    /* verilator lint_off UNUSEDSIGNAL */
    input ext_word_t [           NW-1:0] hbdelay_egress_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          hbdelay_egress_wr_half,
    input logic      [$clog2(DEPTH)-1:0] wr_row_q,
    input logic      [$clog2(DEPTH)-1:0] rd_row
);

  // Checks start one cycle after a reset. The initializers keep them off until
  // a reset edge is seen, because under a random start state rst_n can read
  // high at the first clock edge, before the synchronizer has cleared.
  logic reset_seen = 1'b0;
  logic checks_on = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  // ===========================================================================
  // Rows
  // ===========================================================================

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    (int'(wr_row_q) < DEPTH) && (int'(rd_row) < DEPTH))
  else $error("hb_delay: row pointer past the depth");

  // the row read is the oldest one, never the one being written
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) rd_row != wr_row_q)
  else $error("hb_delay: read row is the write row");

  // ===========================================================================
  // Shadow queue: every write leaves LATENCY cycles later, in order, unless
  // it is a D2 write of the dropped half
  // ===========================================================================

  typedef struct {
    bit                valid;
    bit                half;
    bit                d2;
    int                run;
    logic [GROUPS-1:0] group_en;
    logic [ROW_W-1:0]  row;
    logic [NW-1:0]     hard;
  } shadow_t;

  shadow_t shadow            [LATENCY];
  bit      drop_q;
  bit      drop_half_q;
  int      d2_run_q          [      2];
  int      d2_left_q         [      2];
  bit      last_d2_q         [      2];
  int      queue_errors;
  longint  cycle = 0;
  longint  d2_start_q        [      2];
  int      drop_lag_max = -1;

  function automatic shadow_t sample_input();
    shadow_t e;
    e.valid = xbar_hbdelay_wr_valid && (|xbar_hbdelay_wr_group_en);
    e.half  = iterctl_hbdelay_wr_half;
    e.d2    = iterctl_hbdelay_wr_d2;
    e.run   = d2_run_q[iterctl_hbdelay_wr_half];
    if (e.d2 && !last_d2_q[iterctl_hbdelay_wr_half]) e.run++;
    e.group_en = xbar_hbdelay_wr_group_en;
    e.row      = xbar_hbdelay_wr_row;
    for (int l = 0; l < NW; l++) e.hard[l] = xbar_hbdelay_wr_data[l].hard;
    return e;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) shadow[i].valid <= 1'b0;
      drop_q      <= 1'b0;
      drop_half_q <= 1'b0;
      d2_run_q    <= '{0, 0};
      d2_left_q   <= '{0, 0};
      last_d2_q   <= '{0, 0};
      queue_errors = 0;
    end else begin
      shadow_t oldest;
      bit      dropped;
      oldest  = shadow[LATENCY-1];
      dropped = oldest.valid && drop_q && oldest.d2 && (oldest.half == drop_half_q);

      if (checks_on && oldest.valid && !dropped) begin
        if (!hbdelay_egress_wr_valid || (hbdelay_egress_wr_group_en != oldest.group_en)
            || (hbdelay_egress_wr_row != oldest.row) || (hbdelay_egress_wr_half != oldest.half)) begin
          $error("hb_delay: write of row %0d, half %0d not at the exit %0d cycles later",
                 oldest.row, oldest.half, LATENCY);
          queue_errors++;
        end else begin
          for (int l = 0; l < NW; l++) begin
            if (oldest.group_en[l/GROUP_SIZE] && (hbdelay_egress_wr_data[l].hard !== oldest.hard[l])) begin
              $error("hb_delay: lane %0d hard bit changed in the queue", l);
              queue_errors++;
            end
          end
        end
      end
      if (checks_on && hbdelay_egress_wr_valid && (!oldest.valid || dropped)) begin
        $error("hb_delay: write at the exit without an entry, or one that was dropped");
        queue_errors++;
      end

      // D2 runs are numbered per half as they enter, and the run of the
      // latest undropped D2 write to leave is kept
      if (oldest.valid && !dropped && oldest.d2) d2_left_q[oldest.half] <= oldest.run;

      // Drop rises only before any write of the D2 it covers has left, and
      // falls only when none of its writes is left in the queue
      if (checks_on && iterctl_hbdelay_drop && !drop_q && last_d2_q[iterctl_hbdelay_drop_half]
          && (d2_left_q[iterctl_hbdelay_drop_half] == d2_run_q[iterctl_hbdelay_drop_half])) begin
        $error("hb_delay: drop of half %0d after a D2 write left the queue",
               iterctl_hbdelay_drop_half);
        queue_errors++;
      end
      if (iterctl_hbdelay_drop && !drop_q && last_d2_q[iterctl_hbdelay_drop_half]) begin
        int lag;
        lag = int'(cycle - d2_start_q[iterctl_hbdelay_drop_half]);
        if (lag > drop_lag_max) drop_lag_max = lag;
      end
      if (checks_on && iterctl_hbdelay_drop && drop_q && (iterctl_hbdelay_drop_half != drop_half_q)) begin
        $error("hb_delay: drop half changed while dropping");
        queue_errors++;
      end
      if (checks_on && !iterctl_hbdelay_drop && drop_q) begin
        shadow_t incoming;
        incoming = sample_input();
        if (incoming.valid && incoming.d2 && (incoming.half == drop_half_q)) begin
          $error("hb_delay: drop ends while a D2 write of half %0d enters", drop_half_q);
          queue_errors++;
        end
        for (int i = 0; i < LATENCY - 1; i++) begin
          if (shadow[i].valid && shadow[i].d2 && (shadow[i].half == drop_half_q)) begin
            $error("hb_delay: drop ends with a D2 write of half %0d still queued", drop_half_q);
            queue_errors++;
            break;
          end
        end
      end

      cycle       <= cycle + 1;
      drop_q      <= iterctl_hbdelay_drop;
      drop_half_q <= iterctl_hbdelay_drop_half;
      for (int i = LATENCY - 1; i > 0; i--) shadow[i] <= shadow[i-1];
      shadow[0] <= sample_input();
      if (xbar_hbdelay_wr_valid && (|xbar_hbdelay_wr_group_en)) begin
        shadow_t incoming;
        incoming = sample_input();
        d2_run_q[incoming.half] <= incoming.run;
        if (incoming.d2 && !last_d2_q[incoming.half]) d2_start_q[incoming.half] <= cycle;
        last_d2_q[incoming.half] <= incoming.d2;
      end
    end
  end

  final begin
    if (drop_lag_max >= 0) begin
      $display(
          "hb_delay: drop came at most %0d cycles after the first write of its D2, latency %0d",
          drop_lag_max, LATENCY);
    end
  end

  a_queue_clean :
  assert property (@(posedge clk) disable iff (!checks_on) queue_errors == 0);

endmodule

bind dzg_hb_delay dzg_hb_delay_checker #(
    .LATENCY(LATENCY),
    .DEPTH  (DEPTH)
) u_hb_delay_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .xbar_hbdelay_wr_valid     (xbar_hbdelay_wr_valid),
    .xbar_hbdelay_wr_group_en  (xbar_hbdelay_wr_group_en),
    .xbar_hbdelay_wr_row       (xbar_hbdelay_wr_row),
    .xbar_hbdelay_wr_data      (xbar_hbdelay_wr_data),
    .iterctl_hbdelay_wr_half   (iterctl_hbdelay_wr_half),
    .iterctl_hbdelay_wr_d2     (iterctl_hbdelay_wr_d2),
    .iterctl_hbdelay_drop      (iterctl_hbdelay_drop),
    .iterctl_hbdelay_drop_half (iterctl_hbdelay_drop_half),
    .hbdelay_egress_wr_valid   (hbdelay_egress_wr_valid),
    .hbdelay_egress_wr_group_en(hbdelay_egress_wr_group_en),
    .hbdelay_egress_wr_row     (hbdelay_egress_wr_row),
    .hbdelay_egress_wr_data    (hbdelay_egress_wr_data),
    .hbdelay_egress_wr_half    (hbdelay_egress_wr_half),
    .wr_row_q                  (wr_row_q),
    .rd_row                    (rd_row)
);
