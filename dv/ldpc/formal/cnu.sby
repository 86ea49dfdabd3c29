# =============================================================================
# cnu.sby : LDPC cnu V2C FIFO, record queue and write order proofs
# =============================================================================

# Edge tags enter at E2 from an abstract issue that keeps the limits of ctrl
# (EDGES_INFLIGHT edges and LAYERS_INFLIGHT layers outstanding, 3 to DEG_MAX
# edges a layer, one speculative layer at a time). The verdict comes after
# the speculative layer has left E2 and no later than the first edge of the
# layer after it, as ctrl sends it. APP data, records and context are free.
# bmc_full: every check to depth 24. bmc_ci: the same to depth 14, per landing.
# pdr: every check, unbounded by pdr.
# cover: a full V2C FIFO, a full record queue and a dropped layer.

[tasks]
bmc_full bmc
bmc_ci bmc
pdr
cover

[options]
bmc: mode bmc
bmc_full: depth 24
bmc_ci: depth 14
pdr: mode prove
pdr: timeout 900
cover: mode cover
cover: depth 80

[engines]
bmc: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DDZG_LDPC_ZMAX=4 -DFORMAL --top dzg_ldpc_cnu_formal -F cnu_files.f
prep -top dzg_ldpc_cnu_formal

[files]
rtl/dzg_ldpc_pkg.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_ram_sp_wide.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeram7_64x256.sv
rtl/dzg_ldpc_cnu_add.sv
rtl/dzg_ldpc_cnu_v2c.sv
rtl/dzg_ldpc_cnu_rec.sv
rtl/dzg_ldpc_cnu_upd.sv
rtl/dzg_ldpc_cnu.sv
dv/ldpc/formal/dzg_ldpc_cnu_formal.sv
dv/ldpc/formal/cnu_files.f
