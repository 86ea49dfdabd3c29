rtl/dzg_polar_pkg.sv
rtl/dzg_polar_table.sv
rtl/dzg_reset_sync.sv
rtl/dzg_soft_reset.sv
rtl/dzg_ram_sp.sv
rtl/dzg_axil_slave.sv
rtl/dzg_beat_packer.sv
rtl/dzg_polar_regs.sv
rtl/dzg_polar_ingress_hdr.sv
rtl/dzg_polar_ingress.sv
rtl/dzg_polar_chmem.sv
rtl/dzg_polar_construct_rom.sv
rtl/dzg_polar_construct_build.sv
rtl/dzg_polar_construct_map.sv
rtl/dzg_polar_construct.sv
rtl/dzg_polar_sched.sv
rtl/dzg_polar_pe_fg.sv
rtl/dzg_polar_pe_small.sv
rtl/dzg_polar_pe_rows.sv
rtl/dzg_polar_pe_ptr.sv
rtl/dzg_polar_pe_pen.sv
rtl/dzg_polar_pe.sv
rtl/dzg_polar_psum.sv
rtl/dzg_polar_list_rank.sv
rtl/dzg_polar_list_assign.sv
rtl/dzg_polar_list_select.sv
rtl/dzg_polar_list_commit.sv
rtl/dzg_polar_list_choice.sv
rtl/dzg_polar_list_gap.sv
rtl/dzg_polar_list.sv
rtl/dzg_polar_tb_ram.sv
rtl/dzg_polar_egress_trace.sv
rtl/dzg_polar_egress_tbufs.sv
rtl/dzg_polar_egress_send.sv
rtl/dzg_polar_egress.sv
rtl/dzg_polar.sv
