# =============================================================================
# packer.sby : output beat register hold and close proofs
# =============================================================================

# The source, the flush and tready are free in every cycle, and the data is
# 8 bits wide, because the register only moves it.
# prove: hold, flush, close and packet checks with their helpers, by
# 1-induction.
# pdr: the same checks without the helpers, unbounded by pdr.

[tasks]
prove
pdr

[options]
prove: mode prove
prove: depth 1
pdr: mode prove

[engines]
prove: smtbmc yices
pdr: abc pdr

[script]
read_slang -DFORMAL --top dzg_beat_packer_formal -F packer_files.f
prep -top dzg_beat_packer_formal
pdr: chformal -assert -remove c:f_inv_*

[files]
rtl/dzg_beat_packer.sv
dv/polar/formal/dzg_beat_packer_formal.sv
dv/polar/formal/packer_files.f
