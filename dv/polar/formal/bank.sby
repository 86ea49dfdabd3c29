# =============================================================================
# bank.sby : ingress channel bank ownership proofs
# =============================================================================

# ingress alone at N_MAX = 32, where a good job is a header and two LLR
# beats. The input stream is free. The abstract sched frees the bank of the
# oldest loaded job at any cycle after its load report, and construct takes
# a descriptor while fewer than three loaded jobs wait, as its three maps
# allow.
#
# bmc: every write goes to the bank of the job that loads and never to a
# bank that a loaded job still holds, load reports take the banks in turn,
# and the helper counts hold, to depth 24 (about 30 s). The load report of a
# good job whose bank is free comes five cycles after its header, so 24 steps
# carry several whole jobs and the wait for a bank held by an earlier one. Induction with the helpers did
# not close, because the count of jobs between header and load report is not
# tied to the beat pipeline.

[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DDZG_POLAR_NMAX_LOG=5 -DDZG_POLAR_LMAX=2 -DDZG_POLAR_P=4 -DFORMAL --top dzg_polar_bank_formal -F bank_files.f
prep -top dzg_polar_bank_formal

[files]
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_ingress_hdr.sv
rtl/dzg_polar_ingress.sv
dv/polar/formal/dzg_polar_bank_formal.sv
dv/polar/formal/bank_files.f
