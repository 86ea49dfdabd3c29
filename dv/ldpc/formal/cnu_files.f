dzg_ldpc_pkg.sv
dzg_ram_1r1w.sv
dzg_ram_sp_wide.sv
fakeregfile_64x64.sv
fakeram7_64x256.sv
dzg_ldpc_cnu_add.sv
dzg_ldpc_cnu_v2c.sv
dzg_ldpc_cnu_fifo.sv
dzg_ldpc_cnu_rec.sv
dzg_ldpc_cnu_upd.sv
dzg_ldpc_cnu.sv
dzg_ldpc_cnu_formal.sv
