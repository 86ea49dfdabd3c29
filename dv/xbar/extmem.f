rtl/dzg_pkg.sv
-f dv/macros/macros.f
rtl/dzg_ram_1r1w.sv
rtl/dzg_extmem.sv
dv/xbar/dzg_extmem_tb.sv
