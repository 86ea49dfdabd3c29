rtl/dzg_polar_pkg.sv
rtl/dzg_polar_table.sv
rtl/dzg_polar_construct_rom.sv
rtl/dzg_polar_construct_map.sv
rtl/dzg_polar_construct_build.sv
rtl/dzg_polar_construct.sv
dv/polar/checkers/dzg_polar_construct_checker.sv
dv/polar/construct/tb_dzg_polar_construct.sv
