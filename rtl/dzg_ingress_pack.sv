// =============================================================================
// dzg_ingress_pack.sv : LLR gearbox into 16-row buffer words
// =============================================================================

module dzg_ingress_pack
  import dzg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                      item_valid,
    input  logic                                      item_start,
    input  logic                                      item_flush,
    input  logic                                      item_ok,
    input  logic                                      item_half,
    input  logic [             NLOG_W-1:0]            item_n_log2,
    input  logic [                K_W-1:0]            item_w,
    input  logic [             FILL_W-1:0]            item_fill,
    input  logic [$clog2(BEAT_LLRS+1)-1:0]            item_nvalid,
    input  logic [          BEAT_LLRS-1:0][LLR_W-1:0] item_llrs,
    output logic                                      item_take,

    output logic                             ingress_llrbuf_wr_valid,
    output logic                             ingress_llrbuf_wr_half,
    output logic [    LANE_W-1:0]            ingress_llrbuf_wr_lane,
    output logic [LLR_ADDR_W-1:0]            ingress_llrbuf_wr_addr,
    output logic [LLR_WORD_W-1:0]            ingress_llrbuf_wr_data,
    output logic                             ingress_llrbuf_tail_valid,
    output logic                             ingress_llrbuf_tail_half,
    output logic [     TAILS-1:0][LLR_W-1:0] ingress_llrbuf_tails,
    output logic                             pack_job_done
);

  localparam int ACC_LLRS = 2 * BEAT_LLRS;
  localparam int CNT_W = $clog2(ACC_LLRS + 1);
  localparam int LEN_W = 5;
  localparam int LANE_WORDS = ROWS / WORD_ROWS;
  localparam int LWORD_W = $clog2(LANE_WORDS);
  localparam logic [1:0] STREAM_TAILS = 2'd3;
  localparam logic signed [LLR_W-1:0] FILLER_LLR = LLR_W'(LLR_MAX);

  // ===========================================================================
  // Job and word position
  // ===========================================================================

  logic                             active_q;
  logic                             half_q;
  logic [    NLOG_W-1:0]            n_log2_q;
  logic [       K_W-1:0]            w_q;
  logic [    FILL_W-1:0]            fill_q;

  logic [           1:0]            stream_q;
  logic [    LANE_W-1:0]            bank_q;
  logic [    LANE_W-1:0]            lane_q;
  logic [   LWORD_W-1:0]            lane_word_q;
  logic [LLR_ADDR_W-1:0]            addr_q;
  logic [LLR_ADDR_W-1:0]            base_q;
  logic [       K_W-1:0]            bank_left_q;
  logic [     LEN_W-1:0]            word_len_q;
  logic [    FILL_W-1:0]            fill_left_q;

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // Room for two beats, so that a beat closing one word and opening the next
  // is taken while the first word leaves, and only short words at a bank's
  // end cost an input cycle.

  logic [  ACC_LLRS-1:0][LLR_W-1:0] acc_q;
  logic [     CNT_W-1:0]            cnt_q;

  // The word and room tests of the next cycle are registered with the count.
  // item_take reaches the ingress FIFO pop and the wide item enables, so it
  // must come from a few gates of registers, not from the count compare.
  logic                             word_ready_q;
  logic [     CNT_W-1:0]            cnt_rest_q;
  logic                             room_q;
  logic                             room_rest_q;

  logic                             flush_take;
  logic                             start_take;
  logic                             data_take;
  logic                             emit;
  logic                             emit_tails;
  logic [     CNT_W-1:0]            cnt_left;
  logic [     CNT_W-1:0]            cnt_d;
  logic [     CNT_W-1:0]            cnt_rest_d;
  logic                             active_d;
  logic [     LEN_W-1:0]            word_len_d;
  logic [  ACC_LLRS-1:0][LLR_W-1:0] acc_shifted;
  logic [  ACC_LLRS-1:0][LLR_W-1:0] acc_d;
  logic [  ACC_LLRS-1:0]            put_hold;
  logic [  ACC_LLRS-1:0]            put_rest;
  logic [  ACC_LLRS-1:0][LLR_W-1:0] llr_hold;
  logic [  ACC_LLRS-1:0][LLR_W-1:0] llr_rest;

  assign flush_take = item_valid && item_flush && active_q;
  assign start_take = item_valid && item_start && !active_q;
  assign emit = word_ready_q && !flush_take;
  assign emit_tails = emit && (stream_q == STREAM_TAILS);
  assign cnt_left = emit ? cnt_rest_q : cnt_q;

  // A beat is taken while at most one beat's worth stays behind. A data item
  // is never a flush, so word_ready_q stands for emit here.
  assign data_take = item_valid && !item_start && !item_flush && active_q
                     && (word_ready_q ? room_rest_q : room_q);
  assign item_take = start_take || flush_take || data_take;

  always_comb begin
    for (int j = 0; j < ACC_LLRS; j++) begin
      acc_shifted[j] = acc_q[j];
      if (emit) begin
        for (int len = 1; len <= WORD_ROWS; len++) begin
          if ((int'(word_len_q) == len) && (j + len < ACC_LLRS)) acc_shifted[j] = acc_q[j+len];
        end
      end
    end
  end

  // Beat placement for both outcomes of the emit
  always_comb begin
    for (int j = 0; j < ACC_LLRS; j++) begin
      logic [CNT_W-1:0] offset_hold;
      logic [CNT_W-1:0] offset_rest;
      offset_hold = CNT_W'(j) - cnt_q;
      offset_rest = CNT_W'(j) - cnt_rest_q;
      put_hold[j] = (CNT_W'(j) >= cnt_q) && (offset_hold < CNT_W'(item_nvalid));
      put_rest[j] = (CNT_W'(j) >= cnt_rest_q) && (offset_rest < CNT_W'(item_nvalid));
      llr_hold[j] = item_llrs[offset_hold[3:0]];
      llr_rest[j] = item_llrs[offset_rest[3:0]];
    end
  end

  always_comb begin
    for (int j = 0; j < ACC_LLRS; j++) begin
      acc_d[j] = acc_shifted[j];
      if (data_take && (word_ready_q ? put_rest[j] : put_hold[j])) begin
        acc_d[j] = word_ready_q ? llr_rest[j] : llr_hold[j];
      end
    end
  end

  assign cnt_d = (flush_take || start_take) ? '0 : cnt_left + (data_take ? CNT_W'(item_nvalid) : '0);
  assign cnt_rest_d = cnt_d - CNT_W'(word_len_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q        <= '0;
      word_ready_q <= 1'b0;
      cnt_rest_q   <= '0;
      room_q       <= 1'b1;
      room_rest_q  <= 1'b1;
    end else begin
      cnt_q        <= cnt_d;
      word_ready_q <= active_d && (cnt_d >= CNT_W'(word_len_d));
      cnt_rest_q   <= cnt_rest_d;
      room_q       <= (cnt_d <= CNT_W'(BEAT_LLRS));
      room_rest_q  <= (cnt_rest_d <= CNT_W'(BEAT_LLRS));
    end
  end

  always_ff @(posedge clk) begin
    if (emit || data_take) begin
      acc_q <= acc_d;
    end
  end

  // ===========================================================================
  // Word counters
  // ===========================================================================

  logic              bank_more;
  logic              bank_last;
  logic              fold_end;
  logic [   K_W-1:0] bank_left_next;
  logic [FILL_W-1:0] fill_left_next;

  assign bank_more = (bank_left_q > K_W'(WORD_ROWS));
  assign bank_last = (bank_q == LANE_W'((1 << n_log2_q) - 1));
  assign fold_end = (lane_word_q == LWORD_W'(LANE_WORDS - 1));
  assign bank_left_next = bank_left_q - K_W'(WORD_ROWS);
  assign fill_left_next = (fill_left_q > FILL_W'(word_len_q)) ? (fill_left_q - FILL_W'(word_len_q)) : '0;

  // Job state and word length, also read ahead by the word test
  always_comb begin
    active_d   = active_q;
    word_len_d = word_len_q;
    if (start_take) begin
      active_d   = item_ok;
      word_len_d = LEN_W'(WORD_ROWS);
    end else if (flush_take || emit_tails) begin
      active_d = 1'b0;
    end else if (emit) begin
      if (bank_more) begin
        word_len_d = (bank_left_next > K_W'(WORD_ROWS)) ? LEN_W'(WORD_ROWS) : LEN_W'(bank_left_next);
      end else if (bank_last && (stream_q == 2'd2)) begin
        word_len_d = LEN_W'(TAILS);
      end else begin
        word_len_d = LEN_W'(WORD_ROWS);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      word_len_q <= '0;
    end else begin
      active_q   <= active_d;
      word_len_q <= word_len_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q      <= 1'b0;
      n_log2_q    <= '0;
      w_q         <= '0;
      fill_q      <= '0;
      stream_q    <= '0;
      bank_q      <= '0;
      lane_q      <= '0;
      lane_word_q <= '0;
      addr_q      <= '0;
      base_q      <= '0;
      bank_left_q <= '0;
      fill_left_q <= '0;
    end else if (start_take) begin
      half_q      <= item_half;
      n_log2_q    <= item_n_log2;
      w_q         <= item_w;
      fill_q      <= item_fill;
      stream_q    <= '0;
      bank_q      <= '0;
      lane_q      <= '0;
      lane_word_q <= '0;
      addr_q      <= '0;
      base_q      <= '0;
      bank_left_q <= item_w;
      fill_left_q <= item_fill;
    end else if (emit && !emit_tails) begin
      fill_left_q <= fill_left_next;

      // Next word of the bank, moving to the next fold at a lane's end
      if (bank_more) begin
        bank_left_q <= bank_left_next;
        if (fold_end) begin
          lane_word_q <= '0;
          addr_q      <= base_q;
          lane_q      <= lane_q + LANE_W'(1 << n_log2_q);
        end else begin
          lane_word_q <= lane_word_q + LWORD_W'(1);
          addr_q      <= addr_q + LLR_ADDR_W'(1);
        end

      end else begin
        // First word of the next bank or stream
        lane_word_q <= '0;
        bank_left_q <= w_q;
        if (bank_last) begin
          stream_q    <= stream_q + 2'd1;
          bank_q      <= '0;
          lane_q      <= '0;
          base_q      <= base_q + LLR_ADDR_W'(LANE_WORDS);
          addr_q      <= base_q + LLR_ADDR_W'(LANE_WORDS);
          fill_left_q <= (stream_q == 2'd0) ? fill_q : '0;
        end else begin
          bank_q <= bank_q + LANE_W'(1);
          lane_q <= bank_q + LANE_W'(1);
          addr_q <= base_q;
        end
      end
    end
  end

  // ===========================================================================
  // Buffer write and tails
  // ===========================================================================

  logic [WORD_ROWS-1:0][LLR_W-1:0] word_data;

  // Rows past a short word's end are never read, so they are written as zero
  always_comb begin
    for (int m = 0; m < WORD_ROWS; m++) begin
      if (LEN_W'(m) >= word_len_q) word_data[m] = '0;
      else if (FILL_W'(m) < fill_left_q) word_data[m] = FILLER_LLR;
      else word_data[m] = acc_q[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_llrbuf_wr_valid   <= 1'b0;
      ingress_llrbuf_tail_valid <= 1'b0;
      pack_job_done             <= 1'b0;
    end else begin
      ingress_llrbuf_wr_valid   <= emit && !emit_tails;
      ingress_llrbuf_tail_valid <= emit_tails;
      pack_job_done             <= emit_tails || flush_take || (start_take && !item_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (emit && !emit_tails) begin
      ingress_llrbuf_wr_half <= half_q;
      ingress_llrbuf_wr_lane <= lane_q;
      ingress_llrbuf_wr_addr <= addr_q;
      ingress_llrbuf_wr_data <= word_data;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_tails) begin
      ingress_llrbuf_tail_half <= half_q;
      for (int t = 0; t < TAILS; t++) begin
        ingress_llrbuf_tails[t] <= acc_q[t];
      end
    end
  end

endmodule
