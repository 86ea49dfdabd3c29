// =============================================================================
// dzg_polar_order_formal.sv : job order proofs around sched and egress
// =============================================================================

module dzg_polar_order_formal
  import dzg_polar_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    // head of the construct queue, tag set by the harness
    input logic              free_job_valid,
    input polar_desc_t       free_job,
    // map answers, free at every lookup
    input leaf_type_e        free_leaf_type,
    input logic              free_rate0,
    // ingress load reports
    input logic              free_load_valid,
    input logic [ERR_W-1:0]  free_load_err,
    // list results
    input logic [SLOT_W-1:0] free_result_slot,
    input logic [TB_ROW_W-1:0] free_row_data,
    // output stream
    input logic              free_tready
);

  localparam int SeqW     = 4;
  localparam int SeqDepth = 1 << SeqW;
  localparam int Flight   = 12;

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  polar_desc_t          job;
  logic                 job_ready;
  logic                 map_free_valid;
  logic [  MAP_W-1:0]   map_free_index;
  logic [  MAP_W-1:0]   map_index;
  logic [ LEAF_W-1:0]   map_leaf;
  logic [STAGE_W-1:0]   node_stage;
  logic [ LEAF_W-1:0]   node_index;
  logic                 bank_free_valid;
  logic                 bank_free_bank;
  logic                 token_valid;
  logic                 token_ready;
  polar_token_t         token;
  logic                 tbuf_free_valid;
  logic [ TBUF_W-1:0]   tbuf_free_index;
  logic                 op_valid;
  polar_op_t            op;
  polar_ctx_t           ctx;
  logic                 job_start;
  logic                 job_end;
  logic                 rd_bank;
  logic [  ROW_W-1:0]   rd_row;
  logic                 busy;

  logic                 tb_wr_valid;
  logic [ TBUF_W-1:0]   tb_wr_buf;
  logic [    K_W-1:0]   tb_wr_row;
  logic                 result_valid;
  logic [ TBUF_W-1:0]   result_buf;
  polar_result_t        result;

  logic                 m_axis_tvalid;
  logic [       63:0]   m_axis_tdata;
  logic                 m_axis_tlast;
  logic                 m_axis_tuser;
  logic                 status_valid;
  polar_status_t        status_reg;
  logic                 out_packet;

  dzg_polar_sched u_sched (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .construct_sched_job_valid     (free_job_valid),
      .sched_construct_job_ready     (job_ready),
      .construct_sched_job           (job),
      .sched_construct_map_free_valid(map_free_valid),
      .sched_construct_map_free_index(map_free_index),
      .sched_construct_map_index     (map_index),
      .sched_construct_leaf          (map_leaf),
      .construct_sched_leaf_type     (free_leaf_type),
      .sched_construct_node_stage    (node_stage),
      .sched_construct_node_index    (node_index),
      .construct_sched_node_rate0    (free_rate0),
      .ingress_sched_load_valid      (free_load_valid),
      .ingress_sched_load_bank       (1'b0),
      .ingress_sched_load_err        (free_load_err),
      .sched_ingress_bank_free_valid (bank_free_valid),
      .sched_ingress_bank_free_bank  (bank_free_bank),
      .sched_egress_token_valid      (token_valid),
      .egress_sched_token_ready      (token_ready),
      .sched_egress_token            (token),
      .egress_sched_tbuf_free_valid  (tbuf_free_valid),
      .egress_sched_tbuf_free_index  (tbuf_free_index),
      .sched_core_op_valid           (op_valid),
      .sched_core_op                 (op),
      .sched_core_ctx                (ctx),
      .sched_list_job_start          (job_start),
      .sched_list_job_end            (job_end),
      .sched_chmem_rd_bank           (rd_bank),
      .sched_chmem_rd_row            (rd_row),
      .sched_regs_busy               (busy)
  );

  dzg_polar_egress u_egress (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .hard_rst_n                  (rst_n),
      .regs_all_soft_reset         (1'b0),
      .sched_egress_token_valid    (token_valid),
      .egress_sched_token_ready    (token_ready),
      .sched_egress_token          (token),
      .egress_sched_tbuf_free_valid(tbuf_free_valid),
      .egress_sched_tbuf_free_index(tbuf_free_index),
      .list_egress_tb_wr_valid     (tb_wr_valid),
      .list_egress_tb_wr_buf       (tb_wr_buf),
      .list_egress_tb_wr_row       (tb_wr_row),
      .list_egress_tb_wr_data      (free_row_data),
      .list_egress_result_valid    (result_valid),
      .list_egress_result_buf      (result_buf),
      .list_egress_result          (result),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (free_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .m_axis_tuser                (m_axis_tuser),
      .egress_regs_status_valid    (status_valid),
      .egress_regs_status          (status_reg),
      .egress_regs_out_packet      (out_packet)
  );

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  // Every job's tag is its sequence number, so a lost, repeated or swapped job
  // shows in the tag of the next status beat. Egress copies tags and never
  // looks at them, so four bits stand for all sixteen.
  logic     head_take;
  logic     head_good;
  logic     start_now;
  logic [SeqW-1:0] take_seq_q;
  logic [SeqW-1:0] out_seq_q;
  logic [SeqW:0]   flight_q;

  assign head_take = free_job_valid && job_ready;
  assign head_good = head_take && (free_job.err == ERR_NONE);
  assign start_now = u_sched.job_start;

  always_comb begin
    job     = free_job;
    job.tag = TAG_W'(take_seq_q);
  end

  // ===========================================================================
  // Abstract ingress
  // ===========================================================================

  // Good jobs take banks and maps round robin. At most two banks are loaded
  // and not freed, and the reports come in job order.
  polar_desc_t               held_job_q;
  logic                      held_valid_q;
  logic                      bank_next_q;
  logic       [ MAP_W-1:0]   map_next_q;
  logic       [       3:0]   banks_held_q;
  logic                      job_ok;
  logic                      load_ok;

  // load reports not yet matched with a good job, as sched queues them
  logic       [7:0][ERR_W-1:0] load_err_q;
  logic       [       2:0]   load_wr_q;
  logic       [       2:0]   load_rd_q;
  logic       [       3:0]   loads_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_job_q   <= '0;
      bank_next_q  <= 1'b0;
      map_next_q   <= '0;
      banks_held_q <= '0;
      load_err_q   <= '0;
      load_wr_q    <= '0;
      load_rd_q    <= '0;
      loads_ahead_q <= '0;
    end else begin
      held_valid_q <= free_job_valid && !job_ready;
      held_job_q   <= free_job;
      if (head_good) begin
        bank_next_q <= !bank_next_q;
        map_next_q  <= (map_next_q == MAP_W'(MAPS - 1)) ? '0 : map_next_q + 1'b1;
        load_rd_q   <= load_rd_q + 1'b1;
      end
      if (free_load_valid) begin
        load_err_q[load_wr_q] <= free_load_err;
        load_wr_q             <= load_wr_q + 1'b1;
      end
      banks_held_q  <= banks_held_q + 4'(free_load_valid) - 4'(bank_free_valid);
      loads_ahead_q <= loads_ahead_q + 4'(free_load_valid) - 4'(head_good);
    end
  end

  always_comb begin
    job_ok = !free_job_valid || (free_job.err inside {ERR_A, ERR_E, ERR_LIST, ERR_RESERVED});
    if (free_job_valid && (free_job.err == ERR_NONE)) begin
      job_ok = (32'(free_job.n_log) == NMAX_LOG) && (free_job.a != '0)
               && (K_W'(free_job.a) <= free_job.k) && (32'(free_job.k) <= N_MAX)
               && ((1 << free_job.list_log) <= L_MAX)
               && (free_job.bank == bank_next_q) && (free_job.map == map_next_q);
    end
    if (held_valid_q) job_ok = job_ok && free_job_valid && (free_job == held_job_q);
    // A job cut short at its header reports its load without waiting for
    // its bank. Every reported job holds a descriptor entry or a map until
    // sched takes it.
    load_ok = !free_load_valid || (((banks_held_q < 4'd2) || (free_load_err == ERR_SHORT))
                                   && (loads_ahead_q < 4'(DESC_DEPTH + MAPS))
                                   && (free_load_err inside {ERR_NONE, ERR_SHORT, ERR_LONG}));
  end

  // ===========================================================================
  // Abstract list
  // ===========================================================================

  // One traceback row per information leaf at X + 2 into the job's buffer,
  // and the result two cycles after the job end. The result of a job carries
  // its sequence number as metric, rank and CRC flag.
  logic [1:0]       info_q;
  logic [K_W-1:0]   row_q;
  logic [TBUF_W-1:0] list_tbuf_q;
  logic [SeqW-1:0]   list_seq_q;
  logic [SeqW-1:0]   start_seq_q;
  logic [1:0]        end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q      <= '0;
      row_q       <= '0;
      list_tbuf_q <= '0;
      list_seq_q  <= '0;
      start_seq_q <= '0;
      end_q       <= '0;
    end else begin
      info_q <= {info_q[0], op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_INFO)};
      if (start_now) start_seq_q <= take_seq_q;
      if (job_start) begin
        row_q       <= '0;
        list_tbuf_q <= ctx.tbuf;
        list_seq_q  <= start_seq_q;
      end else if (info_q[1]) begin
        row_q <= row_q + 1'b1;
      end
      end_q <= {end_q[0], job_end};
    end
  end

  // the two stages of a result each keep their own job
  logic [1:0][TBUF_W-1:0] end_tbuf_q;
  logic [1:0][SeqW-1:0]   end_seq_q;

  always_ff @(posedge clk) begin
    end_tbuf_q <= {end_tbuf_q[0], list_tbuf_q};
    end_seq_q  <= {end_seq_q[0], list_seq_q};
  end

  assign tb_wr_valid = info_q[1] && (32'(row_q) < N_MAX);
  assign tb_wr_buf   = list_tbuf_q;
  assign tb_wr_row   = row_q;

  assign result_valid    = end_q[1];
  assign result_buf      = end_tbuf_q[1];
  assign result.slot     = free_result_slot;
  assign result.crc_pass = ^end_seq_q[1];
  assign result.metric   = PM_W'(end_seq_q[1]);
  assign result.rank     = SLOT_W'(end_seq_q[1]);

  // ===========================================================================
  // Expected jobs
  // ===========================================================================

  logic [SeqDepth-1:0][ERR_W-1:0]  exp_err_q;
  logic [SeqDepth-1:0][LLOG_W-1:0] exp_list_q;
  logic [ERR_W-1:0]                take_err;

  always_comb begin
    if (free_job.err != ERR_NONE) take_err = free_job.err;
    else take_err = load_err_q[load_rd_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_err_q  <= '0;
      exp_list_q <= '0;
    end else if (head_take) begin
      exp_err_q[take_seq_q]  <= take_err;
      exp_list_q[take_seq_q] <= free_job.list_log;
    end
  end

  // ===========================================================================
  // Output stream
  // ===========================================================================

  polar_status_t status;
  logic          beat_accept;
  logic          status_accept;
  logic          payload_accept;
  logic          held_q;
  logic [65:0]   held_beat_q;
  logic [1:0]    payload_seen_q;
  logic          out_decoded;

  assign status         = polar_status_t'(m_axis_tdata);
  assign beat_accept    = m_axis_tvalid && free_tready;
  assign status_accept  = beat_accept && m_axis_tuser;
  assign payload_accept = beat_accept && !m_axis_tuser;
  assign out_decoded    = exp_err_q[out_seq_q] == ERR_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seq_q     <= '0;
      out_seq_q      <= '0;
      flight_q       <= '0;
      held_q         <= 1'b0;
      held_beat_q    <= '0;
      payload_seen_q <= '0;
    end else begin
      if (head_take) take_seq_q <= take_seq_q + 1'b1;
      if (status_accept) out_seq_q <= out_seq_q + 1'b1;
      flight_q    <= flight_q + (SeqW + 1)'(head_take) - (SeqW + 1)'(status_accept);
      held_q      <= m_axis_tvalid && !free_tready;
      held_beat_q <= {m_axis_tdata, m_axis_tlast, m_axis_tuser};
      if (status_accept) payload_seen_q <= '0;
      else if (payload_accept) payload_seen_q <= payload_seen_q + 1'b1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic status_tag_ok;
  logic status_err_ok;
  logic status_fields_ok;
  logic status_record_ok;
  logic status_beats_ok;
  logic payload_ok;
  logic hold_ok;
  logic last_user_ok;
  logic flight_ok;
  logic row_buffer_ok;
  logic result_buffer_ok;

  always_comb begin
    status_tag_ok = status.tag == TAG_W'(out_seq_q);
    status_err_ok = (status.err == exp_err_q[out_seq_q]) && !status.aborted;
    if (out_decoded) begin
      status_fields_ok = (status.list == 4'(1 << exp_list_q[out_seq_q]));
      status_record_ok = (status.metric == 24'(out_seq_q)) && (status.rank == 3'(SLOT_W'(out_seq_q)))
                         && (status.crc_pass == ^out_seq_q);
    end else begin
      status_fields_ok = (status.list == '0);
      status_record_ok = (status.metric == '0) && (status.rank == '0) && !status.crc_pass;
    end
    status_fields_ok = status_fields_ok && (status.reserved_hi == '0) && !status.reserved_mid
                       && (status.reserved_lo == '0);
    // A is at most N_MAX, so a decoded job has one payload beat
    status_beats_ok = payload_seen_q == (out_decoded ? 2'd1 : 2'd0);
    payload_ok      = out_decoded && (payload_seen_q == '0) && (flight_q != '0);
    hold_ok         = !held_q || (m_axis_tvalid
                                  && ({m_axis_tdata, m_axis_tlast, m_axis_tuser} == held_beat_q));
    last_user_ok    = !m_axis_tvalid || (m_axis_tlast == m_axis_tuser);
    flight_ok       = 32'(flight_q) <= Flight;
    // A buffer takes rows and its record only while egress does not hold it.
    // The traceback holds a buffer from its start until the free pulse.
    row_buffer_ok    = !tb_wr_valid
                       || (!u_egress.u_tbufs.record_valid_q[tb_wr_buf]
                           && !(((u_egress.u_trace.state_q == 2'd1) || (u_egress.u_trace.state_q == 2'd2)
                                 || u_egress.u_trace.free_valid_q)
                                && (u_egress.u_trace.job_tbuf_q == tb_wr_buf)));
    result_buffer_ok = !result_valid || !u_egress.u_tbufs.record_valid_q[result_buf];
  end


  // ===========================================================================
  // Job chain, for the induction
  // ===========================================================================

  // Walking from the output register back to the token register of sched,
  // every place that holds a job holds the next one in sequence, with the
  // error code and list size it was taken with, and the walk ends at the
  // next sequence number to take.
  localparam int JobPtrW = $clog2(JOBQ_DEPTH);

  function automatic logic token_ok(input polar_token_t token, input logic [SeqW-1:0] seq,
                                    input logic [SeqDepth-1:0][ERR_W-1:0] errs,
                                    input logic [SeqDepth-1:0][LLOG_W-1:0] lists);
    logic ok;
    ok = (token.tag == TAG_W'(seq)) && (token.err == errs[seq]);
    if (token.err == ERR_NONE) begin
      ok = ok && (token.list_log == lists[seq]) && (token.a != '0) && (K_W'(token.a) <= token.k)
           && (32'(token.k) <= N_MAX) && (32'(token.tbuf) < TBUFS);
    end else begin
      ok = ok && (token.err inside {ERR_A, ERR_E, ERR_LIST, ERR_RESERVED, ERR_SHORT, ERR_LONG});
    end
    return ok;
  endfunction

  function automatic logic job_fields_ok(input polar_egress_job_t job, input logic [SeqW-1:0] seq,
                                         input logic [SeqDepth-1:0][ERR_W-1:0] errs,
                                         input logic [SeqDepth-1:0][LLOG_W-1:0] lists);
    logic ok;
    ok = (job.tag == TAG_W'(seq)) && (job.err == errs[seq]);
    if (job.err == ERR_NONE) begin
      ok = ok && (job.list_log == lists[seq]) && (job.a != '0) && (32'(job.a) <= N_MAX)
           && (job.metric == PM_W'(seq)) && (job.rank == SLOT_W'(seq)) && (job.crc_pass == ^seq);
    end else begin
      ok = ok && (job.err inside {ERR_A, ERR_E, ERR_LIST, ERR_RESERVED, ERR_SHORT, ERR_LONG});
    end
    return ok;
  endfunction

  logic            chain_ok;
  logic [SeqW-1:0] chain_seq;
  logic [SeqW-1:0] seq_span;
  logic            pk_status;
  logic            pk_payload;
  logic            send_busy;
  logic [1:0]      send_state;

  always_comb begin
    pk_status  = u_egress.u_packer.tvalid_q && u_egress.u_packer.tuser_q;
    pk_payload = u_egress.u_packer.tvalid_q && !u_egress.u_packer.tuser_q;
    send_state = u_egress.u_send.state_q;
    send_busy  = send_state != 2'd0;
    chain_ok   = (send_state != 2'd3) && !u_egress.u_packer.close_pending_q
                 && (u_egress.u_packer.tlast_q == u_egress.u_packer.tuser_q)
                 && (!u_egress.u_packer.tvalid_q || u_egress.u_packer.packet_q);
    chain_seq  = out_seq_q;

    // output register
    if (pk_status) begin
      chain_ok  = chain_ok && status_tag_ok && status_err_ok && status_fields_ok && status_record_ok
                  && (payload_seen_q == (out_decoded ? 2'd1 : 2'd0));
      chain_seq = chain_seq + 1'b1;
    end
    if (pk_payload) begin
      chain_ok = chain_ok && out_decoded && (payload_seen_q == '0) && (send_state == 2'd2)
                 && (u_egress.u_send.job_q.tag == TAG_W'(out_seq_q));
    end
    if (!pk_status && !pk_payload && !send_busy) chain_ok = chain_ok && (payload_seen_q == '0);

    // job being sent
    if (send_busy) begin
      chain_ok = chain_ok && job_fields_ok(u_egress.u_send.job_q, chain_seq, exp_err_q, exp_list_q)
                 && ((u_egress.u_send.job_q.err != ERR_NONE) || (u_egress.u_send.beat_end_q == '0))
                 && ((send_state != 2'd1) || (u_egress.u_send.beat_q == '0));
      if (send_state == 2'd1) begin
        chain_ok = chain_ok && (u_egress.u_send.job_q.err == ERR_NONE) && !pk_payload
                   && (pk_status || (payload_seen_q == '0));
      end else if (u_egress.u_send.job_q.err == ERR_NONE) begin
        chain_ok = chain_ok && !pk_status && (pk_payload || (payload_seen_q == 2'd1));
      end else begin
        chain_ok = chain_ok && !pk_payload && (pk_status || (payload_seen_q == '0));
      end
      chain_seq = chain_seq + 1'b1;
    end

    // send queue
    chain_ok = chain_ok && (32'(u_egress.u_send.queue_count_q) <= JOBQ_DEPTH)
               && (u_egress.u_send.queue_wr_ptr_q - u_egress.u_send.queue_rd_ptr_q
                   == JobPtrW'(u_egress.u_send.queue_count_q));
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      if (i < 32'(u_egress.u_send.queue_count_q)) begin
        chain_ok = chain_ok && job_fields_ok(
            u_egress.u_send.queue_q[JobPtrW'(u_egress.u_send.queue_rd_ptr_q + JobPtrW'(i))],
            chain_seq, exp_err_q, exp_list_q);
        chain_seq = chain_seq + 1'b1;
      end
    end

    // traceback
    if (u_egress.u_trace.state_q != 2'd0) begin
      chain_ok = chain_ok && job_fields_ok(u_egress.u_trace.job_q, chain_seq, exp_err_q, exp_list_q)
                 && (u_egress.u_trace.job_q.err == ERR_NONE);
      chain_seq = chain_seq + 1'b1;
    end

    // egress job queue
    chain_ok = chain_ok && (32'(u_egress.jobq_count_q) <= JOBQ_DEPTH)
               && (u_egress.jobq_wr_ptr_q - u_egress.jobq_rd_ptr_q == JobPtrW'(u_egress.jobq_count_q))
               && (u_egress.datapath_alive_q || ((u_egress.jobq_count_q == '0)
                                                  && !u_egress.u_packer.packet_q));
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      if (i < 32'(u_egress.jobq_count_q)) begin
        chain_ok = chain_ok && token_ok(
            u_egress.jobq_q[JobPtrW'(u_egress.jobq_rd_ptr_q + JobPtrW'(i))], chain_seq, exp_err_q,
            exp_list_q);
        chain_seq = chain_seq + 1'b1;
      end
    end

    // token register of sched
    if (u_sched.token_valid_q) begin
      chain_ok  = chain_ok && token_ok(u_sched.token_q, chain_seq, exp_err_q, exp_list_q);
      chain_seq = chain_seq + 1'b1;
    end

    seq_span = take_seq_q - out_seq_q;
    chain_ok = chain_ok && (chain_seq == take_seq_q) && (flight_q == {1'b0, seq_span})
               && (32'(flight_q) <= Flight);
  end

  // sched pairs load reports with good jobs as the harness does
  logic loads_ok;

  always_comb begin
    loads_ok = (32'(u_sched.tbuf_next_q) < TBUFS) && (u_sched.load_rd_q == load_rd_q)
               && (u_sched.load_wr_q == load_wr_q) && (loads_ahead_q == 4'(u_sched.load_count_q))
               && (loads_ahead_q <= 4'(DESC_DEPTH + MAPS))
               && (32'(banks_held_q) == 32'(u_sched.load_count_q) + 32'(u_sched.walk_state_q != 2'd0)
                                        + 32'(u_sched.free_pending_q) + 32'(u_sched.bank_free_valid_q))
               && (3'(u_sched.load_wr_q - u_sched.load_rd_q) == u_sched.load_count_q);
    for (int i = 0; i < 8; i++) begin
      if (i < 32'(u_sched.load_count_q)) begin
        loads_ok = loads_ok
                   && (u_sched.load_err_q[u_sched.load_rd_q + 3'(i)] == load_err_q[load_rd_q + 3'(i)])
                   && (load_err_q[load_rd_q + 3'(i)] inside {ERR_NONE, ERR_SHORT, ERR_LONG});
      end
    end
  end

  // ===========================================================================
  // Traceback buffers, for the induction
  // ===========================================================================

  // The decoded jobs that hold a traceback buffer, oldest first: the one in
  // the traceback until its buffer is freed, then those in the egress job
  // queue and the token register. They hold consecutive buffers.
  function automatic logic record_of(input polar_result_t record, input logic [SeqW-1:0] seq);
    return (record.metric == PM_W'(seq)) && (record.rank == SLOT_W'(seq)) && (record.crc_pass == ^seq);
  endfunction

  function automatic logic [TBUF_W-1:0] tbuf_after(input logic [TBUF_W-1:0] tbuf);
    return (tbuf == TBUF_W'(TBUFS - 1)) ? '0 : tbuf + 1'b1;
  endfunction

  logic [3:0][TBUF_W-1:0] hold_tbuf;
  logic [3:0][SeqW-1:0]   hold_seq;
  logic [2:0]             hold_count;
  logic [TBUFS-1:0]       hold_mask;
  logic [TBUFS-1:0][SeqW-1:0] owner_seq;
  logic                   trace_hold;
  logic                   list_active;
  logic [2:0]             list_index;
  logic                   tbufs_ok;

  always_comb begin
    polar_token_t entry;
    hold_tbuf  = '0;
    hold_seq   = '0;
    hold_count = '0;
    trace_hold = (u_egress.u_trace.state_q == 2'd1) || (u_egress.u_trace.state_q == 2'd2)
                 || u_egress.u_trace.free_valid_q;
    if (trace_hold) begin
      hold_tbuf[0] = u_egress.u_trace.job_tbuf_q;
      hold_seq[0]  = SeqW'(u_egress.u_trace.job_q.tag);
      hold_count   = 3'd1;
    end
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      entry = u_egress.jobq_q[JobPtrW'(u_egress.jobq_rd_ptr_q + JobPtrW'(i))];
      if ((i < 32'(u_egress.jobq_count_q)) && (entry.err == ERR_NONE)) begin
        if (hold_count < 3'd4) begin
          hold_tbuf[hold_count[1:0]] = entry.tbuf;
          hold_seq[hold_count[1:0]]  = SeqW'(entry.tag);
        end
        hold_count = hold_count + 1'b1;
      end
    end
    if (u_sched.token_valid_q && (u_sched.token_q.err == ERR_NONE)) begin
      if (hold_count < 3'd4) begin
        hold_tbuf[hold_count[1:0]] = u_sched.token_q.tbuf;
        hold_seq[hold_count[1:0]]  = SeqW'(u_sched.token_q.tag);
      end
      hold_count = hold_count + 1'b1;
    end

    tbufs_ok  = (32'(hold_count) <= TBUFS);
    hold_mask = '0;
    owner_seq = '0;
    for (int i = 0; i < TBUFS; i++) begin
      if (i < 32'(hold_count)) begin
        tbufs_ok = tbufs_ok && (32'(hold_tbuf[i]) < TBUFS);
        if (i + 1 < 32'(hold_count)) tbufs_ok = tbufs_ok && (hold_tbuf[i+1] == tbuf_after(hold_tbuf[i]));
        else tbufs_ok = tbufs_ok && (u_sched.tbuf_next_q == tbuf_after(hold_tbuf[i]));
        hold_mask[hold_tbuf[i]] = 1'b1;
        owner_seq[hold_tbuf[i]] = hold_seq[i];
      end
    end
    tbufs_ok = tbufs_ok && (hold_mask == u_sched.tbuf_busy_q)
               && (!trace_hold || (u_egress.u_trace.free_buf_q == u_egress.u_trace.job_tbuf_q)
                   || !u_egress.u_trace.free_valid_q)
               && (!u_egress.u_trace.free_valid_q || (u_egress.u_trace.state_q == 2'd3))
               && (!trace_hold || u_egress.u_tbufs.record_valid_q[u_egress.u_trace.job_tbuf_q])
               && (!u_egress.u_trace.rd_valid_e1 || (u_egress.u_trace.state_q == 2'd1)
                   || (u_egress.u_trace.state_q == 2'd2))
               && ((u_egress.u_trace.state_q != 2'd2)
                   || (u_egress.u_trace.rd_valid_e1 && (u_egress.u_trace.rd_row_e1 == '0)))
               && ((u_egress.u_trace.state_q != 2'd1) || !u_egress.u_trace.rd_valid_e1
                   || (u_egress.u_trace.rd_row_e1 == u_egress.u_trace.row_q + 1'b1))
               && ((u_egress.u_trace.state_q != 2'd1) || (32'(u_egress.u_trace.row_q) < N_MAX));

    // records and results in flight belong to the job that holds the buffer
    for (int t = 0; t < TBUFS; t++) begin
      if (u_egress.u_tbufs.record_valid_q[t]) begin
        tbufs_ok = tbufs_ok && hold_mask[t] && record_of(u_egress.u_tbufs.record_q[t], owner_seq[t]);
      end
    end
    if (u_egress.u_tbufs.result_valid_e1) begin
      tbufs_ok = tbufs_ok && (32'(u_egress.u_tbufs.result_buf_e1) < TBUFS)
                 && hold_mask[u_egress.u_tbufs.result_buf_e1]
                 && !u_egress.u_tbufs.record_valid_q[u_egress.u_tbufs.result_buf_e1]
                 && record_of(u_egress.u_tbufs.result_e1, owner_seq[u_egress.u_tbufs.result_buf_e1]);
    end
    for (int e = 0; e < 2; e++) begin
      if (end_q[e]) begin
        tbufs_ok = tbufs_ok && (32'(end_tbuf_q[e]) < TBUFS) && hold_mask[end_tbuf_q[e]]
                   && (end_seq_q[e] == owner_seq[end_tbuf_q[e]])
                   && !u_egress.u_tbufs.record_valid_q[end_tbuf_q[e]]
                   && !(u_egress.u_tbufs.result_valid_e1 && (u_egress.u_tbufs.result_buf_e1 == end_tbuf_q[e]));
      end
    end
    if (end_q[0] && end_q[1]) tbufs_ok = tbufs_ok && (end_tbuf_q[0] != end_tbuf_q[1]);

    // the job in decode holds the newest buffer and has no result yet
    list_active = ((u_sched.walk_state_q != 2'd0) && !job_start) || job_end;
    list_index  = hold_count - 1'b1 - 3'(job_start && job_end);
    if (list_active) begin
      tbufs_ok = tbufs_ok && (hold_count > 3'(job_start && job_end))
                 && (list_tbuf_q == hold_tbuf[list_index[1:0]]) && (list_seq_q == hold_seq[list_index[1:0]])
                 && !u_egress.u_tbufs.record_valid_q[list_tbuf_q]
                 && !(u_egress.u_tbufs.result_valid_e1 && (u_egress.u_tbufs.result_buf_e1 == list_tbuf_q))
                 && !(end_q[0] && (end_tbuf_q[0] == list_tbuf_q)) && !(end_q[1] && (end_tbuf_q[1] == list_tbuf_q));
    end
    if (job_start) begin
      tbufs_ok = tbufs_ok && (hold_count != '0) && (ctx.tbuf == hold_tbuf[hold_count[1:0] - 1'b1])
                 && (start_seq_q == hold_seq[hold_count[1:0] - 1'b1])
                 && !u_egress.u_tbufs.record_valid_q[ctx.tbuf]
                 && !(u_egress.u_tbufs.result_valid_e1 && (u_egress.u_tbufs.result_buf_e1 == ctx.tbuf))
                 && !(end_q[0] && (end_tbuf_q[0] == ctx.tbuf)) && !(end_q[1] && (end_tbuf_q[1] == ctx.tbuf));
    end
    if (start_now) begin
      tbufs_ok = tbufs_ok && !u_sched.tbuf_busy_q[u_sched.tbuf_next_q];
    end

    // rows come only from the job in decode
    tbufs_ok = tbufs_ok && ((u_sched.stall_q == 2'd1) == info_q[0]) && (u_sched.stall_q != 2'd3)
               && ((u_sched.stall_q == '0) || ((u_sched.walk_state_q == 2'd1) && !job_start))
               && (!info_q[1] || ((u_sched.walk_state_q == 2'd1) && !job_start && !job_end))
               && ((u_sched.stall_q == 2'd2)
                   == (op_valid && (op.kind == OP_LEAF) && (op.ltype == LEAF_INFO)))
               && (!op_valid || ((u_sched.walk_state_q == 2'd1) && !job_start
                                 && (op.row <= u_sched.op_row_last_q)
                                 && (op.last == (op.row == u_sched.op_row_last_q))
                                 && ((op.kind == OP_LEAF) == (op.stage == '0))
                                 && ((op.kind != OP_LEAF) || (u_sched.op_row_last_q == '0))))
               && (!job_end || (u_sched.walk_state_q == 2'd0) || job_start)
               && (!job_start || (u_sched.walk_state_q == 2'd1))
               && (!info_q[0] || !info_q[1]);
  end

`ifdef FORMAL

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

  logic formal_first = 1'b1;

  always_ff @(posedge clk) formal_first <= 1'b0;

  always_comb begin
    m_reset : assume (rst_n == !formal_first);
    m_job : assume (job_ok);
    m_load : assume (load_ok);
  end

  always_comb begin
    if (rst_n) begin
      f_status_tag : assert (!status_accept || status_tag_ok);
      f_status_err : assert (!status_accept || status_err_ok);
      f_status_fields : assert (!status_accept || status_fields_ok);
      f_status_record : assert (!status_accept || status_record_ok);
      f_status_beats : assert (!status_accept || status_beats_ok);
      f_payload : assert (!payload_accept || payload_ok);
      f_hold : assert (hold_ok);
      f_last_user : assert (last_user_ok);
      f_flight : assert (flight_ok);
      f_row_buffer : assert (row_buffer_ok);
      f_result_buffer : assert (result_buffer_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_inv_chain : assert (chain_ok);
      f_inv_loads : assert (loads_ok);
      f_inv_tbufs : assert (tbufs_ok);
    end
  end

  c_decoded_out : cover property (@(posedge clk) rst_n && status_accept && out_decoded);
  c_two_decoded :
  cover property (@(posedge clk) rst_n && status_accept && out_decoded && (out_seq_q == 4'd1)
                  && (exp_err_q[0] == ERR_NONE));

`else

  // ===========================================================================
  // Concurrent forms for simulation
  // ===========================================================================

  int sva_failures = 0;
  int statuses = 0;
  int decoded = 0;

  function automatic void sva_fail(input string name);
    sva_failures++;
    $error("%m: %s failed", name);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && status_accept) begin
      statuses <= statuses + 1;
      if (out_decoded) decoded <= decoded + 1;
    end
  end

  m_job :
  assume property (@(posedge clk) disable iff (!rst_n) job_ok)
  else sva_fail("m_job");
  m_load :
  assume property (@(posedge clk) disable iff (!rst_n) load_ok)
  else sva_fail("m_load");

  a_status_tag :
  assert property (@(posedge clk) disable iff (!rst_n) status_accept |-> status_tag_ok)
  else sva_fail("a_status_tag");
  a_status_err :
  assert property (@(posedge clk) disable iff (!rst_n) status_accept |-> status_err_ok)
  else sva_fail("a_status_err");
  a_status_fields :
  assert property (@(posedge clk) disable iff (!rst_n) status_accept |-> status_fields_ok)
  else sva_fail("a_status_fields");
  a_status_record :
  assert property (@(posedge clk) disable iff (!rst_n) status_accept |-> status_record_ok)
  else sva_fail("a_status_record");
  a_status_beats :
  assert property (@(posedge clk) disable iff (!rst_n) status_accept |-> status_beats_ok)
  else sva_fail("a_status_beats");
  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n) payload_accept |-> payload_ok)
  else sva_fail("a_payload");
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !free_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else sva_fail("a_hold");
  a_last_user :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> last_user_ok)
  else sva_fail("a_last_user");
  a_flight :
  assert property (@(posedge clk) disable iff (!rst_n) flight_ok)
  else sva_fail("a_flight");
  a_inv_chain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_ok)
  else sva_fail("a_inv_chain");
  a_inv_loads :
  assert property (@(posedge clk) disable iff (!rst_n) loads_ok)
  else sva_fail("a_inv_loads");
  a_inv_tbufs :
  assert property (@(posedge clk) disable iff (!rst_n) tbufs_ok)
  else sva_fail("a_inv_tbufs");
  a_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) tb_wr_valid |-> row_buffer_ok)
  else sva_fail("a_row_buffer");
  a_result_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_buffer_ok)
  else sva_fail("a_result_buffer");

`endif

endmodule
