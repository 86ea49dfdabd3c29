# =============================================================================
# ptr.sby : stage copy pointer table proofs
# =============================================================================

# Stage operations and forks are free in every cycle, except that no fork
# comes in the cycle of a stage operation (the walk's gap after an
# information leaf) and every stage is below the root. Fork parents are any
# slot, which covers every survivor choice of list.
# l2, l4: one-hot pointers, own copy after a stage operation, and pointers
# equal to the lineage of the LLRs, by 1-induction at N_MAX = 32.

[tasks]
l2
l4

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
l2: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_ptr_formal -F ptr_files.f
l4: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=4 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_ptr_formal -F ptr_files.f
prep -top dzg_polar_ptr_formal

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_pe_ptr.sv
dv/polar/formal/dzg_polar_ptr_formal.sv
dv/polar/formal/ptr_files.f
