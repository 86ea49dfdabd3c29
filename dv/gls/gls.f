+define+DZG_NW=8
rtl/dzg_pkg.sv
dv/gls/dzg_gls_reset_checker.sv
dv/gls/dzg_tdec.sv
