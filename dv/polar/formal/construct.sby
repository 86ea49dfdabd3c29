# =============================================================================
# construct.sby : map buffer ownership and job order proofs
# =============================================================================

# construct alone at N_MAX = 32, P = 4, L_MAX = 2. Descriptors are free
# within the legal headers and wait unchanged, and each tag is its sequence
# number. The abstract sched takes jobs at will and frees the maps it holds,
# oldest first, at any later cycle.
#
# prove: no map written outside its construction (so never while sched owns
# it), no map allocated before its free, maps allocated round robin in job
# order, and jobs leaving in sequence with their maps in turn, with the
# builder and queue helpers, by 1-induction (about 5 s).

[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_construct_formal -F construct_files.f
prep -top dzg_polar_construct_formal

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_table.sv
rtl/dzg_polar_construct_rom.sv
rtl/dzg_polar_construct_build.sv
rtl/dzg_polar_construct_map.sv
rtl/dzg_polar_construct.sv
dv/polar/formal/dzg_polar_construct_formal.sv
dv/polar/formal/construct_files.f
