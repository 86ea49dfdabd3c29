dv/ldpc/checkers/dzg_ldpc_ingress_checker.sv
dv/ldpc/checkers/dzg_ldpc_appmem_checker.sv
dv/ldpc/checkers/dzg_ldpc_graph_checker.sv
dv/ldpc/checkers/dzg_ldpc_ctrl_checker.sv
dv/ldpc/checkers/dzg_ldpc_shift_checker.sv
dv/ldpc/checkers/dzg_ldpc_cnu_checker.sv
dv/ldpc/checkers/dzg_ldpc_egress_checker.sv
dv/ldpc/checkers/dzg_ldpc_regs_checker.sv
dv/checkers/dzg_soft_reset_checker.sv
