../../../rtl/dzg_polar_pkg.sv
../../../rtl/dzg_axil_slave.sv
../../../rtl/dzg_polar_regs.sv
../checkers/dzg_polar_regs_checker.sv
tb_dzg_polar_regs.sv
