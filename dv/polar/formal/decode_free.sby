# =============================================================================
# decode_free.sby : channel bank and map free bound
# =============================================================================

# The walk harness (sched alone at N_MAX = 32, L_MAX = 2, P = 4, with a
# legal map fixed for each job). Its proved checks and helpers, from
# walk.sby, are assumed here.
#
# prove: the bank and the map of a decoded job are freed by the cycle D
# after its decode start, where D is the job's operation cycles by the cost
# table plus the three cycles of the job end, and the counter since the
# decode start never passes D, with the decode helper, by 1-induction
# (about ten minutes).

[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_decode_free_formal -F decode_free_files.f
prep -top dzg_polar_decode_free_formal
chformal -assert2assume dzg_polar_walk_formal
chformal -cover -remove

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_sched.sv
dv/polar/formal/dzg_polar_walk_formal.sv
dv/polar/formal/dzg_polar_decode_free_formal.sv
dv/polar/formal/decode_free_files.f
