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
# abs_ci: every check to depth 12, per landing, no whole job.
# abs_bmc: every check to depth 16 by bmc3, no whole job.
# abs_sb_prove: scoreboard, early requests, edge limit and flight checks with
# their helpers, by 1-induction. The flight queue is the full 64 here, so the
# edge limit bounds it without any degree argument. The induction step does
# not close yet, so the task is left out of make ldpc-formal.
# abs_cover: a whole good job reaches egress at step 32 (c_good_job_out).
# real_ci: every check with the real table to depth 10, no whole job.

[tasks]
abs_ci abs bmc
abs_bmc bmc3
abs_sb_prove sb
abs_cover cover
real_ci real bmc

[options]
bmc: mode bmc
bmc3: mode bmc
sb: mode prove
cover: mode cover
abs_ci: depth 12
abs_bmc: depth 16
sb: depth 1
abs_cover: depth 33
real_ci: depth 10

[engines]
bmc: smtbmc bitwuzla
bmc3: abc bmc3
sb: smtbmc bitwuzla
cover: smtbmc yices

[script]
abs: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=4 -F ctrl_files.f
abs_bmc: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=3 -F ctrl_files.f
cover: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=3 -F ctrl_files.f
sb: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=3 -G FLIGHT_DEPTH=64 -F ctrl_files.f
real: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=1 -G M_LIMIT=4 -G ITER_LIMIT=1 -G FLIGHT_DEPTH=64 -F ctrl_files.f
prep -top dzg_ldpc_ctrl_formal
sb: select -set keep c:f_issue_* c:f_write_* c:f_pending_count c:f_early_* c:f_edges_limit c:f_edges_full_* c:f_flight_* c:f_held_* c:f_head_pending c:f_cols_in_range c:f_fetch_*
sb: chformal -assert -remove @keep %n
# Covers beyond one job need more than 33 steps, and the checks are left to
# the bounded tasks
cover: chformal -cover -remove c:c_second_iteration c:c_stopped_job_out c:c_edges_full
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
