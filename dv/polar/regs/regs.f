rtl/dzg_polar_pkg.sv
rtl/dzg_axil_slave.sv
rtl/dzg_polar_regs.sv
dv/polar/checkers/dzg_polar_regs_checker.sv
dv/polar/regs/tb_dzg_polar_regs.sv
