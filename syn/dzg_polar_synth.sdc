# =============================================================================
# dzg_polar_synth.sdc : pre-placement constraints, data pins only
# =============================================================================

source [file join [file dirname [info script]] dzg_polar.sdc]

# The synchronized reset reaches every register through one unbuffered net
# until placement builds its tree. Recovery to the clear and set pins is cut
# here and timed after clock tree synthesis with dzg_polar.sdc alone.
set_false_path -to [all_registers -async_pins]
