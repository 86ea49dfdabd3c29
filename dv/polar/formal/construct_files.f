dzg_polar_pkg.sv
dzg_polar_table.sv
dzg_polar_construct_rom.sv
dzg_polar_construct_build.sv
dzg_polar_construct_map.sv
dzg_polar_construct.sv
dzg_polar_construct_formal.sv
