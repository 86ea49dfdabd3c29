dv/tb/dzg_tb_pkg.sv
dv/ldpc/tb/dzg_ldpc_tb_pkg.sv
dv/tb/dzg_axis_source.sv
dv/tb/dzg_axis_sink.sv
dv/tb/dzg_axil_master.sv
dv/tb/dzg_axis_checker.sv
dv/tb/dzg_axil_checker.sv
dv/tb/dzg_soft_reset_monitor.sv
dv/ldpc/tb/dzg_ldpc_scoreboard.sv
dv/ldpc/tb/tb_dzg_ldpc.sv
