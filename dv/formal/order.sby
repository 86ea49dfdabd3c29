# =============================================================================
# order.sby : job order and progress proofs at four workers
# =============================================================================

# abs_*: scheduler events cut free, so a job takes any number of cycles and
# the progress bound is not checked. The _order variants leave out the half
# handover check so that a failure there does not hide the order properties.
# abs_smt_short also cuts the done delay of iterctl to 2 cycles, so that
# decoded jobs reach egress within a shallow depth.
# bmc and cover keep the real scheduler.

[tasks]
abs_smt abs smt
abs_smt_order abs smt
abs_pdr_order abs prove
abs_smt_short abs smt
abs_bmc3_short abs bmc3
bmc bmc
cover cover

[options]
prove: mode prove
smt: mode bmc
smt: depth 80
abs_smt_short: depth 48
bmc3: mode bmc
bmc3: depth 48
bmc: mode bmc
bmc: depth 240
cover: mode cover
cover: depth 240

[engines]
bmc3: abc bmc3
smt: smtbmc yices
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
abs_smt: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -F order_files.f
abs_smt_order: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -G CHECK_HALF=0 -F order_files.f
abs_pdr_order: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -G CHECK_HALF=0 -F order_files.f
abs_smt_short: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -G CHECK_HALF=0 -G HB_LATENCY=2 -F order_files.f
abs_bmc3_short: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -G CHECK_HALF=0 -G HB_LATENCY=2 -F order_files.f
bmc: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -F order_files.f
cover: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -F order_files.f
prep -top dzg_order_formal
# hard-bit content is free: the bits of a chunk are cut, so the bit store drops out
cutpoint w:u_egress.chunk_shifted_s1
# so is the CRC remainder; its busy flag, which paces the status beat, is kept
cutpoint w:u_egress.crc_pack_remainder
abs: cutpoint w:u_iterctl.sched_pre_ok w:u_iterctl.sched_launch w:u_iterctl.sched_last_out w:u_iterctl.sched_landed
opt_clean

[files]
rtl/dzg_pkg.sv
rtl/dzg_iterctl.sv
rtl/dzg_sched.sv
rtl/dzg_egress_crc.sv
rtl/dzg_egress_out.sv
rtl/dzg_egress.sv
dv/formal/dzg_order_formal.sv
dv/formal/order_files.f
