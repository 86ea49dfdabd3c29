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
# abs_bmc: every check to depth 34. The first good job reaches egress at step
# 32 (c_good_job_out), so the depth carries one whole job.
# abs_ci: the same to depth 12, per landing, no whole job.
# abs_pdr: every check, unbounded by pdr.
# real_bmc: every check with the real table, bounded, no whole job at 40.

[tasks]
abs_bmc abs bmc
abs_ci abs bmc
abs_pdr abs pdr
real_bmc real bmc
abs_cover abs cover
real_cover real cover

[options]
bmc: mode bmc
cover: mode cover
pdr: mode prove
abs_bmc: depth 34
abs_ci: depth 12
real_bmc: depth 40
cover: depth 40
pdr: timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
pdr: abc pdr

[script]
abs: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=0 -G M_LIMIT=4 -G ITER_LIMIT=2 -G DEG_LIMIT=4 -F ctrl_files.f
real: read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_ctrl_formal -G GRAPH_REAL=1 -G M_LIMIT=4 -G ITER_LIMIT=1 -F ctrl_files.f
prep -top dzg_ldpc_ctrl_formal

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
