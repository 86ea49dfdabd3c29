../../rtl/dzg_pkg.sv
../../rtl/dzg_ram_1r1w.sv
../macros/fakeregfile_32x46.sv
../macros/fakeregfile_64x64.sv
../../rtl/dzg_hb_delay.sv
../checkers/dzg_hb_delay_checker.sv
tb_hb_delay.sv
