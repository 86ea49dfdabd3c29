rtl/dzg_polar_pkg.sv
rtl/dzg_polar_pe_fg.sv
rtl/dzg_polar_pe_ptr.sv
rtl/dzg_polar_pe_rows.sv
rtl/dzg_polar_pe_small.sv
rtl/dzg_polar_pe_pen.sv
rtl/dzg_polar_pe.sv
dv/polar/checkers/dzg_polar_pe_checker.sv
dv/polar/pe/tb_dzg_polar_pe.sv
