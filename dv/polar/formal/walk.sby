# =============================================================================
# walk.sby : sched tree walk, decode time and buffer order proofs
# =============================================================================

# sched alone at N_MAX = 32, L_MAX = 2, P = 4. The map is free when a job
# starts and fixed until its end, with exactly K information and n_PC PC
# leaves, and a node is rate-0 when all its leaves are frozen. Headers, load
# reports, token ready and the traceback frees (oldest buffer first, after
# its job's end) are free. A load waits for its bank unless the job was cut
# short at its header, and at most seven reported jobs wait for sched.
#
# prove: leaf order and coverage, operation rows and kinds, rate-0 skips,
# leaf types, the gap after an information leaf, K and n_PC at the job end,
# the decode time of the cost table, and bank, map and traceback buffers in
# job order, with their helpers, by 1-induction (about 90 s).
# cover: a second job ends (step 27, about 2 min).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_walk_formal -F walk_files.f
prep -top dzg_polar_walk_formal

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_sched.sv
dv/polar/formal/dzg_polar_walk_formal.sv
dv/polar/formal/walk_files.f
