# =============================================================================
# release.sby : traceback buffer and payload half free bounds
# =============================================================================

# The order harness (sched and egress at N_MAX = 32, P = 4, with its
# abstract ingress and list) with the output ready in every cycle. Its
# proved checks and helpers, from order.sby, are assumed here.
#
# prove: a traceback buffer is freed K + 2 cycles after its trace start and
# a payload half ceil(A / 64) cycles after its first payload beat, and no
# counter goes past that, with the release helpers, by 1-induction (about
# 20 s).

[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_release_formal -F release_files.f
prep -top dzg_polar_release_formal
chformal -assert2assume dzg_polar_order_formal
chformal -cover -remove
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
dv/polar/formal/dzg_polar_release_formal.sv
dv/polar/formal/release_files.f
