+define+DZG_POLAR_GLS
dv/gls/dzg_gls_reset_checker.sv
dv/polar/gls/dzg_polar.sv
