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
# bmc_full: every check to depth 23.
# fifo_pdr: V2C FIFO, record queue and record order checks with their
# helpers, by pdr. It does not close yet, so the task is left out of make
# ldpc-formal, and so is the cover task, whose run time is not known.
# cover: a full V2C FIFO, a full record queue and a dropped layer.

[tasks]
bmc_ci bmc
bmc_full bmc
fifo_pdr fifo
cover

[options]
bmc: mode bmc
bmc_ci: depth 14
bmc_full: depth 23
fifo: mode prove
fifo: timeout 900
cover: mode cover
cover: depth 80

[engines]
bmc: smtbmc bitwuzla
fifo: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_cnu_formal -F cnu_files.f
prep -top dzg_ldpc_cnu_formal
fifo: select -set keep c:f_fifo_* c:f_queue_* c:f_avail_bound c:f_write_after_record c:f_edges_* c:f_layers_* c:f_fill_count c:f_push_onehot c:f_pop_onehot c:f_head_copy c:f_window_lasts c:f_u1_has_record c:f_u2_has_record c:f_records_ahead
fifo: chformal -assert -remove @keep %n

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
