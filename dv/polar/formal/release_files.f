dzg_polar_pkg.sv
fakeram7_64x25.sv
dzg_ram_sp.sv
dzg_polar_tb_ram.sv
dzg_beat_packer.sv
dzg_polar_sched.sv
dzg_polar_egress_trace.sv
dzg_polar_egress_tbufs.sv
dzg_polar_egress_send.sv
dzg_polar_egress.sv
dzg_polar_order_formal.sv
dzg_polar_release_formal.sv
