// =============================================================================
// dzg_llrbuf_checker.sv : LLR buffer ownership and access invariants
// =============================================================================

module dzg_llrbuf_checker
  import dzg_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           llrbuf_ingress_free,
    input logic                           llrbuf_ingress_half,
    input logic                           ingress_llrbuf_claim,
    input logic                           ingress_llrbuf_wr_valid,
    input logic                           ingress_llrbuf_wr_half,
    input logic  [    LANE_W-1:0]         ingress_llrbuf_wr_lane,
    input logic  [LLR_ADDR_W-1:0]         ingress_llrbuf_wr_addr,
    input logic                           iterctl_llrbuf_release,
    input logic                           iterctl_llrbuf_release_half,
    input logic  [           1:0]         half_state_0,
    input logic  [           1:0]         half_state_1,
    input logic  [           1:0][NW-1:0] ram_wr_en,
    input logic  [           1:0][NW-1:0] ram_rd_en,
    input logic                           rd_valid_q,
    input logic                           rd_half,
    input logic  [LLR_ADDR_W-1:0]         rd_addr_q,
    input logic                           trig_sys,
    input logic                           par_due,
    input logic                           init_busy,
    input logic                           sys_en,
    input logic                           req_valid,
    input logic                           req_seg,
    input logic                           req_slot,
    input logic  [    FOLD_W-1:0]         req_fold,
    input logic  [LLR_ADDR_W-1:0]         req_lane_word,
    input logic                           ld_valid,
    input step_t                          step,
    input logic                           deliver_valid,
    input logic                           deliver_seg,
    input logic  [           4:0]         deliver_row,
    input logic  [           1:0][   1:0] buf_tag
);

  localparam logic [1:0] HalfFree = 2'd0;
  localparam logic [1:0] HalfLoading = 2'd1;
  localparam logic [1:0] HalfDecoding = 2'd2;

  logic [1:0] state_of_write;
  logic [1:0] state_of_read;
  logic [1:0] state_of_release;

  assign state_of_write   = ingress_llrbuf_wr_half ? half_state_1 : half_state_0;
  assign state_of_read    = rd_half ? half_state_1 : half_state_0;
  assign state_of_release = iterctl_llrbuf_release_half ? half_state_1 : half_state_0;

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
  // Ownership
  // ===========================================================================

  a_claim_free :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_llrbuf_claim |-> llrbuf_ingress_free);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!checks_on)
    iterctl_llrbuf_release |-> (state_of_release != HalfFree));

  a_write_loading :
  assert property (@(posedge clk) disable iff (!checks_on)
    ingress_llrbuf_wr_valid |-> (state_of_write == HalfLoading));

  a_read_decoding :
  assert property (@(posedge clk) disable iff (!checks_on)
    rd_valid_q |-> (state_of_read == HalfDecoding));

  // ===========================================================================
  // Macro access
  // ===========================================================================

  a_one_access :
  assert property (@(posedge clk) disable iff (!checks_on) (ram_wr_en & ram_rd_en) == '0);

  a_one_request :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(trig_sys && par_due) && !(init_busy && (trig_sys || par_due)));

  // the tail stands in only for the last row of a word in the segment's direction
  logic [1:0] deliver_slot_used;
  logic       deliver_tail;

  assign deliver_slot_used = {1'b1, sys_en};
  assign deliver_tail = ((buf_tag[deliver_seg][0] != deliver_row[4]) && deliver_slot_used[0])
                        || ((buf_tag[deliver_seg][1] != deliver_row[4]) && deliver_slot_used[1]);

  a_tail_last_row :
  assert property (@(posedge clk) disable iff (!checks_on)
    deliver_valid && deliver_tail |-> deliver_row[3:0] == (deliver_seg ? 4'hF : 4'h0));

  // ===========================================================================
  // Buffered words
  // ===========================================================================

  // Every delivered row must sit in the buffered word of its segment and slot,
  // or be the last row of the word before it, kept as the tail
  localparam int LaneWords = ROWS / WORD_ROWS;
  localparam int DeliverDelay = IN_LAT - 1;

  int    rd_word;
  int    rd_seg;
  int    rd_slot;
  int    ld_word;
  int    ld_seg;
  int    ld_slot;
  int    buf_word     [           2] [2];
  int    buf_tail_word[           2] [2];
  step_t step_d       [DeliverDelay];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word <= -1;
      ld_word <= -1;
      foreach (buf_word[seg, slot]) begin
        buf_word[seg][slot]      <= -1;
        buf_tail_word[seg][slot] <= -1;
      end
      foreach (step_d[stage]) step_d[stage] <= '0;
    end else begin
      rd_word <= req_valid ? int'(req_fold) * LaneWords + int'(req_lane_word) : -1;
      rd_seg  <= int'(req_seg);
      rd_slot <= int'(req_slot);
      ld_word <= rd_word;
      ld_seg  <= rd_seg;
      ld_slot <= rd_slot;
      if (checks_on && ld_valid) begin
        a_load_requested :
        assert (ld_word >= 0)
        else $error("word load without a request");
        buf_word[ld_seg][ld_slot]      <= ld_word;
        buf_tail_word[ld_seg][ld_slot] <= buf_word[ld_seg][ld_slot];
      end
      step_d[0] <= step;
      for (int stage = 1; stage < DeliverDelay; stage++) step_d[stage] <= step_d[stage-1];
    end
  end

  always @(posedge clk) begin
    if (checks_on && step_d[DeliverDelay-1].valid) begin
      step_t delivered;
      int    word;
      int    last_row;
      delivered = step_d[DeliverDelay-1];
      word      = int'(delivered.step) >> 4;
      last_row  = delivered.seg ? WORD_ROWS - 1 : 0;
      a_deliver_timing :
      assert (deliver_valid && (deliver_seg == delivered.seg)
              && (deliver_row == delivered.step[4:0]))
      else $error("delivery of step %0d out of time", delivered.step);
      for (int slot = 0; slot < 2; slot++) begin
        if (deliver_slot_used[slot]) begin
          a_deliver_word :
          assert ((word == buf_word[delivered.seg][slot])
                  || ((word == buf_tail_word[delivered.seg][slot])
                      && (int'(delivered.step[3:0]) == last_row)))
          else
            $error(
                "segment %0d step %0d slot %0d: word %0d buffered, %0d as tail",
                delivered.seg,
                delivered.step,
                slot,
                buf_word[delivered.seg][slot],
                buf_tail_word[delivered.seg][slot]
            );
        end
      end
    end
  end

  // ===========================================================================
  // Written words
  // ===========================================================================

  // A word may be read only after a write in the current ownership of its half
  bit written[2][NW][LLR_WORDS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (written[h, lane, addr]) written[h][lane][addr] <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        for (int lane = 0; lane < NW; lane++) begin
          if (checks_on && ram_rd_en[h][lane]) begin
            a_read_written :
            assert (written[h][lane][rd_addr_q])
            else $error("read of unwritten word: half %0d lane %0d addr %0d", h, lane, rd_addr_q);
          end
        end
      end
      if (ingress_llrbuf_claim) begin
        for (int lane = 0; lane < NW; lane++) begin
          for (int addr = 0; addr < LLR_WORDS; addr++) begin
            written[llrbuf_ingress_half][lane][addr] <= 1'b0;
          end
        end
      end
      if (ingress_llrbuf_wr_valid) begin
        written[ingress_llrbuf_wr_half][ingress_llrbuf_wr_lane][ingress_llrbuf_wr_addr] <= 1'b1;
      end
    end
  end

endmodule

bind dzg_llrbuf dzg_llrbuf_checker u_llrbuf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .llrbuf_ingress_free(llrbuf_ingress_free),
    .llrbuf_ingress_half(llrbuf_ingress_half),
    .ingress_llrbuf_claim(ingress_llrbuf_claim),
    .ingress_llrbuf_wr_valid(ingress_llrbuf_wr_valid),
    .ingress_llrbuf_wr_half(ingress_llrbuf_wr_half),
    .ingress_llrbuf_wr_lane(ingress_llrbuf_wr_lane),
    .ingress_llrbuf_wr_addr(ingress_llrbuf_wr_addr),
    .iterctl_llrbuf_release(iterctl_llrbuf_release),
    .iterctl_llrbuf_release_half(iterctl_llrbuf_release_half),
    .half_state_0(half_state_q[0]),
    .half_state_1(half_state_q[1]),
    .ram_wr_en(ram_wr_en),
    .ram_rd_en(ram_rd_en),
    .rd_valid_q(rd_valid_q),
    .rd_half(llr_half_q),
    .rd_addr_q(rd_addr_q),
    .trig_sys(trig_req.valid && sys_en_q),
    .par_due(par_delay_q[1].valid),
    .init_busy(init_q != '0),
    .sys_en(sys_en_q),
    .req_valid(req.valid),
    .req_seg(req.seg),
    .req_slot(req.slot),
    .req_fold(req.place.fold),
    .req_lane_word(LLR_ADDR_W'(req.place.lane_word)),
    .ld_valid(ld_load_q.valid),
    .step(sched_all_step),
    .deliver_valid(deliver_last.valid),
    .deliver_seg(deliver_last.seg),
    .deliver_row(deliver_last.row),
    .buf_tag(buf_tag_q)
);
