dzg_polar_pkg.sv
dzg_polar_sched.sv
dzg_polar_walk_formal.sv
dzg_polar_decode_free_formal.sv
