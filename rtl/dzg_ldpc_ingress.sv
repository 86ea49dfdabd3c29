// =============================================================================
// dzg_ldpc_ingress.sv : LDPC header checks, banks and job descriptors
// =============================================================================

module dzg_ldpc_ingress
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hard_rst_n,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    input logic regs_all_soft_reset,

    output logic              ingress_appmem_wr_valid,
    output logic              ingress_appmem_wr_bank,
    output logic [ COL_W-1:0] ingress_appmem_wr_col,
    output logic [WORD_W-1:0] ingress_appmem_wr_data,

    output logic       ingress_ctrl_desc_valid,
    input  logic       ctrl_ingress_desc_ready,
    output ldpc_desc_t ingress_ctrl_desc,

    input logic egress_ingress_bank_free,

    output logic ingress_regs_hdr_accepted,
    output logic ingress_regs_in_packet
);

  localparam int BEAT_W = 128;
  localparam int BUF_SLOTS = 4;
  localparam int BUF_PTR_W = 2;
  localparam int DESC_SLOTS = 4;
  localparam int DESC_PTR_W = 2;
  localparam int COUNT_W = 3;
  localparam int ROOM_W = 5;
  localparam int OFFSET_W = 4;
  localparam int FILL_W = 16;
  localparam int CRC_CMP_W = 17;
  localparam int LIFT_MAX = 384;

  typedef enum logic [1:0] {
    PARSE_IDLE = 2'd0,
    PARSE_LOAD = 2'd1,
    PARSE_SKIP = 2'd2
  } parse_state_e;

  // Header fields are checked on the way into the buffer, so that the parse
  // stage reads the outcome from registers
  typedef struct packed {
    logic                     last;
    logic                     start;
    logic [ERR_W-1:0]         err;
    logic [SET_W-1:0]         set;
    logic [COL_W-1:0]         col_last;
    logic [K_W-1:0]           k_prime;
    logic [K_W-1:0]           fill_end;
    logic signed [FILL_W-1:0] fill_start;
    logic [BEAT_W-1:0]        data;
  } beat_t;

  // Returns {legal, set index}. The legal sizes are a 2^j up to Z_MAX, with
  // a = 2, 3, 5, 7, 9, 11, 13 and 15 for sets 0 to 7.
  function automatic logic [SET_W:0] lift_lookup(input logic [FIELD_W-1:0] z);
    logic [SET_W:0] result;
    int             size;
    result = '0;
    for (int s = 0; s < SETS; s++) begin
      for (int j = 0; j < Z_W; j++) begin
        size = ((s == 0) ? 2 : 2 * s + 1) << j;
        if ((size <= LIFT_MAX) && (size <= Z_MAX) && (z == FIELD_W'(size))) begin
          result = {1'b1, SET_W'(s)};
        end
      end
    end
    return result;
  endfunction

  function automatic logic [ROOM_W-1:0] clip_beat(input logic signed [FILL_W-1:0] value);
    if (value < 0) return '0;
    if (value > FILL_W'(BEAT_LLRS)) return ROOM_W'(BEAT_LLRS);
    return value[ROOM_W-1:0];
  endfunction

  // ===========================================================================
  // Input handshake and framing
  // ===========================================================================

  logic [        1:0] run_q;
  logic               in_packet_q;
  logic               job_open_q;
  logic               hdr_accepted_q;
  logic [COUNT_W-1:0] held_count_q;
  logic [        1:0] bank_credit_q;
  logic [COUNT_W-1:0] desc_reserved_q;
  logic               hdr_room;
  logic               beat_take;
  logic               hdr_take;
  logic               port_load;
  logic               buf_pop;

  // A header needs a bank credit and a descriptor slot. Both are claimed
  // here and a rejected job hands the credit back once it is parsed. The
  // soft-reset request closes the port a cycle before the datapath reset
  // lands, so the framing flops never sample the datapath while it clears.
  assign hdr_room = (bank_credit_q != 2'd0) && (desc_reserved_q != COUNT_W'(DESC_SLOTS));
  assign s_axis_tready = !regs_all_soft_reset && run_q[1] && (held_count_q != COUNT_W'(BUF_SLOTS)) &&
                         (in_packet_q || hdr_room);
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign hdr_take = beat_take && !in_packet_q;

  // Beats of a packet cut by a soft reset are taken and dropped
  assign port_load = beat_take && (!in_packet_q || job_open_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= '0;
      job_open_q   <= 1'b0;
      held_count_q <= '0;
    end else begin
      run_q        <= {run_q[0], 1'b1};
      held_count_q <= held_count_q + COUNT_W'(port_load) - COUNT_W'(buf_pop);
      if (beat_take) begin
        job_open_q <= (hdr_take || job_open_q) && !s_axis_tlast;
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

  assign ingress_regs_hdr_accepted = hdr_accepted_q;
  assign ingress_regs_in_packet    = in_packet_q;

  // ===========================================================================
  // Port register and header checks
  // ===========================================================================

  // held_count_q counts this register with the buffer, so the buffer always
  // has room for the beat held here
  logic              port_valid_q;
  logic              port_hdr_q;
  logic              port_last_q;
  logic [BEAT_W-1:0] port_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else begin
      port_valid_q <= port_load;
    end
  end

  always_ff @(posedge clk) begin
    if (port_load) begin
      port_hdr_q  <= !in_packet_q;
      port_last_q <= s_axis_tlast;
      port_data_q <= s_axis_tdata;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  ldpc_header_t                 port_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic         [      SET_W:0] port_lift;
  logic         [      Z_W-1:0] port_z;
  logic         [      K_W-1:0] port_k_less_2z;
  logic         [      K_W-1:0] port_k;
  logic signed  [CRC_CMP_W-1:0] port_k_prime;
  logic         [    ERR_W-1:0] port_err;
  logic         [    COL_W-1:0] port_col_last;
  beat_t                        port_beat;

  assign port_hdr = ldpc_header_t'(port_data_q);
  assign port_lift = lift_lookup(port_hdr.z);
  assign port_z = port_hdr.z[Z_W-1:0];

  // K - 2Z is 20 Z or 8 Z, and K adds 2 Z
  assign port_k_less_2z = port_hdr.bg ? K_W'({port_z, 3'b000})
                                      : K_W'({port_z, 4'b0000}) + K_W'({port_z, 2'b00});
  assign port_k = port_k_less_2z + K_W'({port_z, 1'b0});
  assign port_k_prime = $signed(CRC_CMP_W'(port_k)) - $signed(CRC_CMP_W'(port_hdr.f));

  always_comb begin
    logic                        bad_z;
    logic                        bad_m;
    logic                        bad_filler;
    logic                        bad_iter;
    logic                        bad_alpha;
    logic                        bad_beta;
    logic                        bad_crc;
    logic                        bad_reserved;
    logic        [          7:0] m_max;
    logic signed [CRC_CMP_W-1:0] crc_len;

    m_max        = port_hdr.bg ? 8'(M_MAX_BG2) : 8'(M_MAX_BG1);
    crc_len      = (port_hdr.crc_sel == CRC_16) ? CRC_CMP_W'(CRC16_LEN) : CRC_CMP_W'(CRC24_LEN);
    bad_z        = !port_lift[SET_W];
    bad_m        = (port_hdr.m < 8'(M_MIN)) || (port_hdr.m > m_max);
    bad_filler   = port_hdr.f >= FIELD_W'(port_k_less_2z);
    bad_iter     = (port_hdr.max_iter == '0) || (port_hdr.max_iter > 8'(ITER_MAX));
    bad_alpha    = (port_hdr.alpha == '0) || (port_hdr.alpha > 8'(ALPHA_MAX));
    bad_beta     = port_hdr.beta > 8'((1 << BETA_W) - 1);
    bad_crc      = (port_hdr.crc_sel != CRC_NONE) && (port_k_prime <= crc_len);
    bad_reserved = port_hdr.reserved != '0;

    if (bad_z) port_err = ERR_Z;
    else if (bad_m) port_err = ERR_M;
    else if (bad_filler) port_err = ERR_FILLER;
    else if (bad_iter) port_err = ERR_ITER;
    else if (bad_alpha) port_err = ERR_ALPHA;
    else if (bad_beta) port_err = ERR_BETA;
    else if (bad_crc) port_err = ERR_CRC;
    else if (bad_reserved) port_err = ERR_RESERVED;
    else if (port_last_q) port_err = ERR_SHORT;
    else port_err = ERR_NONE;
  end

  assign port_col_last = (port_hdr.bg ? COL_W'(KB_BG2 - 1) : COL_W'(KB_BG1 - 1))
                       + COL_W'(port_hdr.m[LAYER_W-1:0]);

  // Only the start flag is read for a beat that is not a header
  always_comb begin
    port_beat            = '0;
    port_beat.last       = port_last_q;
    port_beat.start      = port_hdr_q && (port_err == ERR_NONE);
    port_beat.err        = port_err;
    port_beat.set        = port_lift[SET_W-1:0];
    port_beat.col_last   = port_col_last;
    port_beat.k_prime    = port_k_prime[K_W-1:0];
    port_beat.fill_end   = port_k_less_2z;
    port_beat.fill_start = $signed(FILL_W'(port_k_less_2z)) - $signed(port_hdr.f);
    port_beat.data       = port_data_q;
  end

  // ===========================================================================
  // Beat buffer
  // ===========================================================================

  beat_t                        buf_q        [BUF_SLOTS];
  logic         [BUF_PTR_W-1:0] buf_wr_ptr_q;
  logic         [BUF_PTR_W-1:0] buf_rd_ptr_q;
  logic         [  COUNT_W-1:0] buf_count_q;
  beat_t                        head;
  // verilator lint_off UNUSEDSIGNAL
  ldpc_header_t                 head_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                         head_valid;

  assign head       = buf_q[buf_rd_ptr_q];
  assign head_hdr   = ldpc_header_t'(head.data);
  assign head_valid = (buf_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
    end else begin
      if (port_valid_q) buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      if (buf_pop) buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      buf_count_q <= buf_count_q + COUNT_W'(port_valid_q) - COUNT_W'(buf_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (port_valid_q) begin
      buf_q[buf_wr_ptr_q] <= port_beat;
    end
  end

  // ===========================================================================
  // Parse and column sequencing
  // ===========================================================================

  parse_state_e                  parse_state_q;
  logic                          alloc_bank_q;
  logic                          job_bank_q;
  logic         [DESC_PTR_W-1:0] job_slot_q;
  logic         [       Z_W-1:0] z_q;
  logic         [     COL_W-1:0] col_last_q;
  logic signed  [    FILL_W-1:0] fill_start_q;
  logic signed  [    FILL_W-1:0] fill_end_q;
  logic         [       Z_W-1:0] lane_q;
  logic         [  OFFSET_W-1:0] offset_q;
  logic         [     COL_W-1:0] col_q;
  logic                          sel_q;
  logic         [DESC_PTR_W-1:0] desc_wr_ptr_q;

  logic                          hdr_seen;
  logic                          hdr_start;
  logic                          hdr_reject;
  logic                          skip_beat;
  logic         [    ROOM_W-1:0] beat_room;
  logic         [       Z_W-1:0] col_room;
  logic         [    ROOM_W-1:0] spill;
  logic                          col_full;
  logic                          col_final;
  logic                          next_full;
  logic                          beat_done;
  logic                          slice_go;
  logic                          end_good;
  logic                          end_long;
  logic                          end_short;
  logic                          length_err;

  assign hdr_seen   = (parse_state_q == PARSE_IDLE) && head_valid;
  assign hdr_start  = hdr_seen && head.start;
  assign hdr_reject = hdr_seen && !hdr_start;
  assign skip_beat  = (parse_state_q == PARSE_SKIP) && head_valid;

  // One slice per cycle places the rest of the head beat from offset_q on
  // into the current column from lane_q on, and what is left into the next
  // column. Below Z = 16 the next column can fill as well, in which case the
  // beat stays at the head and the next slice places that part again.
  assign beat_room  = ROOM_W'(BEAT_LLRS) - ROOM_W'(offset_q);
  assign col_room   = z_q - lane_q;
  assign col_full   = Z_W'(beat_room) >= col_room;
  assign col_final  = col_full && (col_q == col_last_q);
  assign spill      = beat_room - col_room[ROOM_W-1:0];
  assign next_full  = col_full && !col_final && (Z_W'(spill) >= z_q);
  assign beat_done  = !next_full;
  assign slice_go   = (parse_state_q == PARSE_LOAD) && head_valid;

  // The expected last beat is the one that completes the last column
  assign end_good   = slice_go && col_final && head.last;
  assign end_long   = slice_go && col_final && !head.last;
  assign end_short  = slice_go && !col_final && beat_done && head.last;
  assign length_err = end_long || end_short;

  assign buf_pop    = hdr_seen || skip_beat || (slice_go && beat_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state_q <= PARSE_IDLE;
    end else begin
      if (hdr_start) parse_state_q <= PARSE_LOAD;
      else if (hdr_reject && !head.last) parse_state_q <= PARSE_SKIP;
      else if (end_good || end_short) parse_state_q <= PARSE_IDLE;
      else if (end_long) parse_state_q <= PARSE_SKIP;
      else if (skip_beat && head.last) parse_state_q <= PARSE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q   <= '0;
      offset_q <= '0;
      col_q    <= '0;
      sel_q    <= 1'b0;
    end else begin
      if (hdr_start) begin
        lane_q   <= '0;
        offset_q <= '0;
        col_q    <= COL_W'(2);
      end else if (slice_go) begin
        if (col_full) col_q <= col_q + 1'b1;
        if (beat_done) begin
          offset_q <= '0;
          lane_q   <= col_full ? Z_W'(spill) : lane_q + Z_W'(beat_room);
        end else begin
          offset_q <= offset_q + col_room[OFFSET_W-1:0];
          lane_q   <= '0;
        end
      end

      if (slice_go && col_full) sel_q <= !sel_q;
    end
  end

  // Job registers. The filler LLRs are numbers fill_start to fill_end - 1,
  // both counted down by sixteen per beat.
  always_ff @(posedge clk) begin
    if (hdr_start) begin
      z_q          <= head_hdr.z[Z_W-1:0];
      col_last_q   <= head.col_last;
      job_bank_q   <= alloc_bank_q;
      job_slot_q   <= desc_wr_ptr_q;
      fill_start_q <= head.fill_start;
      fill_end_q   <= $signed(FILL_W'(head.fill_end));
    end else if (slice_go && beat_done) begin
      fill_start_q <= fill_start_q - FILL_W'(BEAT_LLRS);
      fill_end_q   <= fill_end_q - FILL_W'(BEAT_LLRS);
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Good jobs take the banks in turn. A job that ends in a length error gives
  // its bank back, so the next good job loads the same bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_bank_q  <= 1'b0;
      bank_credit_q <= 2'd2;
    end else begin
      if (hdr_start || length_err) alloc_bank_q <= !alloc_bank_q;
      bank_credit_q <= 2'(3'(bank_credit_q) + 3'(egress_ingress_bank_free) + 3'(hdr_reject)
                          + 3'(length_err) - 3'(hdr_take));
    end
  end

  // ===========================================================================
  // Slice to the packer
  // ===========================================================================

  logic                          slice_valid_s1;
  logic [BEAT_LLRS*LLR_IN_W-1:0] slice_llrs_s1;
  logic [            ROOM_W-1:0] slice_fill_start_s1;
  logic [            ROOM_W-1:0] slice_fill_end_s1;
  logic [          OFFSET_W-1:0] slice_rot_cur_s1;
  logic [          OFFSET_W-1:0] slice_rot_next_s1;
  logic [               Z_W-1:0] slice_lane_s1;
  logic [            ROOM_W-1:0] slice_cur_count_s1;
  logic [            ROOM_W-1:0] slice_next_count_s1;
  logic                          stage_sel_s1;
  logic                          col_valid_s1;
  logic                          col_bank_s1;
  logic [             COL_W-1:0] col_index_s1;
  logic                          job_start_s1;
  logic [               Z_W-1:0] job_z_s1;
  logic                          job_commit_s1;
  logic                          col_write;

  // The punctured columns 0 and 1 read as zero in appmem and are not written
  assign col_write = slice_go && col_full && !end_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_s1 <= 1'b0;
      col_valid_s1   <= 1'b0;
      job_start_s1   <= 1'b0;
      job_commit_s1  <= 1'b0;
    end else begin
      slice_valid_s1 <= slice_go;
      col_valid_s1   <= col_write;
      job_start_s1   <= hdr_start;
      job_commit_s1  <= hdr_reject || end_good || length_err;
    end
  end

  // Lane L of the current column takes beat LLR offset + L - lane, and lane L
  // of the next column beat LLR offset + Z - lane + L
  always_ff @(posedge clk) begin
    if (slice_go) begin
      slice_llrs_s1       <= head.data;
      slice_fill_start_s1 <= clip_beat(fill_start_q);
      slice_fill_end_s1   <= clip_beat(fill_end_q);
      slice_rot_cur_s1    <= offset_q - lane_q[OFFSET_W-1:0];
      slice_rot_next_s1   <= offset_q + z_q[OFFSET_W-1:0] - lane_q[OFFSET_W-1:0];
      slice_lane_s1       <= lane_q;
      slice_cur_count_s1  <= col_full ? col_room[ROOM_W-1:0] : beat_room;
      slice_next_count_s1 <= (col_full && beat_done) ? spill : '0;
      stage_sel_s1        <= sel_q;
    end
  end

  always_ff @(posedge clk) begin
    if (col_write) begin
      col_bank_s1  <= job_bank_q;
      col_index_s1 <= col_q;
    end
    if (hdr_start) begin
      job_z_s1 <= head_hdr.z[Z_W-1:0];
    end
  end

  logic pack_commit_s4;

  dzg_ldpc_ingress_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_valid_s1         (slice_valid_s1),
      .slice_llrs_s1          (slice_llrs_s1),
      .slice_fill_start_s1    (slice_fill_start_s1),
      .slice_fill_end_s1      (slice_fill_end_s1),
      .slice_rot_cur_s1       (slice_rot_cur_s1),
      .slice_rot_next_s1      (slice_rot_next_s1),
      .slice_lane_s1          (slice_lane_s1),
      .slice_cur_count_s1     (slice_cur_count_s1),
      .slice_next_count_s1    (slice_next_count_s1),
      .stage_sel_s1           (stage_sel_s1),
      .col_valid_s1           (col_valid_s1),
      .col_bank_s1            (col_bank_s1),
      .col_index_s1           (col_index_s1),
      .job_start_s1           (job_start_s1),
      .job_z_s1               (job_z_s1),
      .job_commit_s1          (job_commit_s1),
      .ingress_appmem_wr_valid(ingress_appmem_wr_valid),
      .ingress_appmem_wr_bank (ingress_appmem_wr_bank),
      .ingress_appmem_wr_col  (ingress_appmem_wr_col),
      .ingress_appmem_wr_data (ingress_appmem_wr_data),
      .pack_commit_s4         (pack_commit_s4)
  );

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  // An entry is written when its header is parsed and its error code is
  // amended by a length error. It becomes visible to ctrl once the packer
  // has written the job's last column.
  ldpc_desc_t                  head_desc;
  ldpc_desc_t [DESC_SLOTS-1:0] desc_q;
  logic       [DESC_PTR_W-1:0] desc_rd_ptr_q;
  logic       [   COUNT_W-1:0] desc_ready_count_q;
  logic                        desc_pop;

  always_comb begin
    head_desc          = '0;
    head_desc.tag      = head_hdr.tag;
    head_desc.z_field  = head_hdr.z;
    head_desc.f_field  = head_hdr.f;
    head_desc.err      = head.err;
    head_desc.bank     = alloc_bank_q;
    head_desc.bg       = head_hdr.bg;
    head_desc.set      = head.set;
    head_desc.z        = head_hdr.z[Z_W-1:0];
    head_desc.m        = head_hdr.m[LAYER_W-1:0];
    head_desc.k_prime  = head.k_prime;
    head_desc.max_iter = head_hdr.max_iter[ITER_W-1:0];
    head_desc.alpha    = head_hdr.alpha[ALPHA_W-1:0];
    head_desc.beta     = head_hdr.beta[BETA_W-1:0];
    head_desc.stop     = head_hdr.stop;
    head_desc.crc_sel  = head_hdr.crc_sel;
  end

  assign ingress_ctrl_desc_valid = (desc_ready_count_q != '0);
  assign ingress_ctrl_desc       = desc_q[desc_rd_ptr_q];
  assign desc_pop                = ingress_ctrl_desc_valid && ctrl_ingress_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr_q      <= '0;
      desc_rd_ptr_q      <= '0;
      desc_ready_count_q <= '0;
      desc_reserved_q    <= '0;
    end else begin
      if (hdr_seen) desc_wr_ptr_q <= desc_wr_ptr_q + 1'b1;
      if (desc_pop) desc_rd_ptr_q <= desc_rd_ptr_q + 1'b1;
      desc_ready_count_q <= desc_ready_count_q + COUNT_W'(pack_commit_s4) - COUNT_W'(desc_pop);
      desc_reserved_q    <= desc_reserved_q + COUNT_W'(hdr_take) - COUNT_W'(desc_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_seen) begin
      desc_q[desc_wr_ptr_q] <= head_desc;
    end else if (length_err) begin
      desc_q[job_slot_q].err <= end_long ? ERR_LONG : ERR_SHORT;
    end
  end

endmodule
