../../rtl/dzg_pkg.sv
../../rtl/dzg_crc_loop.sv
../checkers/dzg_crc_loop_checker.sv
tb_crc_loop.sv
