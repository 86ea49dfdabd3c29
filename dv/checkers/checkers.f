dv/checkers/dzg_egress_checker.sv
dv/checkers/dzg_ingress_checker.sv
dv/checkers/dzg_iterctl_checker.sv
dv/checkers/dzg_llrbuf_checker.sv
dv/checkers/dzg_nii_store_checker.sv
dv/checkers/dzg_qpp_checker.sv
dv/checkers/dzg_regs_checker.sv
dv/checkers/dzg_siso_checker.sv
dv/checkers/dzg_xbar_checker.sv
dv/checkers/dzg_crc_loop_checker.sv
dv/checkers/dzg_hb_delay_checker.sv
dv/checkers/dzg_soft_reset_checker.sv
