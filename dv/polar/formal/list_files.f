dzg_polar_pkg.sv
dzg_polar_list_rank.sv
dzg_polar_list_assign.sv
dzg_polar_list_select.sv
dzg_polar_list_commit.sv
dzg_polar_list_choice.sv
dzg_polar_list_gap.sv
dzg_polar_list.sv
dzg_polar_list_formal.sv
