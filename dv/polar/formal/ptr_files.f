dzg_polar_pkg.sv
dzg_polar_pe_ptr.sv
dzg_polar_ptr_formal.sv
