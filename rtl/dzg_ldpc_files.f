rtl/dzg_ldpc_pkg.sv
rtl/dzg_ldpc_graph_table.sv
rtl/dzg_reset_sync.sv
rtl/dzg_soft_reset.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_ram_sp_wide.sv
rtl/dzg_ldpc_shift.sv
rtl/dzg_ldpc_regs.sv
rtl/dzg_ldpc_ingress_pack.sv
rtl/dzg_ldpc_ingress.sv
rtl/dzg_ldpc_appmem.sv
rtl/dzg_ldpc_graph.sv
rtl/dzg_ldpc_ctrl_fetch.sv
rtl/dzg_ldpc_ctrl_issue.sv
rtl/dzg_ldpc_ctrl_job.sv
rtl/dzg_ldpc_ctrl.sv
rtl/dzg_ldpc_cnu_add.sv
rtl/dzg_ldpc_cnu_v2c.sv
rtl/dzg_ldpc_cnu_fifo.sv
rtl/dzg_ldpc_cnu_rec.sv
rtl/dzg_ldpc_cnu_upd.sv
rtl/dzg_ldpc_cnu.sv
rtl/dzg_ldpc_egress_crc.sv
rtl/dzg_ldpc_egress_read.sv
rtl/dzg_ldpc_egress_pack.sv
rtl/dzg_ldpc_egress_out.sv
rtl/dzg_ldpc_egress.sv
rtl/dzg_ldpc.sv
