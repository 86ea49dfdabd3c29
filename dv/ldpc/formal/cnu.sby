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
# bmc_ci: every check to depth 14, per landing.
# prove: FIFO, record queue, event and write order checks with their helpers,
# by one-step induction. The tag FIFO is mapped to flops, which the solver
# handles far better than an array.
# bmc_full: every check to depth 23.
# bmc_job: the checks left out of prove, to depth 34.
# cover: a full V2C FIFO, a full record queue and a dropped layer.
# job_cover: the depth at which two rounds of the smallest layer sequence
# have been written.

[tasks]
bmc_ci bmc
prove
bmc_full bmc
bmc_job bmc
cover
job_cover

[options]
bmc: mode bmc
bmc_ci: depth 14
bmc_full: depth 23
bmc_job: depth 34
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 80
job_cover: mode cover
job_cover: depth 40

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
job_cover: smtbmc bitwuzla

[script]
read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_cnu_formal -F cnu_files.f
prep -top dzg_ldpc_cnu_formal
prove: select -set keep c:f_* c:f_verdict_* c:f_spec_* c:f_issue_open c:f_wb_no_overflow c:f_read_not_pending %u %u %u %u %d
prove: chformal -assert -remove @keep %n
prove: memory_map
prove: opt -fast
bmc_job: chformal -assert -remove c:f_* c:f_verdict_single c:f_wb_no_overflow c:f_read_not_pending %u %u %d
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
