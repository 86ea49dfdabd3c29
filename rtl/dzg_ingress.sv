// =============================================================================
// dzg_ingress.sv : input stream parse, checks and job descriptors
// =============================================================================

module dzg_ingress
  import dzg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hard_rst_n,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    input logic             regs_all_soft_reset,
    input logic [CRC_W-1:0] regs_ingress_poly_a,
    input logic [CRC_W-1:0] regs_ingress_poly_b,

    input  logic                             llrbuf_ingress_free,
    input  logic                             llrbuf_ingress_half,
    output logic                             ingress_llrbuf_claim,
    output logic                             ingress_llrbuf_wr_valid,
    output logic                             ingress_llrbuf_wr_half,
    output logic [    LANE_W-1:0]            ingress_llrbuf_wr_lane,
    output logic [LLR_ADDR_W-1:0]            ingress_llrbuf_wr_addr,
    output logic [LLR_WORD_W-1:0]            ingress_llrbuf_wr_data,
    output logic                             ingress_llrbuf_tail_valid,
    output logic                             ingress_llrbuf_tail_half,
    output logic [     TAILS-1:0][LLR_W-1:0] ingress_llrbuf_tails,

    output logic  ingress_iterctl_desc_valid,
    input  logic  iterctl_ingress_desc_ready,
    output desc_t ingress_iterctl_desc,

    output logic ingress_regs_hdr_accepted,
    output logic ingress_regs_in_packet
);

  localparam int BEAT_CNT_W = 11;
  localparam int NVALID_W = 5;
  localparam int BEAT_W = 128;
  localparam logic signed [LLR_IN_W-1:0] RAW_MAX = LLR_IN_W'(LLR_MAX);
  localparam logic signed [LLR_IN_W-1:0] RAW_MIN = LLR_IN_W'(-LLR_MAX);

  typedef enum logic [1:0] {
    ITEM_START = 2'd0,
    ITEM_DATA  = 2'd1,
    ITEM_FLUSH = 2'd2
  } item_kind_e;

  typedef enum logic [1:0] {
    PARSE_IDLE = 2'd0,
    PARSE_DATA = 2'd1,
    PARSE_SKIP = 2'd2
  } parse_state_e;

  typedef struct packed {
    logic              hdr;
    logic              last;
    logic              half;
    logic [CRC_W-1:0]  poly;
    logic [BEAT_W-1:0] data;
  } beat_entry_t;

  // ===========================================================================
  // Input handshake and packet framing
  // ===========================================================================

  logic             run_q;
  logic             in_packet_q;
  logic             job_open_q;
  logic             fifo_full;
  logic             beat_take;
  logic             beat_is_hdr;
  logic             beat_is_job;
  logic             hdr_take;
  logic             hdr_accepted_q;
  logic             port_ready;
  logic [CRC_W-1:0] hdr_poly;
  // verilator lint_off UNUSEDSIGNAL
  hdr_t             axis_hdr;
  // verilator lint_on UNUSEDSIGNAL

  // Beats of a packet cut by a soft reset are taken and dropped through tlast.
  // The soft-reset request closes the port a cycle before the datapath reset
  // lands, so the framing flops never sample the datapath while it clears.
  assign beat_is_hdr          = !in_packet_q;
  assign beat_is_job          = in_packet_q && job_open_q;
  assign port_ready           = run_q && !fifo_full && (in_packet_q || llrbuf_ingress_free);
  assign s_axis_tready        = port_ready && !regs_all_soft_reset;
  assign beat_take            = s_axis_tvalid && s_axis_tready;
  assign hdr_take             = beat_take && beat_is_hdr;

  // The claim leaves in the handshake cycle so that the half named by the
  // buffer in that same cycle is the one that loads.
  assign ingress_llrbuf_claim = hdr_take;

  assign axis_hdr             = hdr_t'(s_axis_tdata);

  always_comb begin
    case (axis_hdr.crc_sel)
      CRC_SEL_A: hdr_poly = regs_ingress_poly_a;
      CRC_SEL_B: hdr_poly = regs_ingress_poly_b;
      default:   hdr_poly = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      job_open_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (beat_take) begin
        job_open_q <= (beat_is_hdr || job_open_q) && !s_axis_tlast;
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
  // Input FIFO
  // ===========================================================================

  beat_entry_t       fifo_q          [2];
  logic              fifo_wr_ptr_q;
  logic              fifo_rd_ptr_q;
  logic        [1:0] fifo_count_q;
  logic              fifo_push;
  logic              fifo_pop;
  beat_entry_t       fifo_head;
  logic              fifo_head_valid;

  assign fifo_push       = beat_take && (beat_is_hdr || beat_is_job);
  assign fifo_full       = (fifo_count_q == 2'd2);
  assign fifo_head_valid = (fifo_count_q != 2'd0);
  assign fifo_head       = fifo_q[fifo_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= 1'b0;
      fifo_rd_ptr_q <= 1'b0;
      fifo_count_q  <= 2'd0;
    end else begin
      if (fifo_push) fifo_wr_ptr_q <= !fifo_wr_ptr_q;
      if (fifo_pop) fifo_rd_ptr_q <= !fifo_rd_ptr_q;
      fifo_count_q <= fifo_count_q + 2'(fifo_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_ptr_q] <= '{
          hdr: beat_is_hdr,
          last: s_axis_tlast,
          half: llrbuf_ingress_half,
          poly: hdr_poly,
          data: s_axis_tdata
      };
    end
  end

  // ===========================================================================
  // Header checks
  // ===========================================================================

  hdr_t                   head_hdr;
  logic                   head_bad_k;
  err_e                   head_hdr_err;
  // verilator lint_off UNUSEDSIGNAL
  geom_t                  head_geom;
  // verilator lint_on UNUSEDSIGNAL
  logic  [          15:0] head_k3;
  logic  [BEAT_CNT_W-1:0] head_beats;

  assign head_hdr = hdr_t'(fifo_head.data);
  assign head_bad_k = (head_hdr.k[2:0] != 3'd0) || (head_hdr.k < 16'(K_MIN)) ||
                      (head_hdr.k > 16'(K_MAX));

  always_comb begin
    logic bad_fill;
    logic bad_f1;
    logic bad_f2;
    logic bad_iter;
    logic bad_crc;
    logic bad_stop;
    logic bad_reserved;

    bad_fill = (head_hdr.fill > 16'(FILL_MAX)) || (head_hdr.fill >= head_hdr.k);
    bad_f1 = !head_hdr.f1[0] || (head_hdr.f1 >= head_hdr.k);
    bad_f2 = head_hdr.f2[0] || (head_hdr.f2 >= head_hdr.k);
    bad_iter = (head_hdr.max_iter == '0);
    bad_crc = (head_hdr.crc_sel == CRC_SEL_BAD);
    bad_stop = head_hdr.stop_mode[0] && (head_hdr.crc_sel == CRC_SEL_NONE);
    bad_reserved = (head_hdr.reserved != '0);

    if (head_bad_k) head_hdr_err = ERR_K;
    else if (bad_fill) head_hdr_err = ERR_FILLER;
    else if (bad_f1) head_hdr_err = ERR_F1;
    else if (bad_f2) head_hdr_err = ERR_F2;
    else if (bad_iter) head_hdr_err = ERR_ITER;
    else if (bad_crc) head_hdr_err = ERR_CRC_SEL;
    else if (bad_stop) head_hdr_err = ERR_STOP;
    else if (bad_reserved) head_hdr_err = ERR_RESERVED;
    else head_hdr_err = ERR_NONE;
  end

  // LLR beats after the header: ceil((3 K + 12) / 16)
  assign head_k3    = head_hdr.k + {head_hdr.k[14:0], 1'b0};
  assign head_beats = BEAT_CNT_W'((head_k3 + 16'd27) >> 4);
  assign head_geom  = geom_of_k(head_hdr.k[K_W-1:0]);

  // ===========================================================================
  // Parse
  // ===========================================================================

  parse_state_e                             parse_state_q;
  logic         [BEAT_CNT_W-1:0]            beats_left_q;
  logic         [  NVALID_W-1:0]            last_nvalid_q;
  err_e                                     job_err_q;
  desc_t                                    job_desc_q;

  logic                                     item_valid_q;
  item_kind_e                               item_kind_q;
  logic                                     item_ok_q;
  logic                                     item_half_q;
  logic         [    NLOG_W-1:0]            item_n_log2_q;
  logic         [       K_W-1:0]            item_w_q;
  logic         [    FILL_W-1:0]            item_fill_q;
  logic         [  NVALID_W-1:0]            item_nvalid_q;
  logic         [ BEAT_LLRS-1:0][LLR_W-1:0] item_llrs_q;
  logic                                     item_take;
  logic                                     item_ready;

  logic                                     item_load;
  item_kind_e                               item_kind_d;
  logic                                     item_ok_d;
  logic         [  NVALID_W-1:0]            item_nvalid_d;
  logic                                     desc_push;
  desc_t                                    desc_push_data;
  logic                                     head_needs_item;
  desc_t                                    head_desc;

  assign item_ready = !item_valid_q || item_take;

  always_comb begin
    head_desc           = '0;
    head_desc.tag       = head_hdr.tag;
    head_desc.k         = head_hdr.k;
    head_desc.fill      = head_hdr.fill[FILL_W-1:0];
    head_desc.f1        = head_hdr.f1[QPP_W-1:0];
    head_desc.f2        = head_hdr.f2[QPP_W-1:0];
    head_desc.max_iter  = head_hdr.max_iter;
    head_desc.alg       = head_hdr.alg;
    head_desc.crc_sel   = head_hdr.crc_sel;
    head_desc.stop_mode = head_hdr.stop_mode;
    head_desc.crc_poly  = fifo_head.poly;
    head_desc.err       = head_hdr_err;
    head_desc.llr_half  = fifo_head.half;
  end

  // Parse decisions on the FIFO head
  always_comb begin
    head_needs_item = 1'b0;
    item_kind_d     = ITEM_DATA;
    item_ok_d       = 1'b0;
    item_nvalid_d   = NVALID_W'(BEAT_LLRS);
    desc_push_data  = job_desc_q;
    desc_push       = 1'b0;

    if (fifo_head.hdr) begin
      head_needs_item = 1'b1;
      item_kind_d     = ITEM_START;
      item_ok_d       = (head_hdr_err == ERR_NONE) && !fifo_head.last;
      desc_push_data  = head_desc;
      if (fifo_head.last) begin
        desc_push = 1'b1;
        if (head_hdr_err == ERR_NONE) desc_push_data.err = ERR_SHORT;
      end
    end else if (parse_state_q == PARSE_DATA) begin
      head_needs_item = 1'b1;
      if (beats_left_q == BEAT_CNT_W'(1)) begin
        item_nvalid_d = last_nvalid_q;
        if (fifo_head.last) begin
          desc_push = 1'b1;
        end
      end else if (fifo_head.last) begin
        item_kind_d        = ITEM_FLUSH;
        desc_push          = 1'b1;
        desc_push_data.err = ERR_SHORT;
      end
    end else begin
      desc_push          = fifo_head.last;
      desc_push_data.err = job_err_q;
    end
  end

  assign fifo_pop  = fifo_head_valid && (!head_needs_item || item_ready);
  assign item_load = fifo_pop && head_needs_item;

  // Beat count. fifo_pop drives a large fan-out from the packer's ready, so
  // both candidate values are formed from registers first and picked with AND-OR,
  // which keeps synthesis from moving the decrement behind the select.
  logic [BEAT_CNT_W-1:0] beats_left_dec;
  logic                  beats_load_head;
  logic                  beats_load_dec;

  assign beats_left_dec  = beats_left_q - BEAT_CNT_W'(1);
  assign beats_load_head = fifo_pop && fifo_head.hdr;
  assign beats_load_dec  = fifo_pop && !fifo_head.hdr && (parse_state_q == PARSE_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (beats_load_head || beats_load_dec) begin
      beats_left_q <= ({BEAT_CNT_W{beats_load_head}} & head_beats)
                    | ({BEAT_CNT_W{beats_load_dec}} & beats_left_dec);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state_q <= PARSE_IDLE;
    end else if (fifo_pop) begin
      if (fifo_head.hdr) begin
        if (fifo_head.last) begin
          parse_state_q <= PARSE_IDLE;
        end else if (head_hdr_err != ERR_NONE) begin
          parse_state_q <= PARSE_SKIP;
        end else begin
          parse_state_q <= PARSE_DATA;
        end
      end else if (parse_state_q == PARSE_DATA) begin
        if (fifo_head.last) begin
          parse_state_q <= PARSE_IDLE;
        end else if (beats_left_q == BEAT_CNT_W'(1)) begin
          parse_state_q <= PARSE_SKIP;
        end
      end else if (fifo_head.last) begin
        parse_state_q <= PARSE_IDLE;
      end
    end
  end

  // Job fields are loaded while their beat waits at the head, without
  // fifo_pop, which already drives a large fan-out. They are read
  // only for the later beats of the same job, which cannot reach the head
  // before the pop.
  logic job_load;
  logic job_long;

  assign job_load = fifo_head_valid && fifo_head.hdr;
  assign job_long = fifo_head_valid && !fifo_head.hdr && !fifo_head.last &&
                    (parse_state_q == PARSE_DATA) && (beats_left_q == BEAT_CNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_nvalid_q <= '0;
      job_err_q     <= ERR_NONE;
    end else if (job_load) begin
      last_nvalid_q <= head_hdr.k[3] ? NVALID_W'(4) : NVALID_W'(12);
      job_err_q     <= head_hdr_err;
    end else if (job_long) begin
      job_err_q <= ERR_LONG;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      job_desc_q <= head_desc;
    end
  end

  // ===========================================================================
  // Packer item
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      item_kind_q  <= ITEM_DATA;
    end else if (item_ready) begin
      item_valid_q <= item_load;
      item_kind_q  <= item_kind_d;
    end
  end

  // Saturate to the 6-bit range on the way in
  always_ff @(posedge clk) begin
    if (item_load) begin
      item_ok_q     <= item_ok_d;
      item_half_q   <= fifo_head.half;
      item_n_log2_q <= head_geom.n_log2;
      item_w_q      <= head_geom.w;
      item_fill_q   <= head_hdr.fill[FILL_W-1:0];
      item_nvalid_q <= item_nvalid_d;
      for (int i = 0; i < BEAT_LLRS; i++) begin
        logic signed [LLR_IN_W-1:0] raw;
        raw = fifo_head.data[i*LLR_IN_W+:LLR_IN_W];
        if (raw > RAW_MAX) item_llrs_q[i] <= RAW_MAX[LLR_W-1:0];
        else if (raw < RAW_MIN) item_llrs_q[i] <= RAW_MIN[LLR_W-1:0];
        else item_llrs_q[i] <= raw[LLR_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Word packer
  // ===========================================================================

  logic pack_job_done;

  dzg_ingress_pack u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .item_valid               (item_valid_q),
      .item_start               (item_kind_q == ITEM_START),
      .item_flush               (item_kind_q == ITEM_FLUSH),
      .item_ok                  (item_ok_q),
      .item_half                (item_half_q),
      .item_n_log2              (item_n_log2_q),
      .item_w                   (item_w_q),
      .item_fill                (item_fill_q),
      .item_nvalid              (item_nvalid_q),
      .item_llrs                (item_llrs_q),
      .item_take                (item_take),
      .ingress_llrbuf_wr_valid  (ingress_llrbuf_wr_valid),
      .ingress_llrbuf_wr_half   (ingress_llrbuf_wr_half),
      .ingress_llrbuf_wr_lane   (ingress_llrbuf_wr_lane),
      .ingress_llrbuf_wr_addr   (ingress_llrbuf_wr_addr),
      .ingress_llrbuf_wr_data   (ingress_llrbuf_wr_data),
      .ingress_llrbuf_tail_valid(ingress_llrbuf_tail_valid),
      .ingress_llrbuf_tail_half (ingress_llrbuf_tail_half),
      .ingress_llrbuf_tails     (ingress_llrbuf_tails),
      .pack_job_done            (pack_job_done)
  );

  // ===========================================================================
  // Descriptor FIFO
  // ===========================================================================

  // Two entries are enough because every queued job holds one of the two
  // LLR halves until iterctl has taken its descriptor.
  desc_t       desc_q         [2];
  logic        desc_wr_ptr_q;
  logic        desc_rd_ptr_q;
  logic  [1:0] desc_count_q;
  logic  [1:0] jobs_written_q;
  logic        desc_write;
  logic        desc_pop;

  assign ingress_iterctl_desc_valid = (desc_count_q != 2'd0) && (jobs_written_q != 2'd0);
  assign ingress_iterctl_desc       = desc_q[desc_rd_ptr_q];
  assign desc_pop                   = ingress_iterctl_desc_valid && iterctl_ingress_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr_q  <= 1'b0;
      desc_rd_ptr_q  <= 1'b0;
      desc_count_q   <= 2'd0;
      jobs_written_q <= 2'd0;
    end else begin
      if (fifo_pop && desc_push) desc_wr_ptr_q <= !desc_wr_ptr_q;
      if (desc_pop) desc_rd_ptr_q <= !desc_rd_ptr_q;
      desc_count_q   <= desc_count_q + 2'(fifo_pop && desc_push) - 2'(desc_pop);
      jobs_written_q <= jobs_written_q + 2'(pack_job_done) - 2'(desc_pop);
    end
  end

  // The entry is written while the head waits, without fifo_pop, which
  // would otherwise enable the whole descriptor as well. The slot is free because
  // the queue is never full when a descriptor is pushed, and its pointer moves
  // only on the pop.
  assign desc_write = fifo_head_valid && desc_push;

  always_ff @(posedge clk) begin
    if (desc_write) begin
      desc_q[desc_wr_ptr_q] <= desc_push_data;
    end
  end

endmodule
