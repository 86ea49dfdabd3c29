../../rtl/dzg_pkg.sv
../../rtl/dzg_regs.sv
../checkers/dzg_regs_checker.sv
tb_regs.sv
