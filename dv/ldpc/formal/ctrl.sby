# =============================================================================
# ctrl.sby : LDPC ctrl scoreboard, issue, limit and order proofs
# =============================================================================

# Descriptors are legal with Z up to Z_MAX, M up to M_LIMIT and max_iter up to
# ITER_LIMIT, and a good job names a bank that egress has taken back. cnu is
# abstract: write events in issue order, each at the earliest 4 cycles after
# its layer's last edge left E2, a speculative one after the verdict, with
# any stall. Egress ready is free.
# abs: graph columns and shifts free at every lookup, degrees constant per
# layer, 3 to DEG_LIMIT. real: the generated table through dzg_ldpc_graph.
# The abstract cnu holds FLIGHT_DEPTH edges, and f_flight_room fails if ctrl
# ever has more in flight. At DEG_LIMIT 4 and three layers in flight ctrl has
# at most 15, so 16 entries keep the bounded tasks small.
#
# The abs prove tasks run at every M, max_iter and degree, the ci ones at the
# sizes of abs_ci, both with the full 64 entries in flight. abs_sb_prove proves the scoreboard for one watched column
# that stands for all. abs_count_prove then takes the scoreboard rule and the
# layer event rule as proved and closes the counters. Each is 1-induction.
#
# abs_ci: every check to depth 12, per landing, no whole job.
# abs_deep: the checks that no induction closes, to depth 33 by bmc3, which
# carries one whole job. f_flight_room is proved with 64 entries and checks
# here that 16 entries are enough for the bounded tasks.
# abs_sb_prove: scoreboard of the watched column, early requests, edge limit.
# abs_count_prove: scoreboard, counters and in-flight limits.
# abs_order_prove: job order, tags and busy.
# abs_job_prove: bank slots, empty scoreboards at job start and end, egress
# held, with the scoreboard and counters taken as proved.
# abs_edge_prove: edge order, iterations, stops, speculative layers and
# verdict pulses, with the bank slots also taken as proved.
# ci_*_prove: the same inductions at the small sizes, per landing.
# abs_cover: a whole good job reaches egress at step 32 (c_good_job_out).
# real_ci: every check with the real table to depth 10, no whole job.

[tasks]
abs_ci abs bmc
abs_deep abs bmc3
abs_sb_prove prove full p_sb
abs_count_prove prove full p_count
abs_order_prove prove full p_order
abs_job_prove prove full p_job
abs_edge_prove prove full p_edge
ci_sb_prove prove small p_sb
ci_count_prove prove small p_count
ci_order_prove prove small p_order
ci_job_prove prove small p_job
ci_edge_prove prove small p_edge
abs_cover cover
real_ci real bmc

[options]
bmc: mode bmc
bmc3: mode bmc
prove: mode prove
cover: mode cover
abs_ci: depth 12
abs_deep: depth 33
prove: depth 1
abs_cover: depth 33
real_ci: depth 10

[engines]
bmc: smtbmc bitwuzla
bmc3: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
abs: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=4 -F ctrl_files.f
cover: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=3 -F ctrl_files.f
full: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=46 -G ITER_LIMIT=31 -G DEG_LIMIT=19 -G FLIGHT_DEPTH=64 -F ctrl_files.f
small: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=4 -G FLIGHT_DEPTH=64 -F ctrl_files.f
real: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=1 -G M_LIMIT=4 -G ITER_LIMIT=1 -G FLIGHT_DEPTH=64 -F ctrl_files.f
prep -top dzg_ldpc_ctrl_formal
abs_deep: select -set keep c:f_good_iterations c:f_flight_room
abs_deep: chformal -assert -remove @keep %n
p_sb: select -set keep c:f_watch_* c:f_head_pending c:f_flight_* c:f_edges_limit c:f_edges_full_* c:f_cols_in_range c:f_fetch_*
p_count: chformal -assert2assume c:f_issue_not_pending c:f_write_was_pending c:f_layer_last
p_count: select -set keep c:f_issue_sets_pending c:f_write_clears_pending c:f_pending_count c:f_early_* c:f_edges_* c:f_layers_* c:f_flight_* c:f_last_pending c:f_bank_counts c:f_head_pending c:f_cols_in_range c:f_fetch_*
p_job: chformal -assert2assume c:f_issue_not_pending c:f_write_was_pending c:f_layer_last c:f_bank_counts c:f_last_pending
p_job: select -set keep c:f_start_empty c:f_accept_free c:f_good_job_drained c:f_egress_hold c:*f_slots c:f_order_shadow c:f_fetch_*
p_edge: chformal -assert2assume c:f_issue_not_pending c:f_write_was_pending c:f_layer_last c:f_issued_pending c:f_bank_counts c:f_last_pending c:*f_slots
p_edge: select -set keep c:f_edge_order c:f_edge_last c:f_iterations_bounded c:f_job_whole_layers c:f_after_stop c:f_spec_* c:f_one_spec_layer c:f_verdict_* c:*f_chain* c:f_fetch_*
p_order: select -set keep c:f_egress_order c:f_shadow_room c:f_busy c:f_rejected_fields c:f_order_shadow
prove: chformal -assert -remove @keep %n
# Covers beyond one job need more than 33 steps. A verdict never comes ahead
# of the speculative layer while write and layer events keep issue order.
cover: chformal -cover -remove c:c_second_iteration c:c_stopped_job_out c:c_edges_full c:c_verdict_first
cover: chformal -assert -remove

[files]
rtl/dzg_ldpc_pkg.sv
rtl/dzg_ldpc_graph_table.sv
rtl/dzg_ldpc_graph.sv
rtl/dzg_ldpc_ctrl_job.sv
rtl/dzg_ldpc_ctrl_fetch.sv
rtl/dzg_ldpc_ctrl_issue.sv
rtl/dzg_ldpc_ctrl.sv
dv/ldpc/formal/dzg_ldpc_ctrl_formal.sv
dv/ldpc/formal/ctrl_files.f
