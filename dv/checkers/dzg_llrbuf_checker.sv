// =============================================================================
// dzg_llrbuf_checker.sv : LLR buffer ownership and access invariants
// =============================================================================

module dzg_llrbuf_checker
  import dzg_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          llrbuf_ingress_free,
    input logic                          llrbuf_ingress_half,
    input logic                          ingress_llrbuf_claim,
    input logic                          ingress_llrbuf_wr_valid,
    input logic                          ingress_llrbuf_wr_half,
    input logic [    LANE_W-1:0]         ingress_llrbuf_wr_lane,
    input logic [LLR_ADDR_W-1:0]         ingress_llrbuf_wr_addr,
    input logic                          iterctl_llrbuf_release,
    input logic                          iterctl_llrbuf_release_half,
    input logic [           1:0]         half_state_0,
    input logic [           1:0]         half_state_1,
    input logic [           1:0][NW-1:0] ram_wr_en,
    input logic [           1:0][NW-1:0] ram_rd_en,
    input logic                          rd_valid_q,
    input logic                          rd_half,
    input logic [LLR_ADDR_W-1:0]         rd_addr_q,
    input logic                          trig_sys,
    input logic                          par_due,
    input logic                          init_busy,
    input logic                          deliver_valid,
    input logic                          deliver_tail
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

  // ===========================================================================
  // Ownership
  // ===========================================================================

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_llrbuf_claim |-> llrbuf_ingress_free);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    iterctl_llrbuf_release |-> (state_of_release != HalfFree));

  a_write_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_llrbuf_wr_valid |-> (state_of_write == HalfLoading));

  a_read_decoding :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid_q |-> (state_of_read == HalfDecoding));

  // ===========================================================================
  // Macro access
  // ===========================================================================

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_wr_en & ram_rd_en) == '0);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(trig_sys && par_due) && !(init_busy && (trig_sys || par_due)));

  a_tail_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_valid |-> !deliver_tail);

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
          if (ram_rd_en[h][lane]) begin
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
    .deliver_valid(deliver_last.valid),
    .deliver_tail               ((buf_tag_q[deliver_last.seg][0] != deliver_last.row[4] && sys_en_q
                                || buf_tag_q[deliver_last.seg][1] != deliver_last.row[4])
                               && deliver_last.row[3:0] != 4'hF)
);
