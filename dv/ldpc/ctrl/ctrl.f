rtl/dzg_ldpc_pkg.sv
rtl/dzg_ldpc_ctrl_job.sv
rtl/dzg_ldpc_ctrl_fetch.sv
rtl/dzg_ldpc_ctrl_issue.sv
rtl/dzg_ldpc_ctrl.sv
dv/ldpc/checkers/dzg_ldpc_ctrl_checker.sv
dv/ldpc/ctrl/tb_dzg_ldpc_ctrl.sv
