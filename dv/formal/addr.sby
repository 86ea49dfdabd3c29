# =============================================================================
# addr.sby : QPP addressing proofs at four workers
# =============================================================================

# d2_*: one D2 half-iteration from reset, job started and announced as early
# as allowed, every legal f1 and f2 of the K. Depth covers the close check.
# hi2_*: D1 then D2 or D2 then D1, across the handover between the two.
# free: any start and announcement delays, one half-iteration, K 40 to 64.
# free_pdr: the free task's valid and start-step checks, unbounded by pdr. The
# other checks did not close by pdr or by induction on d2_k40.

[tasks]
d2_k40 d2 bmc
d2_k48 d2 bmc
d2_k56 d2 bmc
d2_k64 d2 bmc
d2_k128 d2 bmc
hi2_k64 bmc
free bmc
free_pdr free pdr
cover_d2_k56 cover

[options]
bmc: mode bmc
cover: mode cover
pdr: mode prove
pdr: timeout 600
d2_k40: depth 132
d2_k48: depth 144
d2_k56: depth 156
d2_k64: depth 120
d2_k128: depth 120
hi2_k64: depth 200
free: depth 120
cover: depth 160

[engines]
bmc: smtbmc yices
cover: smtbmc yices
pdr: abc pdr

[script]
d2_k40: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=1 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
d2_k48: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=2 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
d2_k56: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=4 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
d2_k64: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=8 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
d2_k128: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=16 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
hi2_k64: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=8 -G FREE_TIMING=0 -G HALVES=2 -G CHECK_PI=0 -F addr_files.f
free: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=15 -G HALVES=1 -G CHECK_PI=0 -F addr_files.f
cover_d2_k56: read_slang -DDZG_NW=4 -DFORMAL --top dzg_addr_formal -G K_ALLOWED=4 -G FREE_TIMING=0 -G HALVES=1 -G FIRST_CODE=1 -G CHECK_PI=0 -F addr_files.f
prep -top dzg_addr_formal
pdr: chformal -assert -remove c:* c:f_rd_valid %d c:f_wr_valid %d c:f_start_step %d

[files]
rtl/dzg_pkg.sv
rtl/dzg_sched.sv
rtl/dzg_qpp_setup.sv
rtl/dzg_qpp_head.sv
rtl/dzg_qpp_lanes.sv
rtl/dzg_qpp.sv
dv/formal/dzg_formal_pkg.sv
dv/formal/dzg_addr_formal.sv
dv/formal/addr_files.f
