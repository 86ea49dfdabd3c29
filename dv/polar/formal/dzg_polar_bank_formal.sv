// =============================================================================
// dzg_polar_bank_formal.sv : ingress channel bank ownership proofs
// =============================================================================

module dzg_polar_bank_formal
  import dzg_polar_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         free_tvalid,
    input logic [127:0] free_tdata,
    input logic         free_tlast,
    input logic         free_desc_ready,
    input logic         free_release
);

  localparam int Loads = 8;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                      tready;
  logic                      desc_ready;
  logic                      wr_valid;
  logic                      wr_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      wr_half;
  logic [       HBEAT_W-1:0] wr_beat;
  logic [BEAT_LLRS*CH_W-1:0] wr_data;
  logic                      desc_valid;
  polar_desc_t               desc;
  logic                      hdr_accepted;
  logic                      in_packet;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      load_valid;
  logic                      load_bank;
  logic [         ERR_W-1:0] load_err;
  logic                      bank_free_valid;
  logic                      bank_free_bank;

  dzg_polar_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .hard_rst_n                   (rst_n),
      .regs_all_soft_reset          (1'b0),
      .s_axis_tvalid                (free_tvalid),
      .s_axis_tready                (tready),
      .s_axis_tdata                 (free_tdata),
      .s_axis_tlast                 (free_tlast),
      .ingress_chmem_wr_valid       (wr_valid),
      .ingress_chmem_wr_bank        (wr_bank),
      .ingress_chmem_wr_half        (wr_half),
      .ingress_chmem_wr_beat        (wr_beat),
      .ingress_chmem_wr_data        (wr_data),
      .ingress_construct_desc_valid (desc_valid),
      .construct_ingress_desc_ready (desc_ready),
      .ingress_construct_desc       (desc),
      .ingress_sched_load_valid     (load_valid),
      .ingress_sched_load_bank      (load_bank),
      .ingress_sched_load_err       (load_err),
      .sched_ingress_bank_free_valid(bank_free_valid),
      .sched_ingress_bank_free_bank (bank_free_bank),
      .ingress_regs_hdr_accepted    (hdr_accepted),
      .ingress_regs_in_packet       (in_packet)
  );

  // ===========================================================================
  // Abstract sched
  // ===========================================================================

  // Loaded jobs hold their bank until sched frees it, oldest first, at any
  // cycle after the load report. Construct takes a descriptor only while
  // fewer than three loaded jobs wait, as its three maps allow.
  logic [Loads-1:0]  held_bank_q;
  logic [2:0]        held_rd_q;
  logic [2:0]        held_wr_q;
  logic [3:0]        held_count_q;

  assign desc_ready      = free_desc_ready && (held_count_q < 4'd3);
  assign bank_free_valid = free_release && (held_count_q != '0);
  assign bank_free_bank  = held_bank_q[held_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_bank_q  <= '0;
      held_rd_q    <= '0;
      held_wr_q    <= '0;
      held_count_q <= '0;
    end else begin
      if (load_valid) begin
        held_bank_q[held_wr_q] <= load_bank;
        held_wr_q              <= held_wr_q + 1'b1;
      end
      if (bank_free_valid) held_rd_q <= held_rd_q + 1'b1;
      held_count_q <= held_count_q + 4'(load_valid) - 4'(bank_free_valid);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Good jobs load their banks in turn. Every write of a job goes to the bank
  // its load report names, and no loaded job still holds that bank.
  logic       load_turn_q;
  logic       writing_q;
  logic       writing_bank_q;
  logic       owner_free;
  logic       write_ok;
  logic       load_ok;
  logic       held_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_turn_q    <= 1'b0;
      writing_q      <= 1'b0;
      writing_bank_q <= 1'b0;
    end else begin
      if (load_valid) load_turn_q <= !load_turn_q;
      if (load_valid) writing_q <= 1'b0;
      else if (wr_valid) writing_q <= 1'b1;
      if (wr_valid) writing_bank_q <= wr_bank;
    end
  end

  always_comb begin
    owner_free = 1'b1;
    for (int i = 0; i < Loads; i++) begin
      if ((i < 32'(held_count_q)) && (held_bank_q[held_rd_q + 3'(i)] == wr_bank)) owner_free = 1'b0;
    end
    write_ok = owner_free && (wr_bank == load_turn_q) && (!writing_q || (wr_bank == writing_bank_q));
    load_ok  = (load_bank == load_turn_q) && (!writing_q || (load_bank == writing_bank_q));
    // a job cut short at its header reports without waiting for its bank
    held_ok  = held_count_q <= 4'd7;
  end

  // ===========================================================================
  // Helpers for the induction
  // ===========================================================================

  // Good jobs whose load is not reported yet, up to three when two jobs end
  // at their headers. They take alternate banks, the newest the one before
  // the allocation turn.
  logic [1:0] unreported_q;
  logic       helpers_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreported_q <= '0;
    end else begin
      unreported_q <= unreported_q + 2'(u_ingress.hdr_good) - 2'(load_valid);
    end
  end

  always_comb begin
    int users_0;
    int users_1;
    logic bank;
    users_0 = 0;
    users_1 = 0;
    for (int i = 0; i < Loads; i++) begin
      bank = held_bank_q[held_rd_q + 3'(i)];
      if ((i < 32'(held_count_q)) && !bank) users_0++;
      if ((i < 32'(held_count_q)) && bank) users_1++;
    end
    for (int k = 1; k <= 3; k++) begin
      bank = u_ingress.alloc_bank_q ^ 1'(k);
      if ((k <= 32'(unreported_q)) && !bank) users_0++;
      if ((k <= 32'(unreported_q)) && bank) users_1++;
    end
    helpers_ok = (load_turn_q == (u_ingress.alloc_bank_q ^ unreported_q[0]))
                 && (32'(u_ingress.bank_users_q[0]) == users_0)
                 && (32'(u_ingress.bank_users_q[1]) == users_1)
                 && ((unreported_q == '0) || (u_ingress.job_bank_q == !u_ingress.alloc_bank_q))
                 && (!writing_q || (writing_bank_q == load_turn_q))
                 && (!(u_ingress.beat_valid_e1 && !u_ingress.beat_hdr_e1)
                     || (u_ingress.beat_bank_e1 == u_ingress.job_bank_q))
                 && (!(u_ingress.beat_valid_e2 && !u_ingress.beat_hdr_e2)
                     || (u_ingress.beat_bank_e2 == (u_ingress.job_bank_q
                                                    ^ (u_ingress.beat_valid_e1 && u_ingress.beat_hdr_e1))))
                 && (!(u_ingress.beat_valid_e1 && u_ingress.beat_hdr_e1)
                     || (u_ingress.beat_bank_e1 == u_ingress.job_bank_q))
                 && (!(u_ingress.beat_valid_e2 && u_ingress.beat_hdr_e2)
                     || (u_ingress.beat_bank_e2 == (u_ingress.job_bank_q
                                                    ^ (u_ingress.beat_valid_e1 && u_ingress.beat_hdr_e1))));
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
  end

  always_comb begin
    if (rst_n) begin
      f_write_owner : assert (!wr_valid || write_ok);
      f_load_bank : assert (!load_valid || load_ok);
      f_held : assert (held_ok);
      f_inv_helpers : assert (helpers_ok);
    end
  end

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int loads = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) if (rst_n && load_valid) loads <= loads + 1;

  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> write_ok)
  else sva_fail("a_write_owner");
  a_load_bank :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_ok)
  else sva_fail("a_load_bank");
  a_inv_helpers :
  assert property (@(posedge clk) disable iff (!rst_n) helpers_ok)
  else sva_fail("a_inv_helpers");
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok)
  else sva_fail("a_held");

`endif

endmodule
