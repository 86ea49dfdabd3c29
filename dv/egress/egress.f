../../rtl/dzg_pkg.sv
../../rtl/dzg_egress_crc.sv
../../rtl/dzg_egress_out.sv
../../rtl/dzg_egress.sv
../checkers/dzg_egress_checker.sv
tb_egress.sv
