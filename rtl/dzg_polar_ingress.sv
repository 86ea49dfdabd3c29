// =============================================================================
// dzg_polar_ingress.sv : polar input stream, descriptors and channel loads
// =============================================================================

module dzg_polar_ingress
  import dzg_polar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hard_rst_n,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,
    input  logic         regs_all_soft_reset,

    output logic                      ingress_chmem_wr_valid,
    output logic                      ingress_chmem_wr_bank,
    output logic                      ingress_chmem_wr_half,
    output logic [       HBEAT_W-1:0] ingress_chmem_wr_beat,
    output logic [BEAT_LLRS*CH_W-1:0] ingress_chmem_wr_data,

    output logic        ingress_construct_desc_valid,
    input  logic        construct_ingress_desc_ready,
    output polar_desc_t ingress_construct_desc,

    output logic             ingress_sched_load_valid,
    output logic             ingress_sched_load_bank,
    output logic [ERR_W-1:0] ingress_sched_load_err,
    input  logic             sched_ingress_bank_free_valid,
    input  logic             sched_ingress_bank_free_bank,

    output logic ingress_regs_hdr_accepted,
    output logic ingress_regs_in_packet
);

  localparam int POS_W = NMAX_LOG;
  localparam int COUNT_W = POS_W - 4;
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam int DESC_COUNT_W = DESC_PTR_W + 1;
  localparam int USERS_W = 4;
  localparam int BLOCK_W = 5;

  // Inverse of the sub-block interleaver pattern P(i)
  localparam logic [BLOCK_W-1:0] PATTERN_INVERSE[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd10,
      5'd12,
      5'd14,
      5'd16,
      5'd18,
      5'd20,
      5'd22,
      5'd9,
      5'd11,
      5'd13,
      5'd15,
      5'd17,
      5'd19,
      5'd21,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd28,
      5'd27,
      5'd29,
      5'd30,
      5'd31
  };

  // ===========================================================================
  // Input handshake and framing
  // ===========================================================================

  logic [             1:0] run_q;
  logic                    in_packet_q;
  logic                    job_good_q;
  logic                    job_bank_q;
  logic                    alloc_bank_q;
  logic [     USERS_W-1:0] bank_users_q    [BANKS];
  logic [DESC_COUNT_W-1:0] desc_reserved_q;
  logic                    hdr_accepted_q;

  logic                    hdr_room;
  logic                    bank_ready;
  logic                    port_ready;
  logic                    beat_take;
  logic                    hdr_take;
  logic                    hdr_good;
  logic                    llr_take;
  logic                    desc_pop;
  logic [       ERR_W-1:0] port_err;

  // Every job that owns a bank and has not been freed counts as a user of it,
  // the loading job included. The loading job writes once it is the only one.
  assign hdr_room   = desc_reserved_q != DESC_COUNT_W'(DESC_DEPTH);
  assign bank_ready = bank_users_q[job_bank_q] < USERS_W'(2);

  always_comb begin
    if (!in_packet_q) port_ready = hdr_room;
    else if (job_good_q) port_ready = bank_ready;
    else port_ready = 1'b1;
  end

  // The soft-reset request closes the port a cycle before the datapath reset
  // lands, so the framing flops never sample the datapath while it clears
  assign s_axis_tready = !regs_all_soft_reset && run_q[1] && port_ready;
  assign beat_take     = s_axis_tvalid && s_axis_tready;
  assign hdr_take      = beat_take && !in_packet_q;
  assign hdr_good      = hdr_take && (port_err == ERR_NONE);

  // A soft reset clears job_good_q, so the rest of a cut packet is dropped
  // like the beats of a rejected job
  assign llr_take      = beat_take && in_packet_q && job_good_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= '0;
      job_good_q   <= 1'b0;
      job_bank_q   <= 1'b0;
      alloc_bank_q <= 1'b0;
    end else begin
      run_q <= {run_q[0], 1'b1};
      if (hdr_take) begin
        job_good_q <= port_err == ERR_NONE;
      end
      if (hdr_good) begin
        job_bank_q   <= alloc_bank_q;
        alloc_bank_q <= !alloc_bank_q;
      end
    end
  end

  // Framing survives a soft reset
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      in_packet_q <= 1'b0;
    end else if (beat_take) begin
      in_packet_q <= !s_axis_tlast;
    end
  end

  // A header taken at the edge where a soft reset lands is still counted,
  // so the pulse to the register unit is kept out of the datapath reset
  always_ff @(posedge clk or negedge hard_rst_n) begin
    if (!hard_rst_n) begin
      hdr_accepted_q <= 1'b0;
    end else begin
      hdr_accepted_q <= hdr_take;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_users
    logic bank_claim;
    logic bank_free;

    assign bank_claim = hdr_good && (alloc_bank_q == 1'(b));
    assign bank_free  = sched_ingress_bank_free_valid && (sched_ingress_bank_free_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_users_q[b] <= '0;
      end else if (bank_claim != bank_free) begin
        bank_users_q[b] <= bank_claim ? bank_users_q[b] + 1'b1 : bank_users_q[b] - 1'b1;
      end
    end
  end

  assign ingress_regs_hdr_accepted = hdr_accepted_q;
  assign ingress_regs_in_packet    = in_packet_q;

  // ===========================================================================
  // Header checks and code parameters
  // ===========================================================================

  logic                    header_valid_e2;
  polar_desc_t             header_desc_e2;
  logic        [POS_W-1:0] header_threshold_e2;

  dzg_polar_ingress_hdr #(
      .POS_W(POS_W)
  ) u_hdr (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_header        (polar_header_t'(s_axis_tdata)),
      .port_take          (hdr_take),
      .port_bank          (alloc_bank_q),
      .port_err           (port_err),
      .header_valid_e2    (header_valid_e2),
      .header_desc_e2     (header_desc_e2),
      .header_threshold_e2(header_threshold_e2)
  );

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  // Good headers and the LLR beats of their jobs. The code parameters are
  // ready when a header leaves E2, in step with its first LLR beat reaching
  // E2.
  logic                      beat_valid_e1;
  logic                      beat_hdr_e1;
  logic                      beat_last_e1;
  logic                      beat_bank_e1;
  logic [BEAT_LLRS*CH_W-1:0] beat_data_e1;
  logic                      beat_valid_e2;
  logic                      beat_hdr_e2;
  logic                      beat_last_e2;
  logic                      beat_bank_e2;
  logic [BEAT_LLRS*CH_W-1:0] beat_data_e2;
  logic [BEAT_LLRS*CH_W-1:0] port_sat;

  always_comb begin
    for (int k = 0; k < BEAT_LLRS; k++) begin
      logic signed [LLR_IN_W-1:0] value;
      value = s_axis_tdata[k*LLR_IN_W+:LLR_IN_W];
      if (value > LLR_IN_W'(CH_MAX)) port_sat[k*CH_W+:CH_W] = CH_W'(CH_MAX);
      else if (value < -LLR_IN_W'(CH_MAX)) port_sat[k*CH_W+:CH_W] = CH_W'(-CH_MAX);
      else port_sat[k*CH_W+:CH_W] = value[CH_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_e1 <= 1'b0;
      beat_valid_e2 <= 1'b0;
    end else begin
      beat_valid_e1 <= hdr_good || llr_take;
      beat_valid_e2 <= beat_valid_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_good || llr_take) begin
      beat_hdr_e1  <= hdr_take;
      beat_last_e1 <= s_axis_tlast;
      beat_bank_e1 <= hdr_take ? alloc_bank_q : job_bank_q;
    end
    if (llr_take) begin
      beat_data_e1 <= port_sat;
    end
    if (beat_valid_e1) begin
      beat_hdr_e2  <= beat_hdr_e1;
      beat_last_e2 <= beat_last_e1;
      beat_bank_e2 <= beat_bank_e1;
    end
    if (beat_valid_e1 && !beat_hdr_e1) begin
      beat_data_e2 <= beat_data_e1;
    end
  end

  // ===========================================================================
  // Job registers
  // ===========================================================================

  logic     [ NLOG_W-1:0] job_shift_q;
  logic     [  POS_W-1:0] job_offset_mask_q;
  logic     [COUNT_W-1:0] job_last_beat_q;
  logic     [COUNT_W-1:0] job_half_mask_q;
  rm_mode_e               job_mode_q;
  logic     [  POS_W-1:0] job_threshold_q;
  logic     [ NLOG_W-1:0] header_shift_e2;

  // Blocks of the interleaver are N / 32 = 2^shift values long
  assign header_shift_e2 = header_desc_e2.n_log - NLOG_W'(N_MIN_LOG);

  always_ff @(posedge clk) begin
    if (header_valid_e2 && (header_desc_e2.err == ERR_NONE)) begin
      job_shift_q       <= header_shift_e2;
      job_offset_mask_q <= (POS_W'(1) << header_shift_e2) - 1'b1;
      job_last_beat_q   <= (COUNT_W'(2) << header_shift_e2) - 1'b1;
      job_half_mask_q   <= COUNT_W'(1) << header_shift_e2;
      job_mode_q        <= header_desc_e2.mode;
      job_threshold_q   <= header_threshold_e2;
    end
  end

  // ===========================================================================
  // Load sequencing
  // ===========================================================================

  logic [COUNT_W-1:0] llr_count_q;
  logic               load_done_q;
  logic               llr_active;
  logic               llr_final;
  logic               hdr_short;
  logic               load_end;
  logic [  ERR_W-1:0] load_err;

  assign hdr_short  = beat_valid_e2 && beat_hdr_e2 && beat_last_e2;
  assign llr_active = beat_valid_e2 && !beat_hdr_e2 && !load_done_q;
  assign llr_final  = llr_count_q == job_last_beat_q;
  assign load_end   = hdr_short || (llr_active && (llr_final || beat_last_e2));

  always_comb begin
    if (hdr_short || !llr_final) load_err = ERR_SHORT;
    else if (beat_last_e2) load_err = ERR_NONE;
    else load_err = ERR_LONG;
  end

  // A LONG job stops loading at its expected last beat; its remaining beats
  // still pass E2 and are dropped here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_count_q <= '0;
      load_done_q <= 1'b0;
    end else begin
      if (beat_valid_e2 && beat_hdr_e2) begin
        llr_count_q <= '0;
        load_done_q <= 1'b0;
      end else if (llr_active) begin
        llr_count_q <= llr_count_q + 1'b1;
        load_done_q <= load_end;
      end
    end
  end

  // ===========================================================================
  // Forcing of unsent positions
  // ===========================================================================

  // LLR m sits at interleaved position J^-1(m) = Pinv(m / B) B + m mod B,
  // with B = 2^shift
  logic [     BEAT_LLRS-1:0] lane_below;
  logic [BEAT_LLRS*CH_W-1:0] llr_forced;

  always_comb begin
    for (int k = 0; k < BEAT_LLRS; k++) begin
      logic [  POS_W-1:0] position;
      logic [BLOCK_W-1:0] block;
      logic [  POS_W-1:0] interleaved;
      position = {llr_count_q, 4'(k)};
      block = BLOCK_W'(position >> job_shift_q);
      interleaved   = (POS_W'(PATTERN_INVERSE[block]) << job_shift_q)
                    | (position & job_offset_mask_q);
      lane_below[k] = interleaved < job_threshold_q;
    end
  end

  always_comb begin
    llr_forced = beat_data_e2;
    for (int k = 0; k < BEAT_LLRS; k++) begin
      if ((job_mode_q == RM_PUNCT) && lane_below[k]) begin
        llr_forced[k*CH_W+:CH_W] = '0;
      end else if ((job_mode_q == RM_SHORTEN) && !lane_below[k]) begin
        llr_forced[k*CH_W+:CH_W] = CH_W'(CH_MAX);
      end
    end
  end

  // ===========================================================================
  // Channel writes and load reports
  // ===========================================================================

  logic                      wr_valid_e3;
  logic                      wr_bank_e3;
  logic                      wr_half_e3;
  logic [       HBEAT_W-1:0] wr_beat_e3;
  logic [BEAT_LLRS*CH_W-1:0] wr_data_e3;
  logic                      load_valid_e3;
  logic                      load_bank_e3;
  logic [         ERR_W-1:0] load_err_e3;
  logic [       HBEAT_W-1:0] llr_hbeat;

  // Half 1 starts at beat N / 32
  assign llr_hbeat = HBEAT_W'(llr_count_q) & HBEAT_W'(job_offset_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_e3   <= 1'b0;
      load_valid_e3 <= 1'b0;
    end else begin
      wr_valid_e3   <= llr_active;
      load_valid_e3 <= load_end;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_active) begin
      wr_bank_e3 <= beat_bank_e2;
      wr_half_e3 <= (llr_count_q & job_half_mask_q) != '0;
      wr_beat_e3 <= llr_hbeat;
      wr_data_e3 <= llr_forced;
    end
    if (load_end) begin
      load_bank_e3 <= beat_bank_e2;
      load_err_e3  <= load_err;
    end
  end

  assign ingress_chmem_wr_valid   = wr_valid_e3;
  assign ingress_chmem_wr_bank    = wr_bank_e3;
  assign ingress_chmem_wr_half    = wr_half_e3;
  assign ingress_chmem_wr_beat    = wr_beat_e3;
  assign ingress_chmem_wr_data    = wr_data_e3;
  assign ingress_sched_load_valid = load_valid_e3;
  assign ingress_sched_load_bank  = load_bank_e3;
  assign ingress_sched_load_err   = load_err_e3;

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  // Entries are claimed when the header is taken and written two cycles
  // later, so a claim never finds the queue full.
  polar_desc_t                    desc_q        [DESC_DEPTH];
  logic        [  DESC_PTR_W-1:0] desc_wr_ptr_q;
  logic        [  DESC_PTR_W-1:0] desc_rd_ptr_q;
  logic        [DESC_COUNT_W-1:0] desc_count_q;

  assign ingress_construct_desc_valid = desc_count_q != '0;
  assign ingress_construct_desc = desc_q[desc_rd_ptr_q];
  assign desc_pop = ingress_construct_desc_valid && construct_ingress_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr_q   <= '0;
      desc_rd_ptr_q   <= '0;
      desc_count_q    <= '0;
      desc_reserved_q <= '0;
    end else begin
      if (header_valid_e2) desc_wr_ptr_q <= desc_wr_ptr_q + 1'b1;
      if (desc_pop) desc_rd_ptr_q <= desc_rd_ptr_q + 1'b1;
      desc_count_q    <= desc_count_q + DESC_COUNT_W'(header_valid_e2) - DESC_COUNT_W'(desc_pop);
      desc_reserved_q <= desc_reserved_q + DESC_COUNT_W'(hdr_take) - DESC_COUNT_W'(desc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (header_valid_e2) begin
      desc_q[desc_wr_ptr_q] <= header_desc_e2;
    end
  end

endmodule
