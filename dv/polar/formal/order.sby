# =============================================================================
# order.sby : job order proofs around sched and egress
# =============================================================================

# sched and egress at N_MAX = 32, P = 4, without soft reset. Each
# job's tag is its sequence number. Headers, load reports (as in walk.sby),
# map answers and output ready are free. The abstract list writes one traceback row per
# information leaf and the result record two cycles after the job end, with
# the job's sequence number as metric, rank and CRC flag. The traceback
# buffers and payload halves are cut points, because no check reads their
# data.
#
# prove: status beats in take order with their tags, error codes, list sizes
# and result records, one payload beat per decoded job, output hold and tlast,
# at most twelve jobs in flight, and no traceback buffer taking rows or a
# record while egress holds it, with the job chain, load and buffer helpers,
# by 1-induction (about 20 s).
# prove_l4: the same at L_MAX = 4.

[tasks]
prove l2
prove_l4 l4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
l2: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_order_formal -F order_files.f
l4: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=4 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_order_formal -F order_files.f
prep -top dzg_polar_order_formal
flatten
cutpoint t:$mem_v2 n:*half_q n:*u_macro.mem %u %i

[files]
rtl/dzg_polar_pkg.sv
dv/macros/fakeram7_64x25.sv
rtl/dzg_ram_sp.sv
rtl/dzg_polar_tb_ram.sv
rtl/dzg_beat_packer.sv
rtl/dzg_polar_sched.sv
rtl/dzg_polar_egress_trace.sv
rtl/dzg_polar_egress_tbufs.sv
rtl/dzg_polar_egress_send.sv
rtl/dzg_polar_egress.sv
dv/polar/formal/dzg_polar_order_formal.sv
dv/polar/formal/order_files.f
