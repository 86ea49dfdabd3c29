// =============================================================================
// dzg_siso_bmu.sv : branch metric inputs of one step
// =============================================================================

module dzg_siso_bmu
  import dzg_pkg::*;
#(
    parameter int BM_W = 8
) (
    input  logic                    clk,
    input  logic                    bmu_in_valid,
    input  logic                    cfg_first_of_job,
    input  ext_word_t               xbar_siso_rd_data,
    input  logic signed [LLR_W-1:0] llrbuf_siso_sys,
    input  logic signed [LLR_W-1:0] llrbuf_siso_par,
    output logic signed [ BM_W-1:0] bmu_out_sys,
    output logic signed [ BM_W-1:0] bmu_out_par,
    output logic signed [ BM_W-1:0] bmu_out_both,
    output logic signed [LLR_W-1:0] bmu_out_ls,
    output logic                    bmu_out_hard_prev
);

  logic signed [LLR_W-1:0] ls;
  logic signed [EXT_W-1:0] la;
  logic signed [ BM_W-1:0] bm_sys;

  // The first half-iteration of a job takes Ls from the channel and La = 0
  always_comb begin
    ls     = cfg_first_of_job ? llrbuf_siso_sys : xbar_siso_rd_data.sys;
    la     = cfg_first_of_job ? '0 : xbar_siso_rd_data.ext;
    bm_sys = BM_W'(ls) + BM_W'(la);
  end

  always_ff @(posedge clk) begin
    if (bmu_in_valid) begin
      bmu_out_sys       <= bm_sys;
      bmu_out_par       <= BM_W'(llrbuf_siso_par);
      bmu_out_both      <= bm_sys + BM_W'(llrbuf_siso_par);
      bmu_out_ls        <= ls;
      bmu_out_hard_prev <= xbar_siso_rd_data.hard;
    end
  end

endmodule
