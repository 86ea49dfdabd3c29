rtl/dzg_polar_pkg.sv
rtl/dzg_polar_sched.sv
dv/polar/checkers/dzg_polar_sched_checker.sv
dv/polar/sched/tb_dzg_polar_sched.sv
