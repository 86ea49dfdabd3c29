rtl/dzg_polar_pkg.sv
rtl/dzg_polar_list_gap.sv
rtl/dzg_polar_list_rank.sv
rtl/dzg_polar_list_assign.sv
rtl/dzg_polar_list_select.sv
rtl/dzg_polar_list_commit.sv
rtl/dzg_polar_list_choice.sv
rtl/dzg_polar_list.sv
rtl/dzg_polar_psum.sv
dv/polar/checkers/dzg_polar_list_checker.sv
dv/polar/checkers/dzg_polar_psum_checker.sv
dv/polar/list/tb_dzg_polar_list.sv
