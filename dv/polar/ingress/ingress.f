rtl/dzg_polar_pkg.sv
rtl/dzg_polar_ingress_hdr.sv
rtl/dzg_polar_ingress.sv
rtl/dzg_polar_chmem.sv
dv/polar/checkers/dzg_polar_ingress_checker.sv
dv/polar/checkers/dzg_polar_chmem_checker.sv
dv/polar/ingress/tb_dzg_polar_ingress.sv
