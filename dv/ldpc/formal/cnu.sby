# =============================================================================
# cnu.sby : LDPC cnu V2C FIFO, record queue and write order proofs
# =============================================================================

# Edge tags enter at E2 from an abstract issue that keeps the limits of ctrl
# (EDGES_INFLIGHT edges and LAYERS_INFLIGHT layers outstanding, 3 to DEG_MAX
# edges a layer, one speculative layer at a time), with the early tag of each
# edge one cycle ahead. The verdict comes after the speculative layer has left
# E2 and no later than the first edge of the layer after it, as ctrl sends
# it. APP data, records and context are free.
#
# bmc_ci: every check and helper to depth 14, per landing.
# prove: FIFO, record queue, event and write order checks with their
# helpers, by one-step induction, per landing. The tag FIFO is mapped to
# flops, which the solver closes far faster than an array.
# prove_spec: the same with the verdict and write buffer checks and the
# helpers on speculative layers, which take about ten minutes.
# bmc_job: the record read check, whose induction is not attempted, to depth
# 34. The eighth layer event is reached at step 33, which carries two
# iterations of four layers of three edges.
# cover: a full V2C FIFO, a full record queue and a dropped layer. Its run
# time is not known, so it is left out of make ldpc-formal.
# job_cover: the eighth layer event.

[tasks]
bmc_ci bmc
prove induct
prove_spec induct
bmc_job bmc
cover
job_cover

[options]
bmc: mode bmc
bmc_ci: depth 14
bmc_job: depth 34
induct: mode prove
induct: depth 1
cover: mode cover
cover: depth 80
job_cover: mode cover
job_cover: depth 40

[engines]
bmc: smtbmc bitwuzla
induct: smtbmc bitwuzla
cover: smtbmc bitwuzla
job_cover: smtbmc bitwuzla

[script]
read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_cnu_formal -F cnu_files.f
prep -top dzg_ldpc_cnu_formal
prove: select -set keep c:f_* c:f_verdict_* c:f_spec_* c:f_issue_open c:f_wb_* c:f_read_not_pending %u %u %u %u %d
prove_spec: select -set keep c:f_* c:f_read_not_pending %d
induct: chformal -assert -remove @keep %n
induct: memory_map
induct: opt -fast
bmc_job: chformal -assert -remove c:f_* c:f_read_not_pending %d
job_cover: chformal -cover -remove c:c_two_rounds %n
job_cover: chformal -assert -remove

[files]
rtl/dzg_ldpc_pkg.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_ram_sp_wide.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeram7_64x256.sv
rtl/dzg_ldpc_cnu_add.sv
rtl/dzg_ldpc_cnu_v2c.sv
rtl/dzg_ldpc_cnu_fifo.sv
rtl/dzg_ldpc_cnu_rec.sv
rtl/dzg_ldpc_cnu_upd.sv
rtl/dzg_ldpc_cnu.sv
dv/ldpc/formal/dzg_ldpc_cnu_formal.sv
dv/ldpc/formal/cnu_files.f
