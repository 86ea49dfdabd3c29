../../rtl/dzg_pkg.sv
../../rtl/dzg_sched.sv
tb_sched.sv
