+define+DZG_POLAR_NMAX_LOG=5
+define+DZG_POLAR_LMAX=4
+define+DZG_POLAR_P=4
rtl/dzg_polar_pkg.sv
rtl/dzg_polar_table.sv
rtl/dzg_polar_construct_rom.sv
rtl/dzg_polar_construct_build.sv
rtl/dzg_polar_construct_map.sv
rtl/dzg_polar_construct.sv
dv/macros/fakeram7_64x25.sv
rtl/dzg_ram_sp.sv
rtl/dzg_polar_tb_ram.sv
rtl/dzg_beat_packer.sv
rtl/dzg_polar_pe_ptr.sv
rtl/dzg_polar_list_rank.sv
rtl/dzg_polar_list_assign.sv
rtl/dzg_polar_list_select.sv
rtl/dzg_polar_list_commit.sv
rtl/dzg_polar_list_choice.sv
rtl/dzg_polar_list_gap.sv
rtl/dzg_polar_list.sv
rtl/dzg_polar_ingress_hdr.sv
rtl/dzg_polar_ingress.sv
rtl/dzg_polar_sched.sv
rtl/dzg_polar_egress_trace.sv
rtl/dzg_polar_egress_tbufs.sv
rtl/dzg_polar_egress_send.sv
rtl/dzg_polar_egress.sv
dv/polar/formal/dzg_beat_packer_formal.sv
dv/polar/formal/dzg_polar_ptr_formal.sv
dv/polar/formal/dzg_polar_walk_formal.sv
dv/polar/formal/dzg_polar_order_formal.sv
dv/polar/formal/dzg_polar_list_formal.sv
dv/polar/formal/dzg_polar_bank_formal.sv
dv/polar/formal/dzg_polar_construct_formal.sv
dv/polar/formal/dzg_polar_release_formal.sv
dv/polar/formal/dzg_polar_decode_free_formal.sv
dv/polar/formal/tb_polar_formal_sva.sv
