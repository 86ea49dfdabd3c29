-f dv/macros/macros.f
rtl/dzg_ram_sp.sv
rtl/dzg_ram_1r1w.sv
dv/xbar/dzg_ram_sp_harness.sv
dv/xbar/dzg_ram_1r1w_harness.sv
dv/xbar/dzg_ram_tb.sv
