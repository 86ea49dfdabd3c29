dzg_pkg.sv
dzg_iterctl.sv
dzg_sched.sv
dzg_egress_crc.sv
dzg_egress_out.sv
dzg_egress.sv
dzg_order_formal.sv
