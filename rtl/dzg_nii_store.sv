// =============================================================================
// dzg_nii_store.sv : inner-window NII entries of all workers
// =============================================================================

module dzg_nii_store
  import dzg_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              iterctl_all_hi_pre,
    input  hi_cfg_t           iterctl_all_hi_cfg,
    input  step_t             sched_all_step,
    /* verilator lint_on UNUSEDSIGNAL */
    output nii_vec_t [NW-1:0] nii_siso_rd_data,
    input  nii_vec_t [NW-1:0] siso_nii_wr_data
);

  // Timing, from the control time c of the step that carries the entry:
  //   read   RAM read at c + IN_LAT - 2, worker port from c + IN_LAT
  //   write  worker port at c + WrLat (the vector one step into the window,
  //          beta in segment 1 and alpha in segment 0), RAM write one cycle
  //          later
  // The entry is read for the acquisition step of the window before in stream
  // order and rewritten by the window pass of its own window, 32 cycles later.
  localparam int RdLat = IN_LAT - 2;
  localparam int WrLat = IN_LAT + 4 * WIN_LEN + 2;
  localparam int RowW = GROUP_SIZE * NII_VEC_W;
  // at most two inner windows start every 32 cycles
  localparam int QueueDepth = 8;
  localparam int QueueW = $clog2(QueueDepth);

  typedef struct packed {
    logic [FOLD_W-1:0]    fold;
    logic [NII_ROW_W-1:0] row;
  } location_t;

  typedef struct packed {
    logic      valid;
    location_t at;
  } access_t;

  typedef nii_vec_t [GROUP_SIZE-1:0] group_row_t;

  // first group of a fold
  function automatic int fold_base(input logic [NLOG_W-1:0] n_log2, input logic [FOLD_W-1:0] fold);
    int base;
    if (int'(n_log2) > $clog2(GROUP_SIZE)) base = int'(fold) << (int'(n_log2) - $clog2(GROUP_SIZE));
    else base = int'(fold);
    return base;
  endfunction

  logic [NLOG_W-1:0] n_log2;

  // job constant, and no write of a job lands after the next job's announcement
  assign n_log2 = iterctl_all_hi_cfg.geom.n_log2;

  // ===========================================================================
  // Read side
  // ===========================================================================

  access_t    [   RdLat:1] rd_d;
  logic                    rd_valid_q;
  logic       [FOLD_W-1:0] rd_fold_q;
  logic       [GROUPS-1:0] rd_group_en;
  group_row_t [GROUPS-1:0] rd_row_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_d       <= '0;
      rd_valid_q <= 1'b0;
      rd_fold_q  <= '0;
    end else begin
      rd_d[1] <= '{
          valid: sched_all_step.valid && sched_all_step.nii_valid,
          at: '{fold: sched_all_step.nii_fold, row: sched_all_step.nii_row}
      };
      for (int stage = 2; stage <= RdLat; stage++) begin
        rd_d[stage] <= rd_d[stage-1];
      end
      rd_valid_q <= rd_d[RdLat].valid;
      if (rd_d[RdLat].valid) begin
        rd_fold_q <= rd_d[RdLat].at.fold;
      end
    end
  end

  // only the groups of the addressed fold are read
  assign rd_group_en = rd_d[RdLat].valid ? fold_groups(n_log2, rd_d[RdLat].at.fold) : '0;

  // worker i takes member i mod GROUP_SIZE of group fold_base + i div GROUP_SIZE
  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      for (int i = 0; i < NW; i++) begin
        nii_siso_rd_data[i] <=
            rd_row_data[(fold_base(n_log2, rd_fold_q)+i/GROUP_SIZE)&(GROUPS-1)][i%GROUP_SIZE];
      end
    end
  end

  // ===========================================================================
  // Write address queue
  // ===========================================================================

  logic      [       WrLat:2] wr_due_d;
  location_t [QueueDepth-1:0] queue_q;
  logic      [    QueueW-1:0] queue_wr_ptr;
  logic      [    QueueW-1:0] queue_rd_ptr;
  location_t                  wr_access;

  assign wr_access = queue_q[queue_rd_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_due_d     <= '0;
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
    end else begin
      wr_due_d <= {wr_due_d[WrLat-1:2], rd_d[1].valid};
      if (rd_d[1].valid) begin
        queue_wr_ptr <= queue_wr_ptr + QueueW'(1);
      end
      if (wr_due_d[WrLat]) begin
        queue_rd_ptr <= queue_rd_ptr + QueueW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_d[1].valid) begin
      queue_q[queue_wr_ptr] <= rd_d[1].at;
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic                       wr_valid_q;
  logic       [   GROUPS-1:0] wr_group_en_q;
  logic       [NII_ROW_W-1:0] wr_row_q;
  group_row_t [   GROUPS-1:0] wr_row_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q    <= 1'b0;
      wr_group_en_q <= '0;
    end else begin
      wr_valid_q    <= wr_due_d[WrLat];
      wr_group_en_q <= wr_due_d[WrLat] ? fold_groups(n_log2, wr_access.fold) : '0;
    end
  end

  // lane g * GROUP_SIZE + m takes worker (g - fold_base) * GROUP_SIZE + m
  always_ff @(posedge clk) begin
    if (wr_due_d[WrLat]) begin
      wr_row_q <= wr_access.row;
      for (int g = 0; g < GROUPS; g++) begin
        for (int m = 0; m < GROUP_SIZE; m++) begin
          wr_row_data_q[g][m] <=
              siso_nii_wr_data[((g-fold_base(n_log2, wr_access.fold))&(GROUPS-1))*GROUP_SIZE+m];
        end
      end
    end
  end

  // ===========================================================================
  // Entry RAM, one per lane group
  // ===========================================================================

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    dzg_ram_1r1w #(
        .DEPTH(NII_ROWS),
        .WIDTH(RowW)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_group_en[g]),
        .rd_addr(rd_d[RdLat].at.row),
        .rd_data(rd_row_data[g]),
        .wr_en  (wr_valid_q && wr_group_en_q[g]),
        .wr_addr(wr_row_q),
        .wr_data(wr_row_data_q[g])
    );
  end

endmodule
