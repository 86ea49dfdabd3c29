rtl/dzg_ldpc_pkg.sv
rtl/dzg_ldpc_shift.sv
dv/ldpc/checkers/dzg_ldpc_shift_checker.sv
dv/ldpc/shift/tb_dzg_ldpc_shift.sv
