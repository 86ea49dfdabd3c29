dv/polar/checkers/dzg_polar_checker.sv
dv/checkers/dzg_soft_reset_checker.sv
dv/polar/checkers/dzg_polar_regs_checker.sv
dv/polar/checkers/dzg_polar_ingress_checker.sv
dv/polar/checkers/dzg_polar_chmem_checker.sv
dv/polar/checkers/dzg_polar_construct_checker.sv
dv/polar/checkers/dzg_polar_sched_checker.sv
dv/polar/checkers/dzg_polar_pe_checker.sv
dv/polar/checkers/dzg_polar_psum_checker.sv
dv/polar/checkers/dzg_polar_list_checker.sv
dv/polar/checkers/dzg_polar_egress_checker.sv
