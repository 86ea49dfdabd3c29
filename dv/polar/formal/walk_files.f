dzg_polar_pkg.sv
dzg_polar_sched.sv
dzg_polar_walk_formal.sv
