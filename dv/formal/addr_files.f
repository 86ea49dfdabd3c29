dzg_pkg.sv
dzg_formal_pkg.sv
dzg_sched.sv
dzg_qpp_setup.sv
dzg_qpp_head.sv
dzg_qpp_lanes.sv
dzg_qpp.sv
dzg_addr_formal.sv
