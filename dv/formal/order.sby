# =============================================================================
# order.sby : job order proofs around iterctl and egress
# =============================================================================

# The scheduler events are cut points, so a job spends any number of cycles
# in the decode core. Hard-bit writes, QPP and tail readiness and the CRC
# verdict are free inputs of the harness.
# prove: every property and the auxiliary invariants, by 1-induction.
# cover: three status beats, the third from a decoded job of two data beats.
# The cover cuts the done delay of iterctl to 2 cycles to stay shallow. It
# writes witness files only, because the VCD traces took three quarters of its
# run time. The sim command of Yosys (sim -r) replays a witness into a VCD.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 900
cover: mode cover
cover: depth 40
cover: timeout 1800
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -F order_files.f
cover: read_slang -DDZG_NW=4 -DFORMAL --top dzg_order_formal -G SCHED_FREE=1 -G HB_LATENCY=2 -F order_files.f
prep -top dzg_order_formal
# hard-bit content is free: the bits of a chunk are cut, so the bit store drops out
cutpoint w:u_egress.chunk_shifted_s1
# so is the CRC remainder; its busy flag, which paces the status beat, is kept
cutpoint w:u_egress.crc_pack_remainder
cutpoint w:u_iterctl.sched_pre_ok w:u_iterctl.sched_launch w:u_iterctl.sched_last_out w:u_iterctl.sched_landed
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
