rtl/dzg_pkg.sv
-f dv/macros/macros.f
rtl/dzg_ram_1r1w.sv
rtl/dzg_extmem.sv
rtl/dzg_xbar.sv
dv/checkers/dzg_xbar_checker.sv
dv/xbar/dzg_xbar_extmem_tb.sv
