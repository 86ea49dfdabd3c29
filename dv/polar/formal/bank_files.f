dzg_polar_pkg.sv
dzg_polar_ingress_hdr.sv
dzg_polar_ingress.sv
dzg_polar_bank_formal.sv
