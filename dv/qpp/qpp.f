../../rtl/dzg_pkg.sv
../../rtl/dzg_sched.sv
../../rtl/dzg_qpp_head.sv
../../rtl/dzg_qpp_setup.sv
../../rtl/dzg_qpp_lanes.sv
../../rtl/dzg_qpp.sv
../checkers/dzg_qpp_checker.sv
tb_qpp.sv
