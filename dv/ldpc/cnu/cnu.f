rtl/dzg_ldpc_pkg.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_ram_sp_wide.sv
rtl/dzg_ldpc_cnu_add.sv
rtl/dzg_ldpc_cnu_v2c.sv
rtl/dzg_ldpc_cnu_fifo.sv
rtl/dzg_ldpc_cnu_rec.sv
rtl/dzg_ldpc_cnu_upd.sv
rtl/dzg_ldpc_cnu.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeram7_64x256.sv
dv/ldpc/checkers/dzg_ldpc_cnu_checker.sv
dv/ldpc/cnu/tb_dzg_ldpc_cnu.sv
