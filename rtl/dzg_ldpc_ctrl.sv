// =============================================================================
// dzg_ldpc_ctrl.sv : LDPC job sequencing and edge issue
// =============================================================================

module dzg_ldpc_ctrl
  import dzg_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       ingress_ctrl_desc_valid,
    output logic       ctrl_ingress_desc_ready,
    input  ldpc_desc_t ingress_ctrl_desc,

    output logic                          ctrl_graph_valid,
    output ldpc_graph_job_t               ctrl_graph_job,
    output ldpc_edge_t                    ctrl_graph_edge,
    input  logic                          graph_ctrl_valid,
    input  ldpc_edge_t                    graph_ctrl_edge,
    output logic                          ctrl_graph_deg_bg,
    output logic            [LAYER_W-1:0] ctrl_graph_deg_layer,
    input  logic            [ EDGE_W-1:0] graph_ctrl_deg,

    output logic             ctrl_appmem_early_valid,
    output logic             ctrl_appmem_early_bank,
    output logic [COL_W-1:0] ctrl_appmem_early_col,
    output logic             ctrl_appmem_rd_valid,
    output logic             ctrl_appmem_rd_bank,
    output logic [COL_W-1:0] ctrl_appmem_rd_col,

    output logic               ctrl_shift_valid,
    output logic [SHIFT_W-1:0] ctrl_shift_delta,
    output logic [    Z_W-1:0] ctrl_shift_z,

    output logic       ctrl_cnu_early_valid,
    output ldpc_edge_t ctrl_cnu_early_edge,
    output logic       ctrl_cnu_valid,
    output ldpc_edge_t ctrl_cnu_edge,
    output ldpc_ctx_t  ctrl_cnu_ctx          [2],
    output logic       ctrl_cnu_verdict_valid,
    output logic       ctrl_cnu_verdict_drop,

    input logic            cnu_ctrl_write_valid,
    input ldpc_write_evt_t cnu_ctrl_write,
    input logic            cnu_ctrl_layer_valid,
    input ldpc_layer_evt_t cnu_ctrl_layer,

    output logic          ctrl_egress_valid,
    input  logic          egress_ctrl_ready,
    output ldpc_job_end_t ctrl_egress_job,

    output logic ctrl_regs_busy
);

  // ===========================================================================
  // Links between the parts
  // ===========================================================================

  logic       [1:0]                     job_fetch_waiting;
  logic                                 job_fetch_start_valid;
  logic                                 job_fetch_start_bank;
  logic       [1:0]                     job_fetch_bg;
  logic       [1:0][         SET_W-1:0] job_fetch_set;
  logic       [1:0][           Z_W-1:0] job_fetch_z;
  logic       [1:0][       LAYER_W-1:0] job_fetch_m;
  logic       [1:0][        ITER_W-1:0] job_fetch_max_iter;
  logic       [1:0]                     job_fetch_stop;

  logic                                 fetch_issue_valid;
  ldpc_edge_t                           fetch_issue_edge;
  logic                                 fetch_issue_job_first;
  logic                                 fetch_issue_job_last;
  logic                                 fetch_issue_iter_end;
  logic                                 issue_fetch_pop;
  logic                                 issue_fetch_flush;

  logic                                 job_issue_clear_valid;
  logic                                 job_issue_clear_bank;
  logic       [1:0][           Z_W-1:0] job_issue_z;
  logic       [1:0]                     job_issue_verdict_valid;
  logic       [1:0]                     job_issue_verdict_pass;
  logic                                 issue_job_valid;
  logic                                 issue_job_bank;
  logic                                 issue_job_first;
  logic                                 issue_job_last;
  logic                                 issue_job_layer_last;
  logic                                 issue_job_flush;
  logic                                 issue_job_flush_bank;
  logic       [1:0]                     issue_job_idle;
  logic       [1:0][KB_MAX*SHIFT_W-1:0] issue_job_rot;

  // ===========================================================================
  // Descriptors, banks and job end
  // ===========================================================================

  dzg_ldpc_ctrl_job u_job (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_ctrl_desc_valid(ingress_ctrl_desc_valid),
      .ctrl_ingress_desc_ready(ctrl_ingress_desc_ready),
      .ingress_ctrl_desc      (ingress_ctrl_desc),
      .job_fetch_waiting      (job_fetch_waiting),
      .job_fetch_start_valid  (job_fetch_start_valid),
      .job_fetch_start_bank   (job_fetch_start_bank),
      .job_fetch_bg           (job_fetch_bg),
      .job_fetch_set          (job_fetch_set),
      .job_fetch_z            (job_fetch_z),
      .job_fetch_m            (job_fetch_m),
      .job_fetch_max_iter     (job_fetch_max_iter),
      .job_fetch_stop         (job_fetch_stop),
      .job_issue_clear_valid  (job_issue_clear_valid),
      .job_issue_clear_bank   (job_issue_clear_bank),
      .job_issue_z            (job_issue_z),
      .job_issue_verdict_valid(job_issue_verdict_valid),
      .job_issue_verdict_pass (job_issue_verdict_pass),
      .issue_job_valid        (issue_job_valid),
      .issue_job_bank         (issue_job_bank),
      .issue_job_first        (issue_job_first),
      .issue_job_last         (issue_job_last),
      .issue_job_layer_last   (issue_job_layer_last),
      .issue_job_flush        (issue_job_flush),
      .issue_job_flush_bank   (issue_job_flush_bank),
      .issue_job_idle         (issue_job_idle),
      .issue_job_rot          (issue_job_rot),
      .ctrl_cnu_ctx           (ctrl_cnu_ctx),
      .cnu_ctrl_write_valid   (cnu_ctrl_write_valid),
      .cnu_ctrl_write_bank    (cnu_ctrl_write.bank),
      .cnu_ctrl_layer_valid   (cnu_ctrl_layer_valid),
      .cnu_ctrl_layer         (cnu_ctrl_layer),
      .ctrl_egress_valid      (ctrl_egress_valid),
      .egress_ctrl_ready      (egress_ctrl_ready),
      .ctrl_egress_job        (ctrl_egress_job),
      .ctrl_regs_busy         (ctrl_regs_busy)
  );

  // ===========================================================================
  // Edge requests
  // ===========================================================================

  dzg_ldpc_ctrl_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_fetch_waiting    (job_fetch_waiting),
      .job_fetch_start_valid(job_fetch_start_valid),
      .job_fetch_start_bank (job_fetch_start_bank),
      .job_fetch_bg         (job_fetch_bg),
      .job_fetch_set        (job_fetch_set),
      .job_fetch_z          (job_fetch_z),
      .job_fetch_m          (job_fetch_m),
      .job_fetch_max_iter   (job_fetch_max_iter),
      .job_fetch_stop       (job_fetch_stop),
      .ctrl_graph_valid     (ctrl_graph_valid),
      .ctrl_graph_job       (ctrl_graph_job),
      .ctrl_graph_edge      (ctrl_graph_edge),
      .graph_ctrl_valid     (graph_ctrl_valid),
      .graph_ctrl_edge      (graph_ctrl_edge),
      .ctrl_graph_deg_bg    (ctrl_graph_deg_bg),
      .ctrl_graph_deg_layer (ctrl_graph_deg_layer),
      .graph_ctrl_deg       (graph_ctrl_deg),
      .fetch_issue_valid    (fetch_issue_valid),
      .fetch_issue_edge     (fetch_issue_edge),
      .fetch_issue_job_first(fetch_issue_job_first),
      .fetch_issue_job_last (fetch_issue_job_last),
      .fetch_issue_iter_end (fetch_issue_iter_end),
      .issue_fetch_pop      (issue_fetch_pop),
      .issue_fetch_flush    (issue_fetch_flush)
  );

  // ===========================================================================
  // Issue, scoreboards and rotation
  // ===========================================================================

  dzg_ldpc_ctrl_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fetch_issue_valid      (fetch_issue_valid),
      .fetch_issue_edge       (fetch_issue_edge),
      .fetch_issue_job_first  (fetch_issue_job_first),
      .fetch_issue_job_last   (fetch_issue_job_last),
      .fetch_issue_iter_end   (fetch_issue_iter_end),
      .issue_fetch_pop        (issue_fetch_pop),
      .issue_fetch_flush      (issue_fetch_flush),
      .job_issue_clear_valid  (job_issue_clear_valid),
      .job_issue_clear_bank   (job_issue_clear_bank),
      .job_issue_z            (job_issue_z),
      .job_issue_verdict_valid(job_issue_verdict_valid),
      .job_issue_verdict_pass (job_issue_verdict_pass),
      .issue_job_valid        (issue_job_valid),
      .issue_job_bank         (issue_job_bank),
      .issue_job_first        (issue_job_first),
      .issue_job_last         (issue_job_last),
      .issue_job_layer_last   (issue_job_layer_last),
      .issue_job_flush        (issue_job_flush),
      .issue_job_flush_bank   (issue_job_flush_bank),
      .issue_job_idle         (issue_job_idle),
      .issue_job_rot          (issue_job_rot),
      .ctrl_appmem_early_valid(ctrl_appmem_early_valid),
      .ctrl_appmem_early_bank (ctrl_appmem_early_bank),
      .ctrl_appmem_early_col  (ctrl_appmem_early_col),
      .ctrl_appmem_rd_valid   (ctrl_appmem_rd_valid),
      .ctrl_appmem_rd_bank    (ctrl_appmem_rd_bank),
      .ctrl_appmem_rd_col     (ctrl_appmem_rd_col),
      .ctrl_shift_valid       (ctrl_shift_valid),
      .ctrl_shift_delta       (ctrl_shift_delta),
      .ctrl_shift_z           (ctrl_shift_z),
      .ctrl_cnu_early_valid   (ctrl_cnu_early_valid),
      .ctrl_cnu_early_edge    (ctrl_cnu_early_edge),
      .ctrl_cnu_valid         (ctrl_cnu_valid),
      .ctrl_cnu_edge          (ctrl_cnu_edge),
      .ctrl_cnu_verdict_valid (ctrl_cnu_verdict_valid),
      .ctrl_cnu_verdict_drop  (ctrl_cnu_verdict_drop),
      .cnu_ctrl_write_valid   (cnu_ctrl_write_valid),
      .cnu_ctrl_write         (cnu_ctrl_write),
      .cnu_ctrl_layer_valid   (cnu_ctrl_layer_valid)
  );

endmodule
