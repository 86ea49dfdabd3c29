rtl/dzg_pkg.sv
rtl/dzg_reset_sync.sv
rtl/dzg_soft_reset.sv
rtl/dzg_ram_sp.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_regs.sv
rtl/dzg_ingress_pack.sv
rtl/dzg_ingress.sv
rtl/dzg_llrbuf.sv
rtl/dzg_sched.sv
rtl/dzg_iterctl.sv
rtl/dzg_crc_loop.sv
rtl/dzg_qpp_setup.sv
rtl/dzg_qpp_head.sv
rtl/dzg_qpp_lanes.sv
rtl/dzg_qpp.sv
rtl/dzg_tail.sv
rtl/dzg_extmem.sv
rtl/dzg_xbar.sv
rtl/dzg_nii_store.sv
rtl/dzg_siso_bmu.sv
rtl/dzg_siso_acs.sv
rtl/dzg_siso_lifo.sv
rtl/dzg_siso_llr.sv
rtl/dzg_siso_start.sv
rtl/dzg_siso.sv
rtl/dzg_egress_crc.sv
rtl/dzg_egress_out.sv
rtl/dzg_hb_delay.sv
rtl/dzg_egress.sv
rtl/dzg_tdec.sv
