../../rtl/dzg_pkg.sv
../macros/fakeram7_64x25.sv
../macros/fakeram7_256x32.sv
../../rtl/dzg_ram_sp.sv
../../rtl/dzg_llrbuf.sv
../checkers/dzg_llrbuf_checker.sv
tb_dzg_llrbuf.sv
