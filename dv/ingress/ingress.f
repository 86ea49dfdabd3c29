../../rtl/dzg_pkg.sv
../../rtl/dzg_ingress_pack.sv
../../rtl/dzg_ingress.sv
../checkers/dzg_ingress_checker.sv
../tb/dzg_axis_source.sv
tb_dzg_ingress.sv
