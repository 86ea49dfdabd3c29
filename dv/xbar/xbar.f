rtl/dzg_pkg.sv
rtl/dzg_xbar.sv
dv/checkers/dzg_xbar_checker.sv
dv/xbar/dzg_xbar_tb.sv
