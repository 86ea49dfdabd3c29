# =============================================================================
# list.sby : list slot, survivor and metric proofs
# =============================================================================

# list alone at N_MAX = 32, P = 4. The operations follow the issue rules of
# sched (two idle cycles after an information leaf, no information leaf right
# after a rate-0 row, job start and end with nothing in flight) and cover at
# most N_MAX leaves a job, which bounds every metric. Leaf LLRs are free and
# symmetric, rate-0 penalties free up to LLR_MAX per value of the row.
#
# l2, l4: active slots min(2^i, L_job) after i information leaves, distinct
# survivors of active parents, survivors equal to the first min(2 active,
# L_job) candidates in order of metric then index, and survivor metrics, with
# pipeline, metric bound and gap helpers, by 1-induction at L_MAX = 2 (about
# 10 s) and 4 (about ten minutes).
[tasks]
l2
l4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
l2: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_list_formal -F list_files.f
l4: read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=4 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_list_formal -F list_files.f
prep -top dzg_polar_list_formal

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_list_rank.sv
rtl/dzg_polar_list_assign.sv
rtl/dzg_polar_list_select.sv
rtl/dzg_polar_list_commit.sv
rtl/dzg_polar_list_choice.sv
rtl/dzg_polar_list_gap.sv
rtl/dzg_polar_list.sv
dv/polar/formal/dzg_polar_list_formal.sv
dv/polar/formal/list_files.f
