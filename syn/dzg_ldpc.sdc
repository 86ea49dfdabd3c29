# =============================================================================
# dzg_ldpc.sdc : LDPC decoder constraints, 384 MHz aclk
# =============================================================================

# The LDPC decoder has the turbo decoder's ports, clock and port budgets, so
# it takes the same constraints.
source [file join [file dirname [info script]] dzg_tdec.sdc]
