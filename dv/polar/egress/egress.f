../../../rtl/dzg_polar_pkg.sv
../../../rtl/dzg_ram_sp.sv
../../../rtl/dzg_polar_tb_ram.sv
../../../rtl/dzg_beat_packer.sv
../../../rtl/dzg_polar_egress_tbufs.sv
../../../rtl/dzg_polar_egress_trace.sv
../../../rtl/dzg_polar_egress_send.sv
../../../rtl/dzg_polar_egress.sv
../../macros/fakeram7_256x32.sv
../checkers/dzg_polar_egress_checker.sv
tb_dzg_polar_egress.sv
