rtl/dzg_polar_pkg.sv
rtl/dzg_ram_sp.sv
rtl/dzg_polar_tb_ram.sv
rtl/dzg_beat_packer.sv
rtl/dzg_polar_egress_tbufs.sv
rtl/dzg_polar_egress_trace.sv
rtl/dzg_polar_egress_send.sv
rtl/dzg_polar_egress.sv
dv/macros/fakeram7_256x32.sv
dv/polar/checkers/dzg_polar_egress_checker.sv
dv/polar/egress/tb_dzg_polar_egress.sv
