dv/tb/dzg_tb_pkg.sv
dv/polar/tb/dzg_polar_tb_pkg.sv
dv/tb/dzg_axis_source.sv
dv/tb/dzg_axis_sink.sv
dv/tb/dzg_axil_master.sv
dv/tb/dzg_axis_checker.sv
dv/tb/dzg_axil_checker.sv
dv/polar/tb/dzg_polar_scoreboard.sv
dv/polar/tb/tb_dzg_polar.sv
