+define+DZG_NW=4
rtl/dzg_pkg.sv
dv/formal/dzg_formal_pkg.sv
rtl/dzg_sched.sv
rtl/dzg_qpp_setup.sv
rtl/dzg_qpp_head.sv
rtl/dzg_qpp_lanes.sv
rtl/dzg_qpp.sv
rtl/dzg_iterctl.sv
rtl/dzg_egress_crc.sv
rtl/dzg_egress_out.sv
rtl/dzg_egress.sv
dv/formal/dzg_addr_formal.sv
dv/formal/dzg_order_formal.sv
dv/formal/tb_formal_sva.sv
